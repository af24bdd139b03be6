// Completion writer for the 16 host completion queues.
//
// An accepted completion takes its queue's next slot and phase at once and is
// written into a staging RAM laid out as the queue's host lines, 32 entries a
// queue. A picker then takes the entries that wait on one queue as one burst of
// consecutive slots, cut only at the ring's wrap and at 4 KiB, and a reader
// streams the burst's lines to the DMA engine with strobes for exactly its
// entries. At most four bursts are out, and CQ_TAIL moves over a burst's
// entries at its write response. A failed burst leaves the queue in its error
// state, where completions are taken at once and dropped until the queue is
// disabled.
module erm_cq_writer
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and head doorbells
    input  erm_cq_cfg_t [N_CQ-1:0] regs_cq_cfg,
    input  erm_db_t                regs_cq_db,
    output ring_idx_t   [N_CQ-1:0] cq_regs_tail,
    output logic        [N_CQ-1:0] cq_regs_error,
    output logic        [     1:0] cq_regs_drop_count,

    // completions, accepted whenever the queue's ready bit is set
    input  logic                    seq_cq_cpl_valid,
    input  erm_cpl_req_t            seq_cq_cpl,
    output logic         [N_CQ-1:0] cq_seq_ready,

    // burst writes
    output logic            cq_dma_wr_valid,
    input  logic            dma_cq_wr_ready,
    output erm_cplwr_req_t  cq_dma_wr,
    output logic            cq_dma_beat_valid,
    input  logic            dma_cq_beat_ready,
    output erm_cplwr_beat_t cq_dma_beat,
    input  logic            dma_cq_wr_done,
    input  logic            dma_cq_wr_err,

    output logic [N_CQ-1:0] irq
);

  localparam int unsigned LANES = LINE_BYTES / CPL_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned STAGE_ENTRIES = 32;
  localparam int unsigned STAGE_POS_W = $clog2(STAGE_ENTRIES);
  localparam int unsigned STAGE_LINE_W = STAGE_POS_W - LANE_W;
  localparam int unsigned STAGE_DEPTH = N_CQ * (STAGE_ENTRIES / LANES);
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned CQ_ALIGN_W = $clog2(CPL_BYTES);
  localparam int unsigned PAGE_ENTRIES = 4096 / CPL_BYTES;
  localparam int unsigned PAGE_POS_W = $clog2(PAGE_ENTRIES);
  localparam int unsigned COUNT_W = STAGE_POS_W + 1;
  localparam int unsigned CQ_BURSTS = 4;
  localparam int unsigned BURSTS_W = $clog2(CQ_BURSTS + 1);
  // Three beats keep the FIFO below the 4,096 bits that synthesis takes in flops.
  localparam int unsigned BEAT_FIFO_DEPTH = 3;
  localparam int unsigned SIGNAL_W = 8;
  localparam int unsigned DROP_W = 10;
  localparam int unsigned EPOCH_W = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BURSTS_W-1:0] bursts_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [STAGE_POS_W-1:0] stage_pos_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [STAGE_LINE_W-1:0] stage_line_t;

  // one burst of consecutive slots of one queue
  typedef struct packed {
    cq_id_t               cq;
    epoch_t               epoch;
    ring_idx_t            slot;
    count_t               count;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
    lane_t                first_lane;
    lane_t                last_lane;
  } burst_t;

  typedef struct packed {
    cq_id_t cq;
    count_t count;
  } done_t;

  function automatic ring_idx_t size_mask(logic [RING_LOG2_W-1:0] log2_size);
    ring_idx_t mask;
    for (int unsigned b = 0; b < RING_IDX_W; b++) begin
      mask[b] = (RING_LOG2_W'(b) < log2_size);
    end
    return mask;
  endfunction

  // queue state
  ring_idx_t [N_CQ-1:0] head_q;
  ring_idx_t [N_CQ-1:0] alloc_q;
  ring_idx_t [N_CQ-1:0] staged_q;
  ring_idx_t [N_CQ-1:0] pick_q;
  ring_idx_t [N_CQ-1:0] release_q;
  ring_idx_t [N_CQ-1:0] tail_q;
  logic [N_CQ-1:0] phase_q;
  logic [N_CQ-1:0] enable_q;
  logic [N_CQ-1:0] ready_q;
  logic [N_CQ-1:0] error_q;
  logic [N_CQ-1:0] forming_q;
  epoch_t [N_CQ-1:0] epoch_q;
  bursts_t [N_CQ-1:0] bursts_q;
  bursts_t [N_CQ-1:0] stale_q;
  logic [N_CQ-1:0][SIGNAL_W-1:0] signal_q;
  bursts_t credits_q;
  logic [DROP_W-1:0] drop_pending_q;
  logic [1:0] drop_count_q;

  // accept and staging write
  logic accept;
  logic accept_write;
  logic accept_drop;
  erm_cpl_t accept_entry;
  stage_pos_t accept_pos;
  logic q1_valid_q;
  cq_id_t q1_cq_q;
  ring_idx_t q1_slot_q;
  stage_pos_t q1_pos_q;
  erm_cpl_t q1_entry_q;

  // picker: arbitration, burst size, burst FIFO
  logic [N_CQ-1:0] eligible;
  cq_id_t pick_idx;
  logic pick_valid;
  logic pick;
  logic b_valid_q;
  cq_id_t b_cq_q;
  logic b_drop_q;
  epoch_t b_epoch_q;
  ring_idx_t b_mask;
  ring_idx_t b_slot;
  logic c_valid_q;
  cq_id_t c_cq_q;
  logic c_drop_q;
  epoch_t c_epoch_q;
  ring_idx_t c_slot_q;
  ring_idx_t c_mask_q;
  count_t c_wait_q;
  logic [RING_IDX_W:0] c_wrap_q;
  addr_t c_addr_q;
  logic [PAGE_POS_W:0] c_page_room;
  count_t c_count;
  logic [LANE_W+COUNT_W-1:0] c_span_end;
  logic c_current;
  logic c_push;
  logic c_dropped;
  burst_t c_burst;

  // verilator lint_off UNUSEDSIGNAL
  // only the checker reads this one, four credits keep the burst FIFO from filling
  logic burst_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic burst_pop_valid;
  logic burst_pop;
  burst_t burst_head;

  // reader and beats
  logic rd_active_q;
  burst_t rd_q;
  logic [AXI_LEN_W-1:0] rd_beat_q;
  logic rd_start;
  logic rd_skip;
  logic rd_next;
  logic rd_issue;
  logic rd_finish;
  // verilator lint_off UNUSEDSIGNAL
  // the reader needs neither the slot nor the epoch of the hand-off copy's fields
  burst_t rd_burst;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXI_LEN_W-1:0] rd_beat;
  logic rd_room;
  logic [STAGE_ADDR_W-1:0] rd_addr;
  logic [LANES-1:0] rd_lanes;
  logic m1_valid_q;
  logic m1_last_q;
  logic [LANES-1:0] m1_lanes_q;
  erm_cpl_t [LANES-1:0] lane_rdata;
  erm_cplwr_beat_t m1_beat;
  logic [$clog2(BEAT_FIFO_DEPTH+1)-1:0] beat_fill;
  // verilator lint_off UNUSEDSIGNAL
  // the beat FIFO's push is only offered when the read was issued with room for it
  logic beat_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  // hand-off and write-done path
  logic out_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the slot of a burst handed over is read by the destroy checker only
  burst_t out_q;
  // verilator lint_on UNUSEDSIGNAL
  logic out_free;
  logic out_fire;
  // verilator lint_off UNUSEDSIGNAL
  // only the checker reads these two, four credits keep the done FIFO from filling
  logic done_push_ready;
  logic done_valid;
  // verilator lint_on UNUSEDSIGNAL
  done_t done_in;
  done_t done_head;
  logic [N_CQ-1:0] written;

  // accept into the queue's next slot
  assign accept = seq_cq_cpl_valid && cq_seq_ready[seq_cq_cpl.cq];
  assign accept_write = accept && !error_q[seq_cq_cpl.cq];
  assign accept_drop = accept && error_q[seq_cq_cpl.cq];

  always_comb begin
    accept_entry = seq_cq_cpl.entry;
    accept_entry.phase = phase_q[seq_cq_cpl.cq];
  end

  // A slot's staging position is its host entry index modulo 32, so lane = address bits 6:4.
  assign accept_pos = regs_cq_cfg[seq_cq_cpl.cq].base[CQ_ALIGN_W+:STAGE_POS_W] +
      stage_pos_t'(alloc_q[seq_cq_cpl.cq]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else begin
      q1_valid_q <= accept_write;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_write) begin
      q1_cq_q <= seq_cq_cpl.cq;
      q1_slot_q <= alloc_q[seq_cq_cpl.cq];
      q1_pos_q <= accept_pos;
      q1_entry_q <= accept_entry;
    end
  end

  // staging RAM, one per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    erm_ram_1r1w #(
        .WIDTH($bits(erm_cpl_t)),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk    (clk),
        .wr_en  (q1_valid_q && (q1_pos_q[LANE_W-1:0] == lane_t'(lane))),
        .wr_addr({q1_cq_q, q1_pos_q[STAGE_POS_W-1:LANE_W]}),
        .wr_data(q1_entry_q),
        .rd_en  (rd_issue),
        .rd_addr(rd_addr),
        .rd_data(lane_rdata[lane])
    );
  end

  // pick a queue with staged entries, a drop for a queue in error
  always_comb begin
    for (int unsigned q = 0; q < N_CQ; q++) begin
      eligible[q] = enable_q[q] && regs_cq_cfg[q].enable && (staged_q[q] != pick_q[q]) &&
          !forming_q[q] && (error_q[q] || (credits_q != BURSTS_W'(CQ_BURSTS)));
    end
  end

  // unused arbiter and FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_rr_arb #(
      .N(N_CQ)
  ) u_pick_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (eligible),
      .gnt_accept(pick),
      .gnt       (),
      .gnt_idx   (pick_idx),
      .gnt_valid (pick_valid)
  );

  assign pick = pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      b_valid_q <= pick;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      b_cq_q <= pick_idx;
      b_drop_q <= error_q[pick_idx];
      b_epoch_q <= epoch_q[pick_idx];
    end
  end

  // burst limits: the entries staged, the ring's wrap and the 4 KiB page
  assign b_mask = size_mask(regs_cq_cfg[b_cq_q].log2_size);
  assign b_slot = pick_q[b_cq_q];

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_cq_q <= b_cq_q;
      c_drop_q <= b_drop_q;
      c_epoch_q <= b_epoch_q;
      c_slot_q <= b_slot;
      c_mask_q <= b_mask;
      c_wait_q <= count_t'((staged_q[b_cq_q] - b_slot) & b_mask);
      c_wrap_q <= {1'b0, ~b_slot & b_mask} + 1'b1;
      c_addr_q <= regs_cq_cfg[b_cq_q].base + ADDR_W'({b_slot, CQ_ALIGN_W'(0)});
    end
  end

  assign c_page_room = (PAGE_POS_W + 1)'(PAGE_ENTRIES) -
      (PAGE_POS_W + 1)'(c_addr_q[CQ_ALIGN_W+:PAGE_POS_W]);

  always_comb begin
    c_count = c_wait_q;
    if ((RING_IDX_W + 1)'(c_count) > c_wrap_q) begin
      c_count = count_t'(c_wrap_q);
    end
    if ((PAGE_POS_W + 1)'(c_count) > c_page_room) begin
      c_count = count_t'(c_page_room);
    end
  end

  assign c_span_end = (LANE_W + COUNT_W)'(c_addr_q[CQ_ALIGN_W+:LANE_W]) +
      (LANE_W + COUNT_W)'(c_count) - 1'b1;
  assign c_current = (c_epoch_q == epoch_q[c_cq_q]);
  assign c_push = c_valid_q && !c_drop_q;
  assign c_dropped = c_valid_q && c_drop_q && c_current;

  assign c_burst.cq = c_cq_q;
  assign c_burst.epoch = c_epoch_q;
  assign c_burst.slot = c_slot_q;
  assign c_burst.count = c_count;
  assign c_burst.addr = c_addr_q;
  assign c_burst.len = AXI_LEN_W'(c_span_end >> LANE_W);
  assign c_burst.first_lane = c_addr_q[CQ_ALIGN_W+:LANE_W];
  assign c_burst.last_lane = c_span_end[LANE_W-1:0];

  erm_fifo #(
      .data_t(burst_t),
      .DEPTH (CQ_BURSTS)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(c_push),
      .push_ready(burst_push_ready),
      .push_data (c_burst),
      .pop_valid (burst_pop_valid),
      .pop_ready (burst_pop),
      .pop_data  (burst_head),
      .fill_count()
  );

  // Reader: one staging line a cycle while the beat FIFO has room. The hand-off goes out with
  // the first line read, so the beat is in the FIFO before the AW can reach the W channel. A
  // burst of a queue disabled since its pick leaves without a read, as if it had been answered.
  assign out_free = !out_valid_q || dma_cq_wr_ready;
  assign out_fire = out_valid_q && dma_cq_wr_ready;
  assign rd_room = (32'(beat_fill) + 32'(m1_valid_q)) < BEAT_FIFO_DEPTH;
  assign rd_skip = !rd_active_q && burst_pop_valid &&
      (burst_head.epoch != epoch_q[burst_head.cq]);
  assign rd_start = !rd_active_q && burst_pop_valid && !rd_skip && out_free && rd_room;
  assign rd_next = rd_active_q && rd_room;
  assign rd_issue = rd_start || rd_next;
  assign burst_pop = rd_start || rd_skip;
  assign rd_burst = rd_start ? burst_head : rd_q;
  assign rd_beat = rd_start ? '0 : rd_beat_q;
  assign rd_finish = rd_issue && (rd_beat == rd_burst.len);
  assign rd_addr = {
    rd_burst.cq, stage_line_t'(rd_burst.addr[CQ_ALIGN_W+LANE_W+:STAGE_LINE_W] + stage_line_t'(rd_beat))
  };

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rd_lanes[lane] = ((rd_beat != '0) || (lane_t'(lane) >= rd_burst.first_lane)) &&
          ((rd_beat != rd_burst.len) || (lane_t'(lane) <= rd_burst.last_lane));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      m1_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_active_q <= !rd_finish;
      end
      m1_valid_q <= rd_issue;
      if (rd_start) begin
        out_valid_q <= 1'b1;
      end else if (dma_cq_wr_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      rd_q  <= burst_head;
      out_q <= burst_head;
    end
    if (rd_issue) begin
      rd_beat_q  <= rd_beat + 1'b1;
      m1_last_q  <= (rd_beat == rd_burst.len);
      m1_lanes_q <= rd_lanes;
    end
  end

  always_comb begin
    m1_beat.last = m1_last_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      m1_beat.data[lane*CPL_BYTES*8+:CPL_BYTES*8] = lane_rdata[lane];
      m1_beat.strb[lane*CPL_BYTES+:CPL_BYTES] = {CPL_BYTES{m1_lanes_q[lane]}};
    end
  end

  erm_fifo #(
      .data_t(erm_cplwr_beat_t),
      .DEPTH (BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m1_valid_q),
      .push_ready(beat_push_ready),
      .push_data (m1_beat),
      .pop_valid (cq_dma_beat_valid),
      .pop_ready (dma_cq_beat_ready),
      .pop_data  (cq_dma_beat),
      .fill_count(beat_fill)
  );

  assign cq_dma_wr_valid = out_valid_q;
  assign cq_dma_wr.cq = out_q.cq;
  assign cq_dma_wr.addr = out_q.addr;
  assign cq_dma_wr.len = out_q.len;

  // queue and entry count of each burst out, in request order
  assign done_in.cq = out_q.cq;
  assign done_in.count = out_q.count;

  erm_fifo #(
      .data_t(done_t),
      .DEPTH (CQ_BURSTS)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_fire),
      .push_ready(done_push_ready),
      .push_data (done_in),
      .pop_valid (done_valid),
      .pop_ready (dma_cq_wr_done),
      .pop_data  (done_head),
      .fill_count()
  );

  // per-queue indices, burst counts and readiness
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= '0;
      alloc_q        <= '0;
      staged_q       <= '0;
      pick_q         <= '0;
      release_q      <= '0;
      tail_q         <= '0;
      phase_q        <= '1;
      enable_q       <= '0;
      ready_q        <= '0;
      error_q        <= '0;
      forming_q      <= '0;
      epoch_q        <= '0;
      bursts_q       <= '0;
      stale_q        <= '0;
      signal_q       <= '0;
      credits_q      <= '0;
      drop_pending_q <= '0;
      drop_count_q   <= '0;
    end else begin
      logic [DROP_W-1:0] drop_add;
      bursts_t credits_next;
      drop_add = '0;
      credits_next = credits_q + bursts_t'(pick && !error_q[pick_idx]) -
          bursts_t'(dma_cq_wr_done) - bursts_t'(rd_skip);
      for (int unsigned q = 0; q < N_CQ; q++) begin
        ring_idx_t mask;
        ring_idx_t alloc_next;
        ring_idx_t head_next;
        ring_idx_t release_next;
        ring_idx_t occupancy_next;
        logic take;
        logic picked;
        logic formed;
        logic read_out;
        logic done;
        logic done_stale;
        logic failed;
        logic skipped;
        bursts_t bursts_next;

        mask = size_mask(regs_cq_cfg[q].log2_size);
        take = accept_write && (seq_cq_cpl.cq == cq_id_t'(q));
        picked = pick && (pick_idx == cq_id_t'(q));
        formed = c_valid_q && (c_cq_q == cq_id_t'(q));
        read_out = rd_finish && (rd_burst.cq == cq_id_t'(q)) && (rd_burst.epoch == epoch_q[q]);
        done = dma_cq_wr_done && (done_head.cq == cq_id_t'(q));
        done_stale = done && (stale_q[q] != '0);
        failed = done && !done_stale && dma_cq_wr_err;
        skipped = rd_skip && (burst_head.cq == cq_id_t'(q));

        // from the failed burst on, every entry of a queue in error counts as dropped
        if (failed || (done_stale && error_q[q])) begin
          drop_add = drop_add + DROP_W'(done_head.count);
        end
        if (formed && c_dropped) begin
          drop_add = drop_add + DROP_W'(c_count);
        end

        alloc_next = take ? (alloc_q[q] + 1'b1) & mask : alloc_q[q];
        head_next = (regs_cq_db.valid && (regs_cq_db.index == 5'(q))) ?
            regs_cq_db.value & mask : head_q[q];
        release_next = release_q[q];
        if (read_out) begin
          release_next = (release_next + ring_idx_t'(rd_burst.count)) & mask;
        end
        if (formed && c_dropped) begin
          release_next = (release_next + ring_idx_t'(c_count)) & mask;
        end
        occupancy_next = (alloc_next - release_next) & mask;
        bursts_next = bursts_q[q] + bursts_t'(picked && !error_q[q]) - bursts_t'(done) -
            bursts_t'(skipped);

        enable_q[q] <= regs_cq_cfg[q].enable;
        bursts_q[q] <= bursts_next;
        forming_q[q] <= (forming_q[q] || picked) && !formed;
        stale_q[q] <= stale_q[q] - bursts_t'(done_stale) - bursts_t'(skipped);

        // a disabled queue sits at slot 0 with phase 1, and what it had out is stale
        if (!regs_cq_cfg[q].enable) begin
          head_q[q]    <= '0;
          alloc_q[q]   <= '0;
          staged_q[q]  <= '0;
          pick_q[q]    <= '0;
          release_q[q] <= '0;
          tail_q[q]    <= '0;
          phase_q[q]   <= 1'b1;
          ready_q[q]   <= 1'b0;
          error_q[q]   <= 1'b0;
          signal_q[q]  <= '0;
        end else begin
          if (failed) begin
            error_q[q] <= 1'b1;
          end
          head_q[q] <= head_next;
          alloc_q[q] <= alloc_next;
          if (take && (alloc_next == '0)) begin
            phase_q[q] <= !phase_q[q];
          end
          if (q1_valid_q && (q1_cq_q == cq_id_t'(q))) begin
            staged_q[q] <= (q1_slot_q + 1'b1) & mask;
          end
          if (formed && c_current) begin
            pick_q[q] <= (c_slot_q + ring_idx_t'(c_count)) & c_mask_q;
          end
          release_q[q] <= release_next;
          if (done && !done_stale && !dma_cq_wr_err) begin
            tail_q[q] <= (tail_q[q] + ring_idx_t'(done_head.count)) & mask;
          end
          signal_q[q] <= signal_q[q] - SIGNAL_W'(written[q]) +
              ((done && !done_stale && !dma_cq_wr_err) ? SIGNAL_W'(done_head.count) : '0);
          ready_q[q] <= (((alloc_next + 1'b1) & mask) != head_next) &&
              (32'(occupancy_next) < STAGE_ENTRIES);
        end
        if (enable_q[q] && !regs_cq_cfg[q].enable) begin
          epoch_q[q] <= epoch_q[q] + 1'b1;
          stale_q[q] <= bursts_next;
        end else if (failed) begin
          stale_q[q] <= bursts_next;
        end
      end
      credits_q <= credits_next;
      drop_pending_q <= drop_pending_q + drop_add - DROP_W'(drop_pending_q != '0);
      drop_count_q <= 2'(accept_drop) + 2'(drop_pending_q != '0);
    end
  end

  // a queue disabled in the cycle before its ready bit falls still refuses
  always_comb begin
    for (int unsigned q = 0; q < N_CQ; q++) begin
      cq_seq_ready[q] = (ready_q[q] || error_q[q]) && regs_cq_cfg[q].enable;
    end
  end

  assign cq_regs_tail = tail_q;
  assign cq_regs_error = error_q;
  assign cq_regs_drop_count = drop_count_q;

  // Interrupt moderation counts the entries of a burst one a cycle from its write response.
  for (genvar q = 0; q < N_CQ; q++) begin : g_moderation
    assign written[q] = (signal_q[q] != '0);

    erm_cq_moderation u_moderation (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (regs_cq_cfg[q].enable),
        .irq_enable(regs_cq_cfg[q].irq_enable),
        .mod_count (regs_cq_cfg[q].mod_count),
        .mod_timer (regs_cq_cfg[q].mod_timer),
        .written   (written[q]),
        .irq       (irq[q])
    );
  end

endmodule
