// Scratch manager unit test: random traffic on every port against a context-addressed memory model
// The model updates its state in order inside clocked processes, the directed tasks and the
// random process share the port drivers, and model variables are plain ints, so these lint
// checks are off for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module tb_scratch;
  import erm_pkg::*;

  localparam int CYCLES = 30000;
  localparam int RESET_AT = 14000;
  localparam int READERS = 3;
  localparam int IDLE = 0;
  localparam int ALLOCATING = 1;
  localparam int LIVE = 2;
  localparam int RETIRING = 3;
  localparam int FREEING = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset is asserted ahead of the first clock edge
  initial begin
    #1 rst_n = 1'b0;
    #1 forever #1 clk = ~clk;
  end

  // DUT ports
  logic                      cmb_scr_rd_valid;
  logic                      scr_cmb_rd_ready;
  erm_scr_addr_t             cmb_scr_rd_addr;
  logic                      scr_cmb_rd_data_valid;
  line_t                     scr_cmb_rd_data;
  logic                      dma_scr_rd_valid;
  logic                      scr_dma_rd_ready;
  erm_scr_addr_t             dma_scr_rd_addr;
  logic                      scr_dma_rd_data_valid;
  line_t                     scr_dma_rd_data;
  logic                      tx_scr_rd_valid;
  logic                      scr_tx_rd_ready;
  erm_scr_addr_t             tx_scr_rd_addr;
  logic                      scr_tx_rd_data_valid;
  line_t                     scr_tx_rd_data;
  logic                      cmb_scr_wr_valid;
  erm_scr_wr_t               cmb_scr_wr;
  logic                      dma_scr_wr_valid;
  logic                      scr_dma_wr_ready;
  erm_scr_wr_t               dma_scr_wr;
  logic                      scr_dma_wr_done;
  logic                      seq_scr_alloc_valid;
  logic                      scr_seq_alloc_ready;
  erm_page_req_t             seq_scr_alloc;
  logic                      scr_seq_alloc_done;
  npages_t                   scr_seq_alloc_pages;
  logic                      seq_scr_free_valid;
  logic                      scr_seq_free_ready;
  erm_page_req_t             seq_scr_free;
  logic                      scr_seq_free_done;
  npages_t                   scr_seq_free_pages;
  logic                      scr_all_init_done;

  // keys and tags of dead load lines
  inc_t                      dma_scr_wr_inc = '0;
  erm_ctx_key_t  [N_CTX-1:0] seq_scr_ctx_keys = '0;

  erm_scratch u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data),
      .uxp_scr_hint_valid   (1'b0),
      .uxp_scr_hint_addr    ('0),
      .dma_scr_rd_valid     (dma_scr_rd_valid),
      .scr_dma_rd_ready     (scr_dma_rd_ready),
      .dma_scr_rd_addr      (dma_scr_rd_addr),
      .scr_dma_rd_data_valid(scr_dma_rd_data_valid),
      .scr_dma_rd_data      (scr_dma_rd_data),
      .tx_scr_rd_valid      (tx_scr_rd_valid),
      .scr_tx_rd_ready      (scr_tx_rd_ready),
      .tx_scr_rd_addr       (tx_scr_rd_addr),
      .scr_tx_rd_data_valid (scr_tx_rd_data_valid),
      .scr_tx_rd_data       (scr_tx_rd_data),
      .cmb_scr_wr_valid     (cmb_scr_wr_valid),
      .cmb_scr_wr           (cmb_scr_wr),
      .dma_scr_wr_valid     (dma_scr_wr_valid),
      .scr_dma_wr_ready     (scr_dma_wr_ready),
      .dma_scr_wr           (dma_scr_wr),
      .dma_scr_wr_inc       (dma_scr_wr_inc),
      .seq_scr_ctx_keys     (seq_scr_ctx_keys),
      .scr_dma_wr_done      (scr_dma_wr_done),
      .seq_scr_alloc_valid  (seq_scr_alloc_valid),
      .scr_seq_alloc_ready  (scr_seq_alloc_ready),
      .seq_scr_alloc        (seq_scr_alloc),
      .scr_seq_alloc_done   (scr_seq_alloc_done),
      .scr_seq_alloc_pages  (scr_seq_alloc_pages),
      .seq_scr_free_valid   (seq_scr_free_valid),
      .scr_seq_free_ready   (scr_seq_free_ready),
      .seq_scr_free         (seq_scr_free),
      .scr_seq_free_done    (scr_seq_free_done),
      .scr_seq_free_pages   (scr_seq_free_pages),
      .scr_all_init_done    (scr_all_init_done)
  );

  // memory model, keyed by context and virtual line
  line_t mem[int];
  int ctx_state[N_CTX];
  int ctx_pages[N_CTX];
  int ctx_quiet[N_CTX];
  int free_model;
  int alloc_queue[$];
  int free_queue[$];

  // load lines taken and not yet acknowledged, oldest first
  typedef struct {
    int    key;
    line_t data;
    int    cycle;
    bit    dead;
  } load_t;

  load_t loads_pending[$];

  // read clients: 0 combine, 1 DMA, 2 packet builder
  typedef struct {
    bit    known;
    line_t data;
    int    cycle;
  } expect_t;

  expect_t expected[READERS][$];
  bit rq_valid[READERS];
  int rq_ctx[READERS];
  int rq_vline[READERS];
  int rq_waiting[READERS];
  int last_wr_ctx;
  int last_wr_vline;
  int recent_keys[$];
  bit last_wr_issued;
  bit random_on;
  bit dw_valid;
  int dw_ctx;
  int dw_vline;
  line_t dw_data;

  // counters
  int cycle;
  int checked;
  int unknown_reads;
  int fired[READERS];
  int forwards;
  int bank_waits;
  int misses;
  int allocs;
  int allocs_stopped;
  int frees;
  int resets;
  int max_wait;
  int loads_done;
  int load_max_wait;
  bit init_seen;
  int init_cycles;

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int pick_live();
    int live[$];
    for (int c = 0; c < N_CTX; c++) begin
      if (ctx_state[c] == LIVE && ctx_pages[c] != 0) live.push_back(c);
    end
    if (live.size() == 0) return -1;
    return live[$urandom_range(0, live.size()-1)];
  endfunction

  function automatic int pick_state(int state);
    int found[$];
    for (int c = 0; c < N_CTX; c++) begin
      if (ctx_state[c] == state) found.push_back(c);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  function automatic bit usable(int ctx, int vline);
    return ctx >= 0 && ctx_state[ctx] == LIVE && vline < 8 * ctx_pages[ctx];
  endfunction

  // The order of a combine write and a load line to the same line is left open, as the
  // sequencer never makes one. Combine writes keep off lines with a load offered or on its way,
  // and loads keep off lines that a combine wrote in the last three cycles.
  int recent_cmb_keys[$];

  function automatic bit load_pending(int ctx, int vline);
    if (dw_valid && dw_ctx == ctx && dw_vline == vline) return 1;
    foreach (loads_pending[i]) begin
      if (loads_pending[i].key == ctx * SCRATCH_LINES + vline) return 1;
    end
    return 0;
  endfunction

  function automatic bit combine_recent(int ctx, int vline);
    foreach (recent_cmb_keys[i]) begin
      if (recent_cmb_keys[i] == ctx * SCRATCH_LINES + vline) return 1;
    end
    return 0;
  endfunction

  // a fresh address: the next line of a stream, a line written lately, or a random one
  task automatic next_address(input int ctx_now, input int vline_now, output int ctx,
                              output int vline);
    int choice;
    int key;
    choice = $urandom_range(0, 99);
    key = (recent_keys.size() == 0) ? 0 : recent_keys[$urandom_range(0, recent_keys.size()-1)];
    if (choice < 55 && usable(ctx_now, vline_now + 1)) begin
      ctx   = ctx_now;
      vline = vline_now + 1;
    end else if (choice < 65 && usable(last_wr_ctx, last_wr_vline)) begin
      ctx   = last_wr_ctx;
      vline = last_wr_vline;
    end else if (choice < 85 && recent_keys.size() != 0 && usable(
            key / SCRATCH_LINES, key % SCRATCH_LINES
        )) begin
      ctx   = key / SCRATCH_LINES;
      vline = key % SCRATCH_LINES;
    end else begin
      ctx   = pick_live();
      vline = (ctx < 0) ? 0 : $urandom_range(0, 8 * ctx_pages[ctx] - 1);
    end
  endtask

  function automatic void write_model(int key, line_t data);
    mem[key] = data;
    recent_keys.push_back(key);
    if (recent_keys.size() > 48) void'(recent_keys.pop_front());
  endfunction

  function automatic void clear_context(int ctx);
    for (int v = 0; v < SCRATCH_LINES; v++) begin
      if (mem.exists(ctx * SCRATCH_LINES + v)) mem.delete(ctx * SCRATCH_LINES + v);
    end
  endfunction

  task automatic reset_model();
    mem.delete();
    recent_keys.delete();
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state[c] = IDLE;
      ctx_pages[c] = 0;
      ctx_quiet[c] = 0;
    end
    for (int i = 0; i < READERS; i++) begin
      expected[i].delete();
      rq_valid[i]   = 0;
      rq_waiting[i] = 0;
      rq_ctx[i]     = -1;
      rq_vline[i]   = 0;
    end
    alloc_queue.delete();
    free_queue.delete();
    loads_pending.delete();
    seq_scr_ctx_keys <= '0;
    recent_cmb_keys.delete();
    free_model = N_PAGES;
    last_wr_ctx = -1;
    last_wr_vline = 0;
    dw_valid = 0;
    init_seen = 0;
    init_cycles = 0;
  endtask

  // drive the DUT inputs from the model registers
  task automatic drive();
    cmb_scr_rd_valid <= rq_valid[0];
    cmb_scr_rd_addr <= '{ctx: ctx_id_t'(rq_ctx[0]), vline: vline_t'(rq_vline[0])};
    dma_scr_rd_valid <= rq_valid[1];
    dma_scr_rd_addr <= '{ctx: ctx_id_t'(rq_ctx[1]), vline: vline_t'(rq_vline[1])};
    tx_scr_rd_valid <= rq_valid[2];
    tx_scr_rd_addr <= '{ctx: ctx_id_t'(rq_ctx[2]), vline: vline_t'(rq_vline[2])};
    dma_scr_wr_valid <= dw_valid;
    dma_scr_wr <= '{addr: '{ctx: ctx_id_t'(dw_ctx), vline: vline_t'(dw_vline)}, data: dw_data};
  endtask

  logic          [READERS-1:0] rd_valid_now;
  logic          [READERS-1:0] rd_ready_now;
  logic          [READERS-1:0] rd_data_valid_now;
  line_t                       rd_data_now       [READERS];
  erm_scr_addr_t               rd_addr_now       [READERS];

  assign rd_valid_now = {tx_scr_rd_valid, dma_scr_rd_valid, cmb_scr_rd_valid};
  assign rd_ready_now = {scr_tx_rd_ready, scr_dma_rd_ready, scr_cmb_rd_ready};
  assign rd_data_valid_now = {scr_tx_rd_data_valid, scr_dma_rd_data_valid, scr_cmb_rd_data_valid};
  assign rd_data_now[0] = scr_cmb_rd_data;
  assign rd_data_now[1] = scr_dma_rd_data;
  assign rd_data_now[2] = scr_tx_rd_data;
  assign rd_addr_now[0] = cmb_scr_rd_addr;
  assign rd_addr_now[1] = dma_scr_rd_addr;
  assign rd_addr_now[2] = tx_scr_rd_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // init: nothing accepted before it, and the list starts full
      if (!scr_all_init_done) begin
        init_cycles++;
        if (rd_ready_now != '0 || scr_dma_wr_ready || scr_seq_alloc_ready || scr_seq_free_ready)
          $error("scratch: transfer accepted before init");
      end else if (!init_seen) begin
        init_seen = 1;
        if (init_cycles > 300) $error("scratch: init took %0d cycles", init_cycles);
        if (scr_seq_free_pages != npages_t'(N_PAGES))
          $error("scratch: %0d free pages after init", scr_seq_free_pages);
      end

      // free count, whenever no free is pushing pages back and no allocation ends
      if (init_seen && free_queue.size() == 0 && !scr_seq_free_done && !scr_seq_alloc_done &&
          int'(scr_seq_free_pages) != free_model) begin
        $error("scratch: free pages %0d, model %0d", scr_seq_free_pages, free_model);
      end

      // read data returns
      for (int i = 0; i < READERS; i++) begin
        if (rd_data_valid_now[i]) begin
          if (expected[i].size() == 0) begin
            $error("scratch: client %0d data with no read", i);
          end else begin
            expect_t head;
            head = expected[i].pop_front();
            if (cycle - head.cycle != SCRATCH_RD_LAT)
              $error("scratch: client %0d latency %0d", i, cycle - head.cycle);
            if (head.known) begin
              checked++;
              if (rd_data_now[i] != head.data) $error("scratch: client %0d wrong data", i);
            end else begin
              unknown_reads++;
            end
          end
        end
      end

      // A load line is acknowledged the cycle after its bank write, so reads accepted with
      // the acknowledgement already see it.
      if (scr_dma_wr_done) begin
        if (loads_pending.size() == 0) begin
          $error("scratch: load acknowledged with no line taken");
        end else begin
          load_t done;
          done = loads_pending.pop_front();
          if (!done.dead) write_model(done.key, done.data);
          loads_done++;
          if (cycle - done.cycle > load_max_wait) load_max_wait = cycle - done.cycle;
          // a free of all 256 pages holds every translation miss for as many cycles
          if (cycle - done.cycle > 320)
            $error("scratch: load line waited %0d cycles for its bank", cycle - done.cycle);
        end
      end

      // accepted reads see every earlier write and none of this cycle
      for (int i = 0; i < READERS; i++) begin
        if (rd_valid_now[i] && rd_ready_now[i]) begin
          int key;
          expect_t entry;
          key = int'(rd_addr_now[i].ctx) * SCRATCH_LINES + int'(rd_addr_now[i].vline);
          entry.known = mem.exists(key);
          entry.data = entry.known ? mem[key] : '0;
          entry.cycle = cycle;
          expected[i].push_back(entry);
          fired[i]++;
          if (u_dut.u_banks.rd_forward[i]) forwards++;
          rq_valid[i]   = 0;
          rq_waiting[i] = 0;
        end else if (rd_valid_now[i]) begin
          rq_waiting[i]++;
          if (rq_waiting[i] > max_wait) max_wait = rq_waiting[i];
          if (u_dut.rd_hit[i]) bank_waits++;
          else misses++;
        end
      end

      // writes
      if (cmb_scr_wr_valid) begin
        write_model(int'(cmb_scr_wr.addr.ctx) * SCRATCH_LINES + int'(cmb_scr_wr.addr.vline),
                    cmb_scr_wr.data);
      end
      if (dma_scr_wr_valid && scr_dma_wr_ready) begin
        load_t taken;
        taken.key   = int'(dma_scr_wr.addr.ctx) * SCRATCH_LINES + int'(dma_scr_wr.addr.vline);
        taken.data  = dma_scr_wr.data;
        taken.cycle = cycle;
        taken.dead  = ctx_work_dead(seq_scr_ctx_keys[dma_scr_wr.addr.ctx], dma_scr_wr_inc);
        loads_pending.push_back(taken);
        dw_valid = 0;
      end

      // allocation and free
      if (seq_scr_alloc_valid && scr_seq_alloc_ready) begin
        alloc_queue.push_back(int'(seq_scr_alloc.ctx));
        free_model -= int'(seq_scr_alloc.pages);
        seq_scr_alloc_valid <= 1'b0;
        allocs++;
      end
      if (seq_scr_free_valid && scr_seq_free_ready) begin
        free_queue.push_back(int'(seq_scr_free.ctx));
        seq_scr_free_valid <= 1'b0;
        frees++;
      end
      // An allocation whose context aborted may end early, and its context then holds and
      // frees only the pages it reports.
      if (scr_seq_alloc_done) begin
        int ctx;
        int mapped;
        ctx = alloc_queue.pop_front();
        mapped = int'(scr_seq_alloc_pages);
        if (mapped > ctx_pages[ctx] || (!seq_scr_ctx_keys[ctx].aborting && mapped != ctx_pages[ctx]))
          $error(
              "scratch: context %0d allocation reports %0d of %0d pages",
              ctx,
              mapped,
              ctx_pages[ctx]
          );
        if (mapped != ctx_pages[ctx]) allocs_stopped++;
        free_model += ctx_pages[ctx] - mapped;
        ctx_pages[ctx] = mapped;
        clear_context(ctx);
        ctx_state[ctx] = LIVE;
      end
      if (scr_seq_free_done) begin
        int ctx;
        ctx = free_queue.pop_front();
        free_model += ctx_pages[ctx];
        ctx_state[ctx] = IDLE;
        if (random_on) seq_scr_ctx_keys[ctx] <= '0;
      end

      // new stimulus
      if (scr_all_init_done && random_on) begin
        if ($urandom_range(0, 99) < 2) begin
          int ctx;
          ctx = pick_state(LIVE);
          if (ctx >= 0) ctx_state[ctx] = RETIRING;
        end

        for (int i = 0; i < READERS; i++) begin
          if (!rq_valid[i] && $urandom_range(0, 99) < 75) begin
            int ctx;
            int vline;
            next_address(rq_ctx[i], rq_vline[i], ctx, vline);
            if (ctx >= 0) begin
              rq_valid[i] = 1;
              rq_ctx[i]   = ctx;
              rq_vline[i] = vline;
            end
          end
        end

        cmb_scr_wr_valid <= 1'b0;
        last_wr_issued = 0;
        if (recent_cmb_keys.size() >= 3) void'(recent_cmb_keys.pop_front());
        if ($urandom_range(0, 99) < 55) begin
          int ctx;
          int vline;
          int slot;
          slot = $urandom_range(0, READERS - 1);
          if ($urandom_range(
                  0, 99
              ) < 30 && rq_valid[slot] && usable(
                  rq_ctx[slot], rq_vline[slot]
              )) begin
            ctx   = rq_ctx[slot];
            vline = rq_vline[slot];
          end else begin
            next_address(last_wr_ctx, last_wr_vline, ctx, vline);
          end
          if (ctx >= 0 && !load_pending(ctx, vline)) begin
            cmb_scr_wr_valid <= 1'b1;
            cmb_scr_wr <= '{
                addr: '{ctx: ctx_id_t'(ctx), vline: vline_t'(vline)},
                data: random_line()
            };
            last_wr_ctx = ctx;
            last_wr_vline = vline;
            last_wr_issued = 1;

          end
        end

        recent_cmb_keys.push_back(
            last_wr_issued ? last_wr_ctx * SCRATCH_LINES + last_wr_vline : -1);

        if (!dw_valid && $urandom_range(0, 99) < 40) begin
          int ctx;
          int vline;
          next_address(dw_ctx, dw_vline, ctx, vline);
          if (ctx >= 0 && !combine_recent(ctx, vline)) begin
            dw_valid = 1;
            dw_ctx   = ctx;
            dw_vline = vline;
            dw_data  = random_line();
          end
        end

        // the abort of a context whose allocation waits or runs
        if ($urandom_range(0, 199) == 0) begin
          int ctx;
          ctx = pick_state(ALLOCATING);
          if (ctx >= 0) seq_scr_ctx_keys[ctx] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
        end

        if (!seq_scr_alloc_valid && $urandom_range(0, 99) < 3) begin
          int ctx;
          int pages;
          ctx = pick_state(IDLE);
          if (ctx >= 0 && free_model > 0) begin
            if ($urandom_range(0, 19) == 0) pages = free_model;
            else if ($urandom_range(0, 9) == 0) pages = 0;
            else pages = $urandom_range(1, (free_model < 24) ? free_model : 24);
            ctx_state[ctx] = ALLOCATING;
            ctx_pages[ctx] = pages;
            seq_scr_alloc_valid <= 1'b1;
            seq_scr_alloc <= '{ctx: ctx_id_t'(ctx), pages: npages_t'(pages)};
          end
        end

        // quiet time before a retiring context is freed
        for (int c = 0; c < N_CTX; c++) begin
          bit busy;
          busy = 0;
          for (int i = 0; i < READERS; i++) busy |= rq_valid[i] && rq_ctx[i] == c;
          busy |= dw_valid && dw_ctx == c;
          foreach (loads_pending[i]) busy |= loads_pending[i].key / SCRATCH_LINES == c;
          busy |= last_wr_issued && last_wr_ctx == c;
          ctx_quiet[c] = busy ? 0 : ctx_quiet[c] + 1;
        end

        if (!seq_scr_free_valid) begin
          for (int c = 0; c < N_CTX; c++) begin
            if (ctx_state[c] == RETIRING && ctx_quiet[c] > 4 && !seq_scr_free_valid) begin
              ctx_state[c] = FREEING;
              seq_scr_free_valid <= 1'b1;
              seq_scr_free <= '{ctx: ctx_id_t'(c), pages: npages_t'(ctx_pages[c])};
              break;
            end
          end
        end
      end

      if (random_on) drive();
    end else if (rd_ready_now != '0 || scr_dma_wr_ready || scr_seq_alloc_ready || scr_seq_free_ready ||
                 rd_data_valid_now != '0 || scr_seq_alloc_done || scr_seq_free_done ||
                 scr_dma_wr_done) begin
      $error("scratch: port active in reset");
    end
  end

  // Directed steps. A read or write step lowers its valid and then lets one clock edge pass.
  // Once a task has waited, Verilator 5.052 keeps the earlier of two nonblocking writes to one
  // variable in a time step, so the next step's raise would be lost.
  task automatic directed_alloc(int ctx, int pages);
    ctx_state[ctx] = ALLOCATING;
    ctx_pages[ctx] = pages;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(ctx), pages: npages_t'(pages)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    do @(posedge clk); while (!scr_seq_alloc_done);
  endtask

  task automatic directed_free(int ctx);
    ctx_state[ctx] = FREEING;
    seq_scr_free_valid <= 1'b1;
    seq_scr_free <= '{ctx: ctx_id_t'(ctx), pages: npages_t'(ctx_pages[ctx])};
    do @(posedge clk); while (!scr_seq_free_ready);
    seq_scr_free_valid <= 1'b0;
    do @(posedge clk); while (!scr_seq_free_done);
  endtask

  task automatic directed_read(int client, int ctx, int vline);
    erm_scr_addr_t addr;
    addr = '{ctx: ctx_id_t'(ctx), vline: vline_t'(vline)};
    case (client)
      0: begin
        cmb_scr_rd_valid <= 1'b1;
        cmb_scr_rd_addr  <= addr;
      end
      1: begin
        dma_scr_rd_valid <= 1'b1;
        dma_scr_rd_addr  <= addr;
      end
      default: begin
        tx_scr_rd_valid <= 1'b1;
        tx_scr_rd_addr  <= addr;
      end
    endcase
    do @(posedge clk); while (!rd_ready_now[client]);
    cmb_scr_rd_valid <= 1'b0;
    dma_scr_rd_valid <= 1'b0;
    tx_scr_rd_valid  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic directed_write(int ctx, int vline);
    dma_scr_wr_valid <= 1'b1;
    dma_scr_wr <= '{addr: '{ctx: ctx_id_t'(ctx), vline: vline_t'(vline)}, data: random_line()};
    do @(posedge clk); while (!scr_dma_wr_ready);
    dma_scr_wr_valid <= 1'b0;
    do @(posedge clk); while (loads_pending.size() != 0);
  endtask

  // Cache translations of a context, free it and allocate it again on other pages, then touch
  // the same lines. Every cached translation of the old pages must be gone by then.
  task automatic directed_reuse();
    directed_alloc(0, 2);
    directed_alloc(1, 2);
    for (int client = 0; client < READERS; client++) directed_read(client, 0, 9);
    directed_write(0, 3);
    directed_write(0, 9);
    repeat (4) @(posedge clk);
    directed_free(0);
    directed_alloc(0, 2);
    directed_write(0, 3);
    directed_write(0, 9);
    for (int client = 0; client < READERS; client++) begin
      directed_read(client, 0, 9);
      directed_read(client, 0, 3);
    end
    repeat (4) @(posedge clk);
    directed_free(0);
    directed_free(1);
  endtask

  // A 1-page free, then a 0-page free offered from 0 to 3 cycles after the first is taken. One
  // of the gaps puts the second in the cycle the first one's page comes back, and every free
  // must still get a done of its own.
  task automatic directed_free_pairs();
    for (int gap = 0; gap < 4; gap++) begin
      int waited;
      directed_alloc(2, 1);
      directed_alloc(3, 0);
      ctx_state[2] = FREEING;
      ctx_state[3] = FREEING;
      seq_scr_free_valid <= 1'b1;
      seq_scr_free <= '{ctx: ctx_id_t'(2), pages: npages_t'(1)};
      do @(posedge clk); while (!scr_seq_free_ready);
      seq_scr_free_valid <= 1'b0;
      repeat (gap + 1) @(posedge clk);
      seq_scr_free_valid <= 1'b1;
      seq_scr_free <= '{ctx: ctx_id_t'(3), pages: npages_t'(0)};
      do @(posedge clk); while (!scr_seq_free_ready);
      seq_scr_free_valid <= 1'b0;
      waited = 0;
      while (free_queue.size() != 0 && waited < 20) begin
        @(posedge clk);
        waited++;
      end
      if (free_queue.size() != 0) begin
        $error("scratch: %0d of two frees left without a done, gap %0d", free_queue.size(), gap);
        free_queue.delete();
      end
    end
  endtask

  // Lines of an aborted load: one at the queue head and one behind it, then the key is cleared
  // while the tag stays stale. Both must be acknowledged without a write, and reads of their
  // lines still return what the live load wrote.
  task automatic directed_dead_load();
    directed_alloc(6, 1);
    directed_write(6, 2);
    directed_write(6, 3);
    seq_scr_ctx_keys[6] <= '{valid: 1'b1, aborting: 1'b1, inc: inc_t'(1), default: '0};
    @(posedge clk);
    dma_scr_wr_valid <= 1'b1;
    dma_scr_wr <= '{addr: '{ctx: ctx_id_t'(6), vline: vline_t'(2)}, data: random_line()};
    do @(posedge clk); while (!scr_dma_wr_ready);
    dma_scr_wr <= '{addr: '{ctx: ctx_id_t'(6), vline: vline_t'(3)}, data: random_line()};
    seq_scr_ctx_keys[6] <= '{valid: 1'b0, aborting: 1'b0, inc: inc_t'(1), default: '0};
    do @(posedge clk); while (!scr_dma_wr_ready);
    dma_scr_wr_valid <= 1'b0;
    repeat (8) @(posedge clk);
    if (loads_pending.size() != 0)
      $error("scratch: %0d lines of a dead load not acknowledged", loads_pending.size());
    directed_read(0, 6, 2);
    directed_read(1, 6, 3);
    repeat (4) @(posedge clk);
    seq_scr_ctx_keys[6] <= '0;
    directed_free(6);
  endtask

  // An allocation whose context aborts after a given number of its pages has been mapped: -1
  // aborts before the request, 0 in the cycle the first page is mapped, pages - 1 in the cycle of
  // the last one. No translation traffic runs, so one page is mapped in every cycle of the job,
  // and the pages mapped up to and in the cycle the key first shows the abort are reported.
  task automatic directed_alloc_abort(int ctx, int pages, int after);
    int popped;
    int expected;
    expected = (after < 0) ? 0 : ((after + 1 < pages) ? after + 1 : pages);
    if (after < 0) begin
      seq_scr_ctx_keys[ctx] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
      @(posedge clk);
    end
    ctx_state[ctx] = ALLOCATING;
    ctx_pages[ctx] = pages;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(ctx), pages: npages_t'(pages)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    popped = 0;
    while (after >= 0 && popped < after && !scr_seq_alloc_done) begin
      @(posedge clk);
      if (u_dut.u_freelist.fifo_pop) popped++;
    end
    if (after >= 0) seq_scr_ctx_keys[ctx] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
    while (!scr_seq_alloc_done) @(posedge clk);
    if (int'(scr_seq_alloc_pages) != expected)
      $error(
          "scratch: abort after %0d of %0d pages, %0d mapped, %0d expected",
          after,
          pages,
          scr_seq_alloc_pages,
          expected
      );
    @(posedge clk);
    directed_free(ctx);
    seq_scr_ctx_keys[ctx] <= '0;
    @(posedge clk);
    if (scr_seq_free_pages != npages_t'(N_PAGES))
      $error("scratch: %0d free pages after an aborted allocation", scr_seq_free_pages);
  endtask

  // A request that waits behind another allocation while its context aborts takes no page. The
  // slot is then allocated again in full, and loads to its last page must be read back from the
  // new pages.
  task automatic directed_abort_waiting();
    directed_alloc(4, 200);
    ctx_state[12] = ALLOCATING;
    ctx_pages[12] = 40;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(12), pages: npages_t'(40)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    @(posedge clk);
    ctx_state[5] = ALLOCATING;
    ctx_pages[5] = 10;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(5), pages: npages_t'(10)};
    repeat (20) @(posedge clk);
    seq_scr_ctx_keys[5] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    do
      @(posedge clk);
    while (!(scr_seq_alloc_done && u_dut.u_freelist.alloc_ctx_q == ctx_id_t'(5)));
    if (scr_seq_alloc_pages != '0)
      $error(
          "scratch: waiting request of an aborted context mapped %0d pages", scr_seq_alloc_pages
      );
    @(posedge clk);
    directed_free(5);
    seq_scr_ctx_keys[5] <= '0;
    directed_free(12);
    directed_free(4);
    @(posedge clk);
    directed_alloc(5, 40);
    directed_write(5, 8 * 40 - 1);
    directed_write(5, 8 * 20);
    directed_read(0, 5, 8 * 40 - 1);
    directed_read(2, 5, 8 * 20);
    repeat (4) @(posedge clk);
    directed_free(5);
    if (scr_seq_free_pages != npages_t'(N_PAGES))
      $error("scratch: %0d free pages after the slot was used again", scr_seq_free_pages);
  endtask

  // A free offered while an allocation of another context runs is taken at once and returns one
  // page a cycle, and the allocation pauses and then maps every page it asked for. An allocation
  // whose context aborts while it is paused behind a free still stops within two cycles.
  int free_beside_cycles = 0;

  task automatic directed_free_beside_alloc();
    int taken_at;
    int cycles;
    directed_alloc(4, 120);
    ctx_state[13] = ALLOCATING;
    ctx_pages[13] = 120;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(13), pages: npages_t'(120)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    repeat (10) @(posedge clk);
    ctx_state[4] = FREEING;
    seq_scr_free_valid <= 1'b1;
    seq_scr_free <= '{ctx: ctx_id_t'(4), pages: npages_t'(120)};
    @(posedge clk);
    if (!scr_seq_free_ready) $error("scratch: free refused while an allocation runs");
    while (!scr_seq_free_ready) @(posedge clk);
    seq_scr_free_valid <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!scr_seq_free_done && cycles < 400);
    // the done is sampled a cycle after its pulse
    if (cycles > 120 + 3)
      $error("scratch: free of 120 pages beside an allocation took %0d cycles", cycles);
    free_beside_cycles = cycles;
    do
      @(posedge clk);
    while (!(scr_seq_alloc_done && u_dut.u_freelist.alloc_ctx_q == ctx_id_t'(13)));
    if (scr_seq_alloc_pages != npages_t'(120))
      $error("scratch: allocation paused by a free mapped %0d of 120 pages", scr_seq_alloc_pages);
    @(posedge clk);

    ctx_state[13] = FREEING;
    seq_scr_free_valid <= 1'b1;
    seq_scr_free <= '{ctx: ctx_id_t'(13), pages: npages_t'(120)};
    do @(posedge clk); while (!scr_seq_free_ready);
    seq_scr_free_valid <= 1'b0;
    ctx_state[14] = ALLOCATING;
    ctx_pages[14] = 30;
    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(14), pages: npages_t'(30)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    repeat (5) @(posedge clk);
    seq_scr_ctx_keys[14] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
    taken_at = cycle;
    do @(posedge clk); while (!scr_seq_alloc_done && cycle - taken_at < 20);
    if (!scr_seq_alloc_done || cycle - taken_at > 4)
      $error(
          "scratch: allocation paused by a free stopped %0d cycles after its abort",
          cycle - taken_at
      );
    if (scr_seq_alloc_pages != '0)
      $error("scratch: allocation paused by a free mapped %0d pages", scr_seq_alloc_pages);
    @(posedge clk);
    while (free_queue.size() != 0) @(posedge clk);
    directed_free(14);
    seq_scr_ctx_keys[14] <= '0;
    @(posedge clk);
    if (scr_seq_free_pages != npages_t'(N_PAGES))
      $error("scratch: %0d free pages after frees beside allocations", scr_seq_free_pages);
  endtask

  // A live allocation taken in the cycle after a job of an aborting context ends, once behind a
  // stopped allocation and once behind a free, must still get every page it asks for. The
  // monitor checks the count of every allocation whose key is not aborting.
  task automatic directed_back_to_back();
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 1) begin
        directed_alloc(9, 60);
        seq_scr_ctx_keys[9] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
        ctx_state[9] = FREEING;
        seq_scr_free_valid <= 1'b1;
        seq_scr_free <= '{ctx: ctx_id_t'(9), pages: npages_t'(60)};
        do @(posedge clk); while (!scr_seq_free_ready);
        seq_scr_free_valid <= 1'b0;
      end else begin
        ctx_state[9] = ALLOCATING;
        ctx_pages[9] = 60;
        seq_scr_alloc_valid <= 1'b1;
        seq_scr_alloc <= '{ctx: ctx_id_t'(9), pages: npages_t'(60)};
        do @(posedge clk); while (!scr_seq_alloc_ready);
        seq_scr_alloc_valid <= 1'b0;
        @(posedge clk);
      end
      ctx_state[10] = ALLOCATING;
      ctx_pages[10] = 50;
      seq_scr_alloc_valid <= 1'b1;
      seq_scr_alloc <= '{ctx: ctx_id_t'(10), pages: npages_t'(50)};
      if (kind == 0) begin
        repeat (20) @(posedge clk);
        seq_scr_ctx_keys[9] <= '{valid: 1'b1, aborting: 1'b1, default: '0};
      end
      do @(posedge clk); while (!scr_seq_alloc_ready);
      seq_scr_alloc_valid <= 1'b0;
      do
      @(posedge clk);
      while (!(scr_seq_alloc_done && u_dut.u_freelist.alloc_ctx_q == ctx_id_t'(10)));
      if (scr_seq_alloc_pages != npages_t'(50))
        $error(
            "scratch: live allocation behind an aborted job got %0d of 50 pages",
            scr_seq_alloc_pages
        );
      @(posedge clk);
      while (free_queue.size() != 0) @(posedge clk);
      @(posedge clk);
      if (kind == 0) directed_free(9);
      seq_scr_ctx_keys[9] <= '0;
      directed_free(10);
      @(posedge clk);
    end
  endtask

  // the abort swept over every cycle of a 32-page allocation
  task automatic directed_abort_sweep();
    for (int after = -1; after <= 32; after++) directed_alloc_abort(11, 32, after);
  endtask

  task automatic hold_idle();
    cmb_scr_rd_valid    <= 1'b0;
    dma_scr_rd_valid    <= 1'b0;
    tx_scr_rd_valid     <= 1'b0;
    cmb_scr_wr_valid    <= 1'b0;
    dma_scr_wr_valid    <= 1'b0;
    seq_scr_alloc_valid <= 1'b0;
    seq_scr_free_valid  <= 1'b0;
  endtask

  initial begin
    #(8 * CYCLES);
    $error("scratch: test did not finish");
    $finish;
  end

  initial begin
    hold_idle();
    reset_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!scr_all_init_done);
    directed_reuse();
    directed_free_pairs();
    directed_dead_load();
    directed_alloc_abort(7, 256, -1);
    directed_alloc_abort(7, 256, 0);
    directed_alloc_abort(7, 256, 21);
    directed_alloc_abort(7, 256, 254);
    directed_alloc_abort(7, 256, 255);
    directed_alloc_abort(8, 1, 0);
    directed_abort_waiting();
    directed_free_beside_alloc();
    directed_back_to_back();
    directed_abort_sweep();
    random_on = 1;
    repeat (RESET_AT) @(posedge clk);

    // reset in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    hold_idle();
    reset_model();
    resets++;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);

    if (checked < 5000) $error("scratch: only %0d reads checked", checked);
    if (forwards < 20) $error("scratch: only %0d forwarded reads", forwards);
    if (allocs < 40 || frees < 30)
      $error("scratch: only %0d allocations, %0d frees", allocs, frees);
    if (allocs_stopped < 3) $error("scratch: only %0d allocations cut short", allocs_stopped);
    if (loads_done < 2000) $error("scratch: only %0d load lines acknowledged", loads_done);
    $display(
        "tb_scratch: %0d reads checked (%0d unwritten), fired %0d/%0d/%0d, %0d forwarded, %0d bank waits, %0d translation waits, longest wait %0d, %0d load lines (longest wait %0d), %0d allocs (%0d cut short by an abort), %0d frees, %0d resets, free of 120 pages beside an allocation %0d cycles",
        checked, unknown_reads, fired[0], fired[1], fired[2], forwards, bank_waits, misses,
        max_wait, loads_done, load_max_wait, allocs, allocs_stopped, frees, resets,
        free_beside_cycles);
    $finish;
  end

endmodule
