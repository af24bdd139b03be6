// Assertions on the completion writer: handshakes, FIFOs, room for every accepted entry
module erm_cq_writer_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input erm_cq_cfg_t [N_CQ-1:0] regs_cq_cfg,

    input cq_id_t            seq_cq_cpl_cq,
    input logic   [N_CQ-1:0] cq_seq_ready,

    input logic                      cq_dma_wr_valid,
    input logic                      dma_cq_wr_ready,
    input erm_cplwr_req_t            cq_dma_wr,
    input logic                      dma_cq_wr_done,
    input logic           [N_CQ-1:0] irq,

    input logic accept,
    input logic q1_valid_q,
    input logic q1_push,
    input logic out_fire,
    input logic done_push_ready,
    input logic done_valid,

    input logic      [N_CQ-1:0] error_q,
    input ring_idx_t [N_CQ-1:0] cq_regs_tail
);

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_valid && !dma_cq_wr_ready |=> cq_dma_wr_valid && $stable(
      cq_dma_wr
  ));

  // an accepted completion always has a slot and a place in the entry path
  a_accept_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> regs_cq_cfg[seq_cq_cpl_cq].enable);
  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !q1_valid_q || q1_push);

  // done FIFO follows the writes exactly
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> done_push_ready);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cq_wr_done |-> done_valid);

  // the tail of a queue in error stays at the failed entry until the queue is disabled
  for (genvar q = 0; q < N_CQ; q++) begin : g_error
    a_error_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      error_q[q] && regs_cq_cfg[q].enable |=> !regs_cq_cfg[q].enable || $stable(
        cq_regs_tail[q]
    ));
  end

  // entries are 16-byte aligned
  a_wr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cq_dma_wr_valid |-> cq_dma_wr.addr[$clog2(
      CPL_BYTES
  )-1:0] == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (cq_seq_ready == '0 && !cq_dma_wr_valid && irq == '0);
    end
  end

endmodule
