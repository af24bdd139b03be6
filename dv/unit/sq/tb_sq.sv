// Command fetch test: host rings in a memory model, DMA and admission models, fetch errors
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off SYNCASYNCNET
// verilator lint_off MULTIDRIVENPROC
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// The models keep their books in blocking int variables inside clocked
// blocks, several of them count into one error total, and rst_n drives both
// the design and the models, so these rules do not fit a testbench.
module tb_sq;
  import erm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  erm_ctl_t ctl;
  erm_sq_cfg_t [N_RINGS-1:0] cfg;
  erm_db_t db;
  ring_idx_t [N_RINGS-1:0] head;
  logic [N_RINGS-1:0] restart;
  logic [N_RINGS-1:0] ring_error;
  logic init_done;
  logic fetch_valid;
  logic fetch_ready;
  erm_fetch_req_t fetch;
  logic beat_valid;
  logic beat_ready;
  erm_fetch_beat_t beat;
  logic cmd_valid;
  logic cmd_ready;
  erm_cmd_t cmd;
  ring_id_t cmd_ring;
  ring_idx_t cmd_head;
  logic result_valid;
  ring_id_t result_ring;
  logic result_taken;
  npages_t result_pages;
  npages_t free_pages;
  logic ctx_avail;

  int unsigned errors = 0;
  int unsigned posted_total = 0;
  int unsigned taken_total = 0;
  int unsigned deferred_total = 0;
  int unsigned fetches = 0;
  int unsigned fetched_cmds = 0;
  int unsigned wraps = 0;

  always #2 clk = ~clk;

  initial begin
    #1 rst_n = 1'b0;
    #8000000;
    $error("tb_sq: time limit");
    $finish;
  end

  erm_sq_fetch u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_ctl       (ctl),
      .regs_sq_cfg        (cfg),
      .regs_sq_db         (db),
      .regs_sq_restart    (restart),
      .sq_regs_head       (head),
      .sq_regs_error      (ring_error),
      .all_sq_init_done   (init_done),
      .sq_dma_fetch_valid (fetch_valid),
      .dma_sq_fetch_ready (fetch_ready),
      .sq_dma_fetch       (fetch),
      .dma_sq_beat_valid  (beat_valid),
      .sq_dma_beat_ready  (beat_ready),
      .dma_sq_beat        (beat),
      .sq_seq_cmd_valid   (cmd_valid),
      .seq_sq_cmd_ready   (cmd_ready),
      .sq_seq_cmd         (cmd),
      .sq_seq_ring        (cmd_ring),
      .sq_seq_head        (cmd_head),
      .seq_sq_result_valid(result_valid),
      .seq_sq_result_ring (result_ring),
      .seq_sq_result_taken(result_taken),
      .seq_sq_result_pages(result_pages),
      .seq_sq_free_pages  (free_pages),
      .seq_sq_ctx_avail   (ctx_avail)
  );

  function automatic longint unsigned cycle();
    return $time / 4;
  endfunction

  function automatic int unsigned ring_size(int unsigned r);
    return 1 << cfg[r].log2_size;
  endfunction

  // ---------------------------------------------------------------------------
  // software: commands in host memory, tail doorbells

  erm_cmd_t memory[N_RINGS][int unsigned];
  bit fail_slot[N_RINGS][int unsigned];
  longint unsigned last_config[N_RINGS];
  int unsigned sw_tail[N_RINGS];
  int unsigned epoch[N_RINGS];
  int unsigned serial[N_RINGS];
  erm_cmd_t expected[N_RINGS][$];
  int unsigned post_pct = 0;
  int unsigned max_pages = 0;
  logic [N_RINGS-1:0] post_mask = '1;

  // tag: ring, epoch of the ring's enable, serial number
  function automatic erm_cmd_t new_command(int unsigned r);
    erm_cmd_t c;
    c = '0;
    c.opcode = opcode_e'($urandom_range(0, 3));
    c.comm = comm_id_t'($urandom);
    c.length = 32'($urandom_range(0, max_pages));
    c.src_addr = {$urandom, $urandom};
    c.dst_addr = {$urandom, $urandom};
    c.user_tag = {8'(r), 24'(epoch[r]), 32'(serial[r])};
    c.reserved = {6{$urandom}};
    serial[r]++;
    return c;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      db.valid <= 1'b0;
      if ($urandom_range(1, 100) <= post_pct) begin
        int unsigned r;
        r = $urandom_range(0, N_RINGS - 1);
        if (cfg[r].enable && post_mask[r]) begin
          int unsigned size;
          int unsigned used;
          int unsigned count;
          size  = ring_size(r);
          used  = (sw_tail[r] + size - head[r]) % size;
          count = $urandom_range(1, 12);
          if (count > size - 1 - used) count = size - 1 - used;
          for (int unsigned i = 0; i < count; i++) begin
            erm_cmd_t c;
            c = new_command(r);
            memory[r][sw_tail[r]] = c;
            expected[r].push_back(c);
            sw_tail[r] = (sw_tail[r] + 1) % size;
            if (sw_tail[r] == 0) wraps++;
            posted_total++;
          end
          if (count > 0) begin
            db.valid <= 1'b1;
            db.index <= 5'(r);
            db.value <= 16'(sw_tail[r] + size * $urandom_range(0, 2));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA engine: beats in request order, the first requested byte at line byte 0

  typedef struct {
    int unsigned ring;
    int unsigned index;
    int unsigned count;
    longint unsigned due;
  } request_t;

  request_t requests[$];
  int unsigned beat_sent = 0;
  int unsigned fetch_ready_pct = 80;
  int unsigned beat_pct = 80;
  int unsigned latency_max = 30;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_valid && fetch_ready) begin
        request_t q;
        longint unsigned offset;
        int unsigned size;
        int unsigned r;
        r = fetch.ring;
        size = ring_size(r);
        offset = fetch.addr - cfg[r].base;
        q.ring = r;
        q.index = offset / 64;
        q.count = fetch.bytes / 64;
        q.due = cycle() + $urandom_range(1, latency_max);
        fetches++;
        fetched_cmds += q.count;
        if (!init_done) begin
          $error("fetch before init done");
          errors++;
        end
        // a request may still be on its way from a ring disabled just before
        if (cycle() - last_config[r] < 64) begin
        end else if (offset % 64 != 0 || q.index + q.count > size) begin
          $error("ring %0d: fetch at %h of %0d bytes is outside the ring", r, fetch.addr,
                 fetch.bytes);
          errors++;
        end else begin
          // only posted slots between head and tail are read
          int unsigned posted;
          int unsigned from_head;
          posted = (sw_tail[r] + size - head[r]) % size;
          from_head = (q.index + size - head[r]) % size;
          if (from_head + q.count > posted) begin
            $error("ring %0d: fetch of slots %0d to %0d, head %0d tail %0d", r, q.index,
                   q.index + q.count - 1, head[r], sw_tail[r]);
            errors++;
          end
        end
        requests.push_back(q);
      end
      fetch_ready <= ($urandom_range(1, 100) <= fetch_ready_pct);

      if (beat_valid && beat_ready) begin
        beat_sent++;
        if (2 * beat_sent >= requests[0].count) begin
          void'(requests.pop_front());
          beat_sent = 0;
        end
      end
      beat_valid <= 1'b0;
      if (requests.size() > 0 && requests[0].due <= cycle() && $urandom_range(
              1, 100
          ) <= beat_pct) begin
        request_t q;
        q = requests[0];
        beat_valid <= 1'b1;
        beat.ring  <= ring_id_t'(q.ring);
        beat.last  <= (2 * beat_sent + 2 >= q.count);
        beat.err   <= 1'b0;
        for (int unsigned h = 0; h < 2; h++) begin
          int unsigned slot;
          slot = q.index + 2 * beat_sent + h;
          if (fail_slot[q.ring].exists(slot)) begin
            beat.err <= 1'b1;
            beat.data[512*h+:512] <= {16{$urandom}};
          end else if (2 * beat_sent + h < q.count && memory[q.ring].exists(slot)) begin
            beat.data[512*h+:512] <= memory[q.ring][slot];
          end else begin
            beat.data[512*h+:512] <= {16{$urandom}};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // admission: results after a few cycles, deferral when pages or contexts are short

  typedef struct {
    int unsigned ring;
    int unsigned epoch;
    logic taken;
    int unsigned pages;
    longint unsigned due;
  } result_t;

  result_t results[$];
  int unsigned ready_pct = 80;
  int unsigned result_max = 6;
  logic [N_RINGS-1:0] open = '0;
  int unsigned taken_count[N_RINGS];
  longint unsigned deferred_at[N_RINGS];
  int unsigned deferred_pages[N_RINGS];
  logic deferred[N_RINGS];
  logic wake_seen[N_RINGS];
  longint unsigned wake_at[N_RINGS];
  int unsigned early_wakes = 0;
  int unsigned timed_wakes = 0;
  logic quiet = 1'b0;
  int unsigned leftover[N_RINGS];
  logic ctx_seen[N_RINGS];
  int unsigned awake[N_RINGS];

  // contexts as a count, one taken by each admission
  logic slot_mode = 1'b0;
  int unsigned free_slots = 0;
  int unsigned slot_order[$];

  always @(posedge clk) begin
    if (rst_n) begin
      // offers
      if (cmd_valid && cmd_ready) begin
        int unsigned r;
        r = cmd_ring;
        if (quiet) begin
          $error("ring %0d: offer while quiesced", r);
          errors++;
        end
        if (open[r]) begin
          $error("ring %0d: second offer before the result", r);
          errors++;
        end
        open[r] = 1'b1;
        if (!cfg[r].enable) begin
          // an offer taken while its ring is disabled belongs to no epoch
          results.push_back('{r, 32'hFFFF_FFFF, 1'b1, 0, cycle() + 1});
        end else if (cmd.user_tag[55:32] != 24'(epoch[r]) && leftover[r] > 0) begin
          // the one command that was on its way when the ring was disabled
          leftover[r]--;
          results.push_back('{r, cmd.user_tag[55:32], 1'b1, 0, cycle() + 1});
        end else if (expected[r].size() == 0 || cmd !== expected[r][0]) begin
          $error("ring %0d: offered %h, expected %h", r, cmd.user_tag,
                 expected[r].size() ? expected[r][0].user_tag : 0);
          errors++;
          results.push_back('{r, epoch[r], 1'b1, 0, cycle() + 1});
        end else begin
          result_t s;
          int unsigned size;
          size = ring_size(r);
          if (cmd_head != 16'((head[r] + 1) % size)) begin
            $error("ring %0d: head after offer %0d, ring head %0d", r, cmd_head, head[r]);
            errors++;
          end
          if (deferred[r]) begin
            if (!wake_seen[r] && cycle() - deferred_at[r] < 63) begin
              $error("ring %0d: offered again %0d cycles after its deferral, before its pages", r,
                     cycle() - deferred_at[r]);
              errors++;
            end
            if (!ctx_seen[r]) begin
              $error("ring %0d: offered again with no free context since its deferral", r);
              errors++;
            end
            if (awake[r] > 64 + 8 * N_RINGS) begin
              $error("ring %0d: asleep %0d cycles with a free context after its deferral", r,
                     awake[r]);
              errors++;
            end
            if (wake_seen[r]) early_wakes++;
            else timed_wakes++;
            deferred[r] = 1'b0;
          end
          s.ring  = r;
          s.epoch = epoch[r];
          s.pages = cmd.length;
          s.taken = (cmd.length <= free_pages) && ctx_avail;
          if (slot_mode) begin
            s.taken = (cmd.length <= free_pages) && (free_slots > 0);
            if (s.taken) begin
              free_slots--;
              slot_order.push_back(r);
            end
            ctx_avail <= (free_slots > 0);
          end
          s.due = cycle() + $urandom_range(1, result_max);
          results.push_back(s);
        end
      end
      cmd_ready <= ($urandom_range(1, 100) <= ready_pct);

      // pages and contexts come and go
      for (int unsigned r = 0; r < N_RINGS; r++) begin
        if (deferred[r] && ctx_avail) begin
          ctx_seen[r] = 1'b1;
          awake[r]++;
        end
        if (deferred[r] && !wake_seen[r] && free_pages >= deferred_pages[r] && ctx_avail) begin
          wake_seen[r] = 1'b1;
          wake_at[r]   = cycle();
        end
        // once its pages are there a deferred ring is back in the round within two cycles
        if (deferred[r] && wake_seen[r] && cycle() - wake_at[r] == 3 &&
            u_dut.state_q[r] == 2'd2) begin
          $error("ring %0d: still asleep three cycles after its pages were there", r);
          errors++;
        end
      end

      // results, at most one a cycle
      result_valid <= 1'b0;
      foreach (results[i]) begin
        if (results[i].due <= cycle()) begin
          result_t s;
          s = results[i];
          results.delete(i);
          result_valid <= 1'b1;
          result_ring  <= ring_id_t'(s.ring);
          result_taken <= s.taken;
          result_pages <= npages_t'(s.pages);
          open[s.ring] = 1'b0;
          if (s.epoch != epoch[s.ring]) begin
            // a result for a ring that has been disabled since
          end else if (s.taken) begin
            void'(expected[s.ring].pop_front());
            taken_count[s.ring]++;
            taken_total++;
          end else begin
            deferred[s.ring] = 1'b1;
            deferred_at[s.ring] = cycle() + 1;
            deferred_pages[s.ring] = s.pages;
            wake_seen[s.ring] = 1'b0;
            ctx_seen[s.ring] = 1'b0;
            awake[s.ring] = 0;
            deferred_total++;
          end
          break;
        end
      end
    end
  end

  // an offer that waits keeps its command, ring and head
  logic offer_wait_q = 1'b0;
  erm_cmd_t offer_cmd_q;
  ring_id_t offer_ring_q;
  ring_idx_t offer_head_q;
  int unsigned offer_changes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (offer_wait_q && (!cmd_valid || cmd !== offer_cmd_q || cmd_ring !== offer_ring_q ||
                           cmd_head !== offer_head_q)) begin
        if (offer_changes < 10) begin
          $error("ring %0d: offered command %h changed to %h while it waited", offer_ring_q,
                 offer_cmd_q.user_tag, cmd.user_tag);
        end
        offer_changes++;
        errors++;
      end
      offer_wait_q = cmd_valid && !cmd_ready;
      offer_cmd_q  = cmd;
      offer_ring_q = cmd_ring;
      offer_head_q = cmd_head;
    end
  end

  // pages wander, contexts come and go
  int unsigned page_swing = 0;

  always @(posedge clk) begin
    if (rst_n && page_swing != 0) begin
      if ($urandom_range(0, 99) < 5) free_pages <= npages_t'($urandom_range(0, page_swing));
      if ($urandom_range(0, 99) < 3) ctx_avail <= !ctx_avail;
    end
  end

  // ---------------------------------------------------------------------------

  task automatic configure(int unsigned r, int unsigned log2_size, int unsigned weight);
    @(negedge clk);
    cfg[r].enable  = 1'b0;
    last_config[r] = cycle();
    repeat (2) @(negedge clk);
    cfg[r].base = {16'(r + 1), 16'($urandom), 26'($urandom), 6'd0};
    cfg[r].log2_size = 5'(log2_size);
    cfg[r].weight = 8'(weight);
    epoch[r]++;
    leftover[r] = 1;
    last_config[r] = cycle();
    sw_tail[r] = 0;
    memory[r].delete();
    expected[r].delete();
    deferred[r] = 1'b0;
    @(negedge clk);
    cfg[r].enable = 1'b1;
  endtask

  // wait until everything posted has been taken
  task automatic drain(int unsigned limit);
    post_pct = 0;
    for (int unsigned i = 0; i < limit; i++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned r = 0; r < N_RINGS; r++) begin
        if (cfg[r].enable && expected[r].size() > 0) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      if (cfg[r].enable && expected[r].size() > 0) begin
        $error("ring %0d: %0d commands never taken, head %0d tail %0d", r, expected[r].size(),
               head[r], sw_tail[r]);
        errors++;
      end
      if (cfg[r].enable && head[r] != 16'(sw_tail[r])) begin
        $error("ring %0d: head %0d, tail %0d after the drain", r, head[r], sw_tail[r]);
        errors++;
      end
    end
  endtask

  // share of taken commands against the weights, with every ring backlogged
  task automatic measure_weights();
    int unsigned weight[N_RINGS];
    int unsigned start [N_RINGS];
    int unsigned sum;
    int unsigned total;
    sum = 0;
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      weight[r] = (r % 5 == 4) ? 0 : (r % 5) + 1;
      if (r == 15) weight[r] = 12;
      configure(r, 10, weight[r]);
      sum += (weight[r] == 0) ? 1 : weight[r];
    end
    free_pages = '1;
    ctx_avail = 1'b1;
    max_pages = 0;
    ready_pct = 100;
    result_max = 3;
    fetch_ready_pct = 100;
    beat_pct = 100;
    latency_max = 10;
    post_pct = 100;
    repeat (3000) @(posedge clk);
    for (int unsigned r = 0; r < N_RINGS; r++) start[r] = taken_count[r];
    repeat (30000) @(posedge clk);
    total = 0;
    for (int unsigned r = 0; r < N_RINGS; r++) total += taken_count[r] - start[r];
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      real share;
      real want;
      share = real'(taken_count[r] - start[r]) / real'(total);
      want  = real'((weight[r] == 0) ? 1 : weight[r]) / real'(sum);
      if (share < want * 0.9 || share > want * 1.1) begin
        $error("ring %0d weight %0d: %0.4f of the commands, expected %0.4f", r, weight[r], share,
               want);
        errors++;
      end
    end
    $display("weights: %0d commands in 30000 cycles over rings weighted 1 to 12", total);
    drain(60000);
  endtask

  // A failed fetch stops its ring before the command whose bytes failed, doorbells are still
  // recorded, and a write of SQ_CTRL makes the ring fetch again from its head.
  task automatic post_now(int unsigned r, int unsigned count);
    int unsigned size;
    size = ring_size(r);
    @(negedge clk);
    for (int unsigned i = 0; i < count; i++) begin
      erm_cmd_t c;
      c = new_command(r);
      memory[r][sw_tail[r]] = c;
      expected[r].push_back(c);
      sw_tail[r] = (sw_tail[r] + 1) % size;
      posted_total++;
    end
    db.valid = 1'b1;
    db.index = 5'(r);
    db.value = 16'(sw_tail[r]);
  endtask

  task automatic fetch_error();
    int unsigned taken_before;
    post_pct = 0;
    configure(2, 6, 1);
    taken_before = taken_count[2];
    fail_slot[2][9] = 1'b1;
    post_now(2, 20);
    repeat (600) @(posedge clk);
    if (ring_error != 16'h0004 || head[2] > 9 || taken_count[2] - taken_before != head[2]) begin
      $error("fetch error: error %h, head %0d, %0d taken, expected 0004 and at most 9", ring_error,
             head[2], taken_count[2] - taken_before);
      errors++;
    end
    post_now(2, 5);
    repeat (300) @(posedge clk);
    if (ring_error != 16'h0004 || head[2] > 9) begin
      $error("fetch error: the ring went on after a doorbell, head %0d", head[2]);
      errors++;
    end
    fail_slot[2].delete();
    @(negedge clk);
    restart = 16'h0004;
    @(negedge clk);
    restart = '0;
    drain(20000);
    if (ring_error != '0 || taken_count[2] - taken_before != 25) begin
      $error("fetch error: error %h, %0d taken after the restart, expected 25", ring_error,
             taken_count[2] - taken_before);
      errors++;
    end
  endtask

  // The head command waits for its admission for hundreds of cycles while the
  // next commands of its ring land in the staging banks, then all go in order.
  task automatic offer_waits();
    int unsigned r;
    int unsigned fetched_before;
    int unsigned waited;
    int unsigned ready_before;
    r = 5;
    ready_before = ready_pct;
    post_pct = 0;
    configure(r, 6, 1);
    ready_pct = 0;
    fetched_before = fetched_cmds;
    post_now(r, 40);
    waited = 0;
    repeat (600) begin
      @(posedge clk);
      if (cmd_valid && !cmd_ready) waited++;
    end
    if (waited < 500 || fetched_cmds - fetched_before < SQ_BATCH_CMDS) begin
      $error(
          "offer waits: offered %0d of 600 cycles with %0d commands fetched, expected 500 and %0d",
          waited, fetched_cmds - fetched_before, SQ_BATCH_CMDS);
      errors++;
    end
    ready_pct = ready_before;
    drain(20000);
  endtask

  // Every context busy and two rings weighted 3 and 1 waiting: each context
  // that frees goes to the rings three to one.
  task automatic weights_when_full();
    int unsigned rounds;
    string rings;
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      if (r > 1) cfg[r].enable = 1'b0;
    end
    configure(0, 10, 3);
    configure(1, 10, 1);
    @(negedge clk);
    free_pages = '1;
    ctx_avail  = 1'b0;
    free_slots = 0;
    slot_mode  = 1'b1;
    slot_order.delete();
    max_pages = 4;
    post_mask = 2'b11;
    post_pct  = 100;
    repeat (400) @(posedge clk);
    post_pct = 0;
    repeat (1000) @(posedge clk);
    rounds = 0;
    for (int unsigned i = 0; i < 32; i++) begin
      int unsigned taken_before;
      taken_before = slot_order.size();
      @(negedge clk);
      free_slots = 1;
      ctx_avail  = 1'b1;
      for (int unsigned t = 0; t < 2000 && slot_order.size() == taken_before; t++) @(posedge clk);
      if (slot_order.size() != taken_before + 1) begin
        $error("weights when full: no admission for a freed context");
        errors++;
        break;
      end
      repeat ($urandom_range(20, 300)) @(posedge clk);
    end
    rings = "";
    foreach (slot_order[i]) rings = {rings, slot_order[i] == 0 ? "0" : "1"};
    $display("weights when full: rings of the admissions in turn %s", rings);
    // the first admissions finish the round that the old weights left open
    for (int i = 4; i + 4 <= slot_order.size(); i++) begin
      int unsigned heavy;
      heavy = 0;
      for (int k = i; k < i + 4; k++) if (slot_order[k] == 0) heavy++;
      if (heavy != 3) begin
        $error("weights when full: admissions %0d to %0d hold %0d of the ring weighted 3", i,
               i + 3, heavy);
        errors++;
        break;
      end
    end
    slot_mode = 1'b0;
    @(negedge clk);
    ctx_avail = 1'b1;
    post_mask = '1;
    for (int unsigned r = 2; r < N_RINGS; r++) configure(r, 6, 1);
    drain(60000);
  endtask

  initial begin
    restart = '0;
    ctl = '0;
    cfg = '0;
    db = '0;
    init_done = 1'b0;
    fetch_ready = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    cmd_ready = 1'b0;
    result_valid = 1'b0;
    result_ring = '0;
    result_taken = 1'b0;
    result_pages = '0;
    free_pages = '1;
    ctx_avail = 1'b1;
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      sw_tail[r] = 0;
      epoch[r] = 0;
      serial[r] = 0;
      taken_count[r] = 0;
      leftover[r] = 0;
      last_config[r] = 0;
      deferred[r] = 1'b0;
      wake_seen[r] = 1'b0;
      ctx_seen[r] = 1'b0;
      awake[r] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // nothing is fetched before init done
    for (int unsigned r = 0; r < N_RINGS; r++) configure(r, 4, 1);
    post_pct = 20;
    repeat (300) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;
    drain(20000);

    // small rings wrap often, random pressure everywhere
    for (int unsigned r = 0; r < N_RINGS; r++) configure(r, (r % 4) + 1, $urandom_range(0, 4));
    fetch_ready_pct = 60;
    beat_pct = 60;
    ready_pct = 60;
    post_pct = 40;
    repeat (20000) @(posedge clk);
    drain(20000);

    // deferral and wake-up: pages and contexts come and go
    for (int unsigned r = 0; r < N_RINGS; r++) configure(r, 6, 2);
    max_pages  = 256;
    page_swing = 256;
    post_pct   = 30;
    repeat (30000) @(posedge clk);
    page_swing = 0;
    @(negedge clk);
    free_pages = '1;
    ctx_avail  = 1'b1;
    drain(20000);
    max_pages = 0;

    // quiesce stops new offers, clearing it lets them go on
    post_pct  = 60;
    repeat (2000) @(posedge clk);
    @(negedge clk);
    ctl.quiesce = 1'b1;
    do @(posedge clk); while (cmd_valid);
    @(negedge clk);
    quiet = 1'b1;
    repeat (2000) @(posedge clk);
    quiet = 1'b0;
    @(negedge clk);
    ctl.quiesce = 1'b0;
    drain(20000);

    // a ring disabled with work in flight starts again from slot 0
    post_pct = 60;
    for (int unsigned round = 0; round < 30; round++) begin
      int unsigned r;
      repeat ($urandom_range(20, 400)) @(posedge clk);
      r = $urandom_range(0, N_RINGS - 1);
      @(negedge clk);
      cfg[r].enable  = 1'b0;
      last_config[r] = cycle();
      repeat (2) @(posedge clk);
      @(negedge clk);
      if (head[r] != 0) begin
        $error("ring %0d: head %0d after disable", r, head[r]);
        errors++;
      end
      configure(r, $urandom_range(1, 6), $urandom_range(0, 3));
    end
    drain(20000);

    fetch_error();
    offer_waits();
    measure_weights();
    weights_when_full();

    $display(
        "TEST tb_sq %s: %0d posted, %0d taken, %0d deferred (%0d woken by pages, %0d by time), %0d fetches of %0d commands, %0d wraps, %0d errors",
        errors == 0 ? "PASS" : "FAIL", posted_total, taken_total, deferred_total, early_wakes,
        timed_wakes, fetches, fetched_cmds, wraps, errors);
    $finish;
  end

endmodule
