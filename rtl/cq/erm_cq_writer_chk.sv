// Assertions on the completion writer: handshakes, the burst rule, credits and room
module erm_cq_writer_chk
  import erm_pkg::*;
#(
    parameter int unsigned STAGE_ENTRIES = 32,
    parameter int unsigned CQ_BURSTS = 4
) (
    input logic clk,
    input logic rst_n,

    input erm_cq_cfg_t [N_CQ-1:0] regs_cq_cfg,

    input cq_id_t            seq_cq_cpl_cq,
    input logic   [N_CQ-1:0] cq_seq_ready,

    input logic                      cq_dma_wr_valid,
    input logic                      dma_cq_wr_ready,
    input erm_cplwr_req_t            cq_dma_wr,
    input logic                      cq_dma_beat_valid,
    input logic                      dma_cq_beat_ready,
    input erm_cplwr_beat_t           cq_dma_beat,
    input logic                      dma_cq_wr_done,
    input logic           [N_CQ-1:0] irq,

    input logic accept,
    input logic out_fire,
    input logic done_push_ready,
    input logic done_valid,
    input logic beat_push_ready,
    input logic m1_valid_q,
    input logic burst_push_ready,
    input logic c_push,

    // the burst at its formation
    input logic                  c_valid_q,
    input logic                  c_drop_q,
    input logic      [      5:0] c_count,
    input logic      [      5:0] c_wait_q,
    input logic      [RING_IDX_W:0] c_wrap_q,
    input logic      [      8:0] c_page_room,
    input logic      [      2:0] credits_q,
    input ring_idx_t [N_CQ-1:0] alloc_q,
    input ring_idx_t [N_CQ-1:0] release_q,
    input logic      [N_CQ-1:0][7:0] signal_q,
    input logic      [      9:0] drop_pending_q,

    input logic      [N_CQ-1:0] error_q,
    input ring_idx_t [N_CQ-1:0] cq_regs_tail
);

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_valid && !dma_cq_wr_ready |=> cq_dma_wr_valid && $stable(
      cq_dma_wr
  ));
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_beat_valid && !dma_cq_beat_ready |=> cq_dma_beat_valid && $stable(
      cq_dma_beat
  ));

  // an accepted completion always has a slot
  a_accept_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> regs_cq_cfg[seq_cq_cpl_cq].enable);

  // done FIFO follows the bursts exactly, and no FIFO refuses a push
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> done_push_ready);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cq_wr_done |-> done_valid);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid_q |-> beat_push_ready);
  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) c_push |-> burst_push_ready);

  // The burst rule: every entry staged when the queue was picked goes into its burst, unless
  // the ring's wrap or a 4 KiB boundary comes first, and a burst never crosses either.
  a_burst_takes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_valid_q |-> c_count == c_wait_q || (RING_IDX_W + 1)'(c_count) == c_wrap_q ||
      9'(c_count) == c_page_room);
  a_burst_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_valid_q |-> c_count != '0 && (RING_IDX_W + 1)'(c_count) <= c_wrap_q &&
      9'(c_count) <= c_page_room && 32'(c_count) <= STAGE_ENTRIES);
  a_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_valid |-> 32'(cq_dma_wr.len) < (STAGE_ENTRIES * CPL_BYTES + LINE_BYTES) / LINE_BYTES);

  // at most four completion bursts out, and the counts stay in range
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_q) <= CQ_BURSTS);
  a_drops_range :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pending_q != '1);

  for (genvar q = 0; q < N_CQ; q++) begin : g_queue
    // the tail of a queue in error stays at the failed burst until the queue is disabled
    a_error_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      error_q[q] && regs_cq_cfg[q].enable |=> !regs_cq_cfg[q].enable || $stable(
        cq_regs_tail[q]
    ));
    a_stage_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_cq_cfg[q].enable |->
        (32'(ring_idx_t'(alloc_q[q] - release_q[q])) & ((32'd1 << regs_cq_cfg[q].log2_size) - 1))
        <= STAGE_ENTRIES || error_q[q]);
    a_signal_range :
    assert property (@(posedge clk) disable iff (!rst_n) signal_q[q] != '1);
  end

  // entries are 16-byte aligned, and a beat strobes whole entries
  a_wr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cq_dma_wr_valid |-> cq_dma_wr.addr[$clog2(
      CPL_BYTES
  )-1:0] == '0);

  for (genvar lane = 0; lane < LINE_BYTES / CPL_BYTES; lane++) begin : g_lane
    a_whole_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
      cq_dma_beat_valid |-> cq_dma_beat.strb[lane*CPL_BYTES+:CPL_BYTES] == '0 ||
        cq_dma_beat.strb[lane*CPL_BYTES+:CPL_BYTES] == '1);
  end

  c_burst_many :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid_q && !c_drop_q && c_count > 6'd8);
  c_burst_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    c_valid_q && !c_drop_q && (RING_IDX_W + 1)'(c_count) == c_wrap_q && c_count < c_wait_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (cq_seq_ready == '0 && !cq_dma_wr_valid && irq == '0);
    end
  end

endmodule
