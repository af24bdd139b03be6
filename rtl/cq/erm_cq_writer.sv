// Completion writer for the 16 host completion queues.
//
// An accepted completion takes its queue's next slot and phase at once, so the
// full test counts entries still on their way to host memory. Entries pass an
// address stage, a small FIFO and an output register to the DMA engine, and a
// FIFO of queue numbers follows the writes so that each write-done pulse
// advances the right tail. Disabling a queue makes its entries in flight stale,
// so they are dropped before the DMA or their write-done pulses are ignored. A
// failed entry write does the same and leaves the queue in its error state,
// where completions are taken at once and dropped until the queue is disabled.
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

    // entry writes
    output logic           cq_dma_wr_valid,
    input  logic           dma_cq_wr_ready,
    output erm_cplwr_req_t cq_dma_wr,
    input  logic           dma_cq_wr_done,
    input  logic           dma_cq_wr_err,

    output logic [N_CQ-1:0] irq
);

  localparam int unsigned ENTRY_FIFO_DEPTH = 4;
  localparam int unsigned DONE_FIFO_DEPTH = 32;
  localparam int unsigned FLIGHT_W = $clog2(DONE_FIFO_DEPTH + ENTRY_FIFO_DEPTH + 3);
  localparam int unsigned CQ_ALIGN_W = $clog2(CPL_BYTES);

  typedef logic [FLIGHT_W-1:0] flight_t;

  typedef struct packed {
    cq_id_t         cq;
    erm_cplwr_req_t wr;
  } pending_t;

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
  logic [N_CQ-1:0] phase_q;
  ring_idx_t [N_CQ-1:0] tail_q;
  logic [N_CQ-1:0] enable_q;
  logic [N_CQ-1:0] ready_q;
  flight_t [N_CQ-1:0] queued_q;
  flight_t [N_CQ-1:0] issued_q;
  flight_t [N_CQ-1:0] stale_queued_q;
  flight_t [N_CQ-1:0] stale_issued_q;
  logic [N_CQ-1:0] error_q;
  logic [1:0] drop_count_q;

  // entry path
  logic accept;
  logic accept_write;
  erm_cpl_t accept_entry;
  logic q1_valid_q;
  cq_id_t q1_cq_q;
  ring_idx_t q1_slot_q;
  logic [ADDR_W-1:CQ_ALIGN_W] q1_base_q;
  erm_cpl_t q1_entry_q;
  pending_t q1_pending;
  logic q1_push;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic fifo_pop;
  pending_t fifo_head;
  logic [$clog2(ENTRY_FIFO_DEPTH+1)-1:0] fifo_fill;
  logic head_stale;
  logic out_valid_q;
  pending_t out_q;
  logic out_free;
  logic out_load;
  logic out_fire;
  logic [$clog2(ENTRY_FIFO_DEPTH+3)-1:0] buffered;

  // write-done path
  // verilator lint_off UNUSEDSIGNAL
  // only the checker reads these two, room in the done FIFO is reserved before a write goes out
  logic done_push_ready;
  logic done_valid;
  // verilator lint_on UNUSEDSIGNAL
  cq_id_t done_cq;
  logic [$clog2(DONE_FIFO_DEPTH+1)-1:0] done_fill;
  logic [N_CQ-1:0] written;

  // accept into the queue's next slot
  assign accept = seq_cq_cpl_valid && cq_seq_ready[seq_cq_cpl.cq];
  assign accept_write = accept && !error_q[seq_cq_cpl.cq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else if (accept_write) begin
      q1_valid_q <= 1'b1;
    end else if (q1_push) begin
      q1_valid_q <= 1'b0;
    end
  end

  always_comb begin
    accept_entry = seq_cq_cpl.entry;
    accept_entry.phase = phase_q[seq_cq_cpl.cq];
  end

  always_ff @(posedge clk) begin
    if (accept_write) begin
      q1_cq_q <= seq_cq_cpl.cq;
      q1_slot_q <= alloc_q[seq_cq_cpl.cq];
      q1_base_q <= regs_cq_cfg[seq_cq_cpl.cq].base[ADDR_W-1:CQ_ALIGN_W];
      q1_entry_q <= accept_entry;
    end
  end

  // entry address, then the FIFO
  assign q1_pending.cq = q1_cq_q;
  assign q1_pending.wr.cq = q1_cq_q;
  assign q1_pending.wr.entry = q1_entry_q;
  assign q1_pending.wr.addr = {q1_base_q + (ADDR_W - CQ_ALIGN_W)'(q1_slot_q), CQ_ALIGN_W'(0)};
  assign q1_push = q1_valid_q && fifo_push_ready;

  erm_fifo #(
      .data_t(pending_t),
      .DEPTH (ENTRY_FIFO_DEPTH)
  ) u_entry_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(q1_valid_q),
      .push_ready(fifo_push_ready),
      .push_data (q1_pending),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_head),
      .fill_count(fifo_fill)
  );

  // Stale entries leave the FIFO without a write. The output register only
  // loads while the done FIFO has room for it and for the one ahead of it.
  assign head_stale = (stale_queued_q[fifo_head.cq] != '0);
  assign out_fire = out_valid_q && dma_cq_wr_ready;
  assign out_free = !out_valid_q || dma_cq_wr_ready;
  assign out_load = fifo_pop_valid && !head_stale && out_free && (done_fill <= ($bits(
      done_fill
  ))'(DONE_FIFO_DEPTH - 2));
  assign fifo_pop = fifo_pop_valid && (head_stale || out_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (dma_cq_wr_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= fifo_head;
    end
  end

  assign cq_dma_wr_valid = out_valid_q;
  assign cq_dma_wr = out_q.wr;

  // queue of each write in flight, in request order
  erm_fifo #(
      .data_t(cq_id_t),
      .DEPTH (DONE_FIFO_DEPTH)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_fire),
      .push_ready(done_push_ready),
      .push_data (out_q.cq),
      .pop_valid (done_valid),
      .pop_ready (dma_cq_wr_done),
      .pop_data  (done_cq),
      .fill_count(done_fill)
  );

  // per-queue indices, flight counts and readiness
  assign buffered = ($bits(buffered))'(q1_valid_q) + ($bits(buffered))'(fifo_fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= '0;
      alloc_q        <= '0;
      phase_q        <= '1;
      tail_q         <= '0;
      enable_q       <= '0;
      ready_q        <= '0;
      queued_q       <= '0;
      issued_q       <= '0;
      stale_queued_q <= '0;
      stale_issued_q <= '0;
      error_q        <= '0;
      drop_count_q   <= '0;
      written        <= '0;
    end else begin
      logic [1:0] drops;
      drops = '0;
      for (int unsigned q = 0; q < N_CQ; q++) begin
        ring_idx_t mask;
        ring_idx_t alloc_next;
        ring_idx_t head_next;
        ring_idx_t tail_next;
        logic phase_next;
        logic take;
        logic dropped;
        logic loaded;
        logic done;
        logic done_stale;
        logic failed;
        flight_t queued_next;
        flight_t issued_next;
        flight_t stale_queued_next;
        flight_t stale_issued_next;

        mask = size_mask(regs_cq_cfg[q].log2_size);
        take = accept_write && (seq_cq_cpl.cq == cq_id_t'(q));
        dropped = fifo_pop && head_stale && (fifo_head.cq == cq_id_t'(q));
        loaded = out_load && (fifo_head.cq == cq_id_t'(q));
        done = dma_cq_wr_done && (done_cq == cq_id_t'(q));
        done_stale = done && (stale_issued_q[q] != '0);
        failed = done && !done_stale && dma_cq_wr_err;

        // from the failed entry on, every completion of a queue in error is counted as dropped
        if (error_q[q] && accept && (seq_cq_cpl.cq == cq_id_t'(q))) begin
          drops = drops + 2'd1;
        end
        if (error_q[q] && dropped) begin
          drops = drops + 2'd1;
        end
        if ((error_q[q] && done_stale) || failed) begin
          drops = drops + 2'd1;
        end

        alloc_next = take ? (alloc_q[q] + 1'b1) & mask : alloc_q[q];
        phase_next = (take && (alloc_next == '0)) ? !phase_q[q] : phase_q[q];
        head_next = (regs_cq_db.valid && (regs_cq_db.index == 5'(q))) ?
            regs_cq_db.value & mask : head_q[q];
        tail_next = (done && !done_stale && !failed) ? (tail_q[q] + 1'b1) & mask : tail_q[q];

        queued_next = queued_q[q] + flight_t'(take) - flight_t'(dropped) - flight_t'(loaded);
        issued_next = issued_q[q] + flight_t'(loaded) - flight_t'(done);
        stale_queued_next = stale_queued_q[q] - flight_t'(dropped);
        stale_issued_next = stale_issued_q[q] - flight_t'(done_stale);

        enable_q[q] <= regs_cq_cfg[q].enable;
        queued_q[q] <= queued_next;
        issued_q[q] <= issued_next;
        written[q]  <= done && !done_stale && !failed;

        // a disabled queue sits at slot 0 with phase 1, and what it had in flight is stale
        if (!regs_cq_cfg[q].enable) begin
          head_q[q]  <= '0;
          alloc_q[q] <= '0;
          phase_q[q] <= 1'b1;
          tail_q[q]  <= '0;
          ready_q[q] <= 1'b0;
          error_q[q] <= 1'b0;
        end else begin
          if (failed) begin
            error_q[q] <= 1'b1;
          end
          head_q[q] <= head_next;
          alloc_q[q] <= alloc_next;
          phase_q[q] <= phase_next;
          tail_q[q] <= tail_next;
          ready_q[q] <= (((alloc_next + 1'b1) & mask) != head_next) && (buffered + ($bits(
              buffered
          ))'(accept_write) <= ($bits(
              buffered
          ))'(ENTRY_FIFO_DEPTH));
        end
        if ((enable_q[q] && !regs_cq_cfg[q].enable) || failed) begin
          stale_queued_q[q] <= queued_next;
          stale_issued_q[q] <= issued_next;
        end else begin
          stale_queued_q[q] <= stale_queued_next;
          stale_issued_q[q] <= stale_issued_next;
        end
      end
      drop_count_q <= drops;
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

  // interrupt moderation
  for (genvar q = 0; q < N_CQ; q++) begin : g_moderation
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
