// Combine path on the real scratch: operand reads through the page map, results read back
// The model updates its state in order inside clocked processes, the directed tasks and the
// random process share the port drivers, and model variables are plain ints, so these lint
// checks are off for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module tb_combine_scratch
  import erm_pkg::*;
#(
    parameter bit REAL_ALU = 1'b0
);

  localparam int CTX = 3;
  localparam int OPERAND_BASE = 0;
  localparam int RESULT_BASE = 128;
  localparam int RANDOM_RECEIVES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset is asserted ahead of the first clock edge
  initial begin
    #1 rst_n = 1'b0;
    #1 forever #1 clk = ~clk;
  end

  // combine side
  logic             uxp_cmb_beat_valid;
  logic             cmb_uxp_beat_ready;
  erm_cmb_beat_t    uxp_cmb_beat;
  logic             cmb_scr_rd_valid;
  logic             scr_cmb_rd_ready;
  erm_scr_addr_t    cmb_scr_rd_addr;
  logic             scr_cmb_rd_data_valid;
  line_t            scr_cmb_rd_data;
  logic             cmb_alu_valid;
  erm_alu_ctl_t     cmb_alu_ctl;
  line_t            cmb_alu_left;
  line_t            cmb_alu_right;
  erm_alu_tag_t     cmb_alu_tag;
  logic             alu_cmb_valid;
  line_t            alu_cmb_result;
  erm_alu_tag_t     alu_cmb_tag;
  logic             cmb_scr_wr_valid;
  erm_scr_wr_t      cmb_scr_wr;
  logic             cmb_dma_hostwr_valid;
  logic             dma_cmb_hostwr_ready;
  erm_hostwr_beat_t cmb_dma_hostwr;
  logic             cmb_uxp_done_valid;
  erm_dma_done_t    cmb_uxp_done;
  logic             cmb_uxp_drained_valid;
  ctx_id_t          cmb_uxp_drained_ctx;

  // scratch side
  logic             dma_scr_rd_valid;
  logic             scr_dma_rd_ready;
  erm_scr_addr_t    dma_scr_rd_addr;
  logic             scr_dma_rd_data_valid;
  line_t            scr_dma_rd_data;
  logic             tx_scr_rd_valid;
  logic             scr_tx_rd_ready;
  erm_scr_addr_t    tx_scr_rd_addr;
  logic             scr_tx_rd_data_valid;
  line_t            scr_tx_rd_data;
  logic             dma_scr_wr_valid;
  logic             scr_dma_wr_ready;
  erm_scr_wr_t      dma_scr_wr;
  logic             scr_dma_wr_done;
  int               loads_taken;
  int               loads_done;
  logic             seq_scr_alloc_valid;
  logic             scr_seq_alloc_ready;
  erm_page_req_t    seq_scr_alloc;
  logic             scr_seq_alloc_done;
  npages_t          scr_seq_alloc_pages;
  logic             seq_scr_free_valid;
  logic             scr_seq_free_ready;
  erm_page_req_t    seq_scr_free;
  logic             scr_seq_free_done;
  npages_t          scr_seq_free_pages;
  logic             scr_all_init_done;

  erm_combine u_combine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .uxp_cmb_beat_valid   (uxp_cmb_beat_valid),
      .cmb_uxp_beat_ready   (cmb_uxp_beat_ready),
      .uxp_cmb_beat         (uxp_cmb_beat),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data),
      .cmb_alu_valid        (cmb_alu_valid),
      .cmb_alu_ctl          (cmb_alu_ctl),
      .cmb_alu_left         (cmb_alu_left),
      .cmb_alu_right        (cmb_alu_right),
      .cmb_alu_tag          (cmb_alu_tag),
      .alu_cmb_valid        (alu_cmb_valid),
      .alu_cmb_result       (alu_cmb_result),
      .alu_cmb_tag          (alu_cmb_tag),
      .cmb_scr_wr_valid     (cmb_scr_wr_valid),
      .cmb_scr_wr           (cmb_scr_wr),
      .cmb_dma_hostwr_valid (cmb_dma_hostwr_valid),
      .dma_cmb_hostwr_ready (dma_cmb_hostwr_ready),
      .cmb_dma_hostwr       (cmb_dma_hostwr),
      .cmb_uxp_done_valid   (cmb_uxp_done_valid),
      .cmb_uxp_done         (cmb_uxp_done),
      .cmb_uxp_drained_valid(cmb_uxp_drained_valid),
      .cmb_uxp_drained_ctx  (cmb_uxp_drained_ctx)
  );

  if (REAL_ALU) begin : g_real_alu
    erm_alu u_alu (
        .clk           (clk),
        .rst_n         (rst_n),
        .cmb_alu_valid (cmb_alu_valid),
        .cmb_alu_ctl   (cmb_alu_ctl),
        .cmb_alu_left  (cmb_alu_left),
        .cmb_alu_right (cmb_alu_right),
        .cmb_alu_tag   (cmb_alu_tag),
        .alu_cmb_valid (alu_cmb_valid),
        .alu_cmb_result(alu_cmb_result),
        .alu_cmb_tag   (alu_cmb_tag)
    );
  end else begin : g_model_alu
    tb_alu_sum u_alu (
        .clk           (clk),
        .rst_n         (rst_n),
        .cmb_alu_valid (cmb_alu_valid),
        .cmb_alu_left  (cmb_alu_left),
        .cmb_alu_right (cmb_alu_right),
        .cmb_alu_tag   (cmb_alu_tag),
        .alu_cmb_valid (alu_cmb_valid),
        .alu_cmb_result(alu_cmb_result),
        .alu_cmb_tag   (alu_cmb_tag)
    );
  end

  erm_scratch u_scratch (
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
      .dma_scr_wr_inc       ('0),
      .seq_scr_ctx_keys     ('0),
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

  function automatic line_t lane_sum(line_t left, line_t right);
    line_t sum;
    for (int i = 0; i < DATA_W / 32; i++) sum[i*32+:32] = left[i*32+:32] + right[i*32+:32];
    return sum;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // memory model and expected results
  line_t mem[int];
  int cycle;
  int receive;
  int announce_cycle[int];
  int first_cycle[int];
  int last_cycle[int];
  int done_cycle[int];
  int dones;
  int drains;
  int host_beats;
  int checked;
  int gap_pct;

  // beat queue and its driver
  erm_cmb_beat_t beats[$];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (uxp_cmb_beat_valid && cmb_uxp_beat_ready) begin
        erm_cmb_beat_t beat;
        beat = beats.pop_front();
        if (beat.announce) begin
          receive++;
          announce_cycle[receive] = cycle;
        end else if (!beat.drain) begin
          vline_t own_vline;
          vline_t result_vline;
          own_vline = beat.recv.operand_vline + vline_t'(beat.beat);
          result_vline = beat.recv.result_vline + vline_t'(beat.beat);
          if (beat.beat == 0) first_cycle[receive] = cycle;
          if (beat.last) last_cycle[receive] = cycle;
          if (beat.recv.kind == RCV_COMBINE) begin
            mem[CTX*SCRATCH_LINES+int'(result_vline)] = lane_sum(
              beat.recv.local_left ? mem[CTX*SCRATCH_LINES+int'(own_vline)] : beat.data,
              beat.recv.local_left ? beat.data : mem[CTX*SCRATCH_LINES+int'(own_vline)]
            );
          end else if (beat.recv.kind == RCV_STORE) begin
            mem[CTX*SCRATCH_LINES+int'(result_vline)] = beat.data;
          end
        end
      end
      if (cmb_uxp_done_valid) begin
        dones++;
        done_cycle[receive] = cycle;
      end
      if (cmb_uxp_drained_valid) drains++;
      if (cmb_dma_hostwr_valid && dma_cmb_hostwr_ready) host_beats++;
      dma_cmb_hostwr_ready <= 1'($urandom_range(0, 1));
      if (!uxp_cmb_beat_valid || cmb_uxp_beat_ready) begin
        if (beats.size() != 0 && $urandom_range(0, 99) >= gap_pct) begin
          uxp_cmb_beat_valid <= 1'b1;
          uxp_cmb_beat <= beats[0];
        end else begin
          uxp_cmb_beat_valid <= 1'b0;
        end
      end
    end
  end

  task automatic add_receive(recv_kind_e kind, int operand_vline, int result_vline, int count,
                             bit cut);
    erm_recv_t recv;
    erm_cmb_beat_t beat;
    recv = '0;
    recv.valid = 1'b1;
    recv.ctx = ctx_id_t'(CTX);
    recv.pair = pair_id_t'($urandom);
    recv.bytes = pkt_bytes_t'(count * LINE_BYTES);
    recv.kind = kind;
    recv.local_left = 1'($urandom);
    recv.dtype = DT_INT32;
    recv.op = OP_SUM;
    recv.operand_vline = vline_t'(operand_vline);
    recv.result_vline = vline_t'(result_vline);
    beat = '0;
    beat.recv = recv;
    beat.announce = 1'b1;
    beats.push_back(beat);
    for (int i = 0; i < (cut ? count / 2 : count); i++) begin
      beat = '0;
      beat.recv = recv;
      beat.beat = CHUNK_LINES_W'(i);
      beat.last = i == count - 1;
      beat.keep = '1;
      beat.data = random_line();
      beats.push_back(beat);
    end
    if (cut) begin
      beat = '0;
      beat.recv = recv;
      beat.drain = 1'b1;
      beats.push_back(beat);
    end
  endtask

  task automatic wait_done(int target);
    while (dones < target || beats.size() != 0) @(posedge clk);
    repeat (ALU_STAGES + 2) @(posedge clk);
  endtask

  // The caller drops the valid after the last load. Once a task has waited, Verilator 5.052
  // keeps the earlier of two nonblocking writes to one variable in a time step, so a drop here
  // followed by the next load's raise would lose every later load.
  task automatic load(int vline);
    line_t data;
    data = random_line();
    dma_scr_wr_valid <= 1'b1;
    dma_scr_wr <= '{addr: '{ctx: ctx_id_t'(CTX), vline: vline_t'(vline)}, data: data};
    do @(posedge clk); while (!scr_dma_wr_ready);
    mem[CTX*SCRATCH_LINES+vline] = data;
    loads_taken++;
  endtask

  always @(posedge clk) begin
    if (scr_dma_wr_done) loads_done++;
  end

  task automatic read_back(int vline);
    tx_scr_rd_valid <= 1'b1;
    tx_scr_rd_addr  <= '{ctx: ctx_id_t'(CTX), vline: vline_t'(vline)};
    do @(posedge clk); while (!scr_tx_rd_ready);
    tx_scr_rd_valid <= 1'b0;
    do @(posedge clk); while (!scr_tx_rd_data_valid);
    checked++;
    if (!mem.exists(CTX * SCRATCH_LINES + vline))
      $error("combine+scratch: line %0d never written", vline);
    else if (scr_tx_rd_data != mem[CTX*SCRATCH_LINES+vline])
      $error("combine+scratch: line %0d holds a wrong result", vline);
  endtask

  initial begin
    #200000;
    $error("combine+scratch: test did not finish");
    $finish;
  end

  initial begin
    int target;
    uxp_cmb_beat_valid = 1'b0;
    uxp_cmb_beat = '0;
    dma_scr_rd_valid = 1'b0;
    dma_scr_rd_addr = '0;
    seq_scr_free = '0;
    tx_scr_rd_valid = 1'b0;
    dma_scr_wr_valid = 1'b0;
    seq_scr_alloc_valid = 1'b0;
    seq_scr_free_valid = 1'b0;
    dma_cmb_hostwr_ready = 1'b0;
    gap_pct = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!scr_all_init_done);

    seq_scr_alloc_valid <= 1'b1;
    seq_scr_alloc <= '{ctx: ctx_id_t'(CTX), pages: npages_t'(32)};
    do @(posedge clk); while (!scr_seq_alloc_ready);
    seq_scr_alloc_valid <= 1'b0;
    do @(posedge clk); while (!scr_seq_alloc_done);
    for (int v = OPERAND_BASE; v < OPERAND_BASE + 128; v++) load(v);
    dma_scr_wr_valid <= 1'b0;
    do @(posedge clk); while (loads_done != loads_taken);

    // operand page that no client has translated yet
    add_receive(RCV_COMBINE, 40, RESULT_BASE, 1, 0);
    wait_done(1);
    // operand page the loads left in the translation cache
    add_receive(RCV_COMBINE, 127, RESULT_BASE + 1, 1, 0);
    wait_done(2);
    // a 16 KiB chunk across 16 operand pages
    add_receive(RCV_COMBINE, OPERAND_BASE, RESULT_BASE, 128, 0);
    wait_done(3);
    // operand written by the previous combine
    add_receive(RCV_COMBINE, RESULT_BASE + 5, RESULT_BASE + 5, 1, 0);
    wait_done(4);
    $display("%m: first beat %0d cycles after announce (page map miss), %0d (cached page)",
             first_cycle[1] - announce_cycle[1], first_cycle[2] - announce_cycle[2]);
    $display("%m: done %0d cycles after the last beat, 128 beats in %0d cycles",
             done_cycle[1] - last_cycle[1], last_cycle[3] - first_cycle[3] + 1);
    if (first_cycle[1] - announce_cycle[1] != SCRATCH_RD_LAT + 2)
      $error("combine+scratch: missed page took %0d cycles", first_cycle[1] - announce_cycle[1]);
    if (first_cycle[2] - announce_cycle[2] != SCRATCH_RD_LAT)
      $error("combine+scratch: cached page took %0d cycles", first_cycle[2] - announce_cycle[2]);
    if (done_cycle[1] - last_cycle[1] != ALU_STAGES)
      $error("combine+scratch: done %0d cycles after the beat", done_cycle[1] - last_cycle[1]);
    if (last_cycle[3] - first_cycle[3] + 1 != 128)
      $error("combine+scratch: 128 beats took %0d cycles", last_cycle[3] - first_cycle[3] + 1);

    // random receives, results read back while later ones run
    gap_pct = 15;
    target  = dones;
    for (int r = 0; r < RANDOM_RECEIVES; r++) begin
      int pick;
      int count;
      bit cut;
      recv_kind_e kind;
      pick  = $urandom_range(0, 9);
      kind  = (pick < 6) ? RCV_COMBINE : (pick < 8) ? RCV_STORE : RCV_HOST;
      count = $urandom_range(1, 24);
      cut   = $urandom_range(0, 9) == 0;
      add_receive(kind, OPERAND_BASE + $urandom_range(0, 128 - count), RESULT_BASE + $urandom_range(
                  0, 128 - count), count, cut);
      if (kind != RCV_HOST && !cut) target++;
      if ($urandom_range(0, 3) == 0) begin
        wait_done(target);
        for (int i = 0; i < 4; i++) begin
          int vline;
          vline = RESULT_BASE + $urandom_range(0, 127);
          if (mem.exists(CTX * SCRATCH_LINES + vline)) read_back(vline);
        end
      end
    end
    wait_done(target);
    for (int v = RESULT_BASE; v < RESULT_BASE + 128; v++) begin
      if (mem.exists(CTX * SCRATCH_LINES + v)) read_back(v);
    end

    if (checked < 200) $error("combine+scratch: only %0d lines read back", checked);
    $display("%m: %0d receives, %0d done, %0d drained, %0d host beats, %0d lines read back",
             receive, dones, drains, host_beats, checked);
    $finish;
  end

endmodule
