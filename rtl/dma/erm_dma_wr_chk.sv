// Write hub assertions: AW order and IDs, owed W beats, and granted bursts never short of data
module erm_dma_wr_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
#(
    parameter int unsigned WR_AHEAD_BEATS = 2,
    parameter int unsigned DATA_IDS = 12,
    parameter int unsigned CQ_STREAK = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [WR_CLIENTS-1:0] aw_valid,
    input logic                  cq_issue,
    input logic                  data_issue,
    input logic                  cq_yield,
    input logic                  cq_ready,
    input logic                  data_gnt_valid,
    input logic                  data_ready,
    input logic [           2:0] cq_writes_q,
    input logic [   WR_ID_W-1:0] issue_id,
    input logic [           9:0] pending_q,
    input logic [           4:0] writes_q,
    input logic [           2:0] cq_streak_q,

    input logic order_valid,
    input logic order_narrow,
    input logic w_reg_ready,
    input logic w_sel_valid,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  // one ID for completion entries, one burst per ID for the rest
  a_cq_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_issue |-> issue_id == WR_ID_W'(AXI_MAX_WRITES - 1));
  a_data_id :
  assert property (@(posedge clk) disable iff (!rst_n) data_issue |-> 32'(issue_id) < DATA_IDS);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(cq_issue && data_issue));

  // completion bursts first, except after a streak or while they wait for their own places
  a_cq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_issue && cq_ready |-> cq_yield && 32'(cq_streak_q) == CQ_STREAK);
  a_cq_waits_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid[WRC_CQ] && !cq_ready |-> 32'(cq_writes_q) == AXI_MAX_WRITES - DATA_IDS);

  // a data burst that may go is never held by completions that wait for their own places
  a_data_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_gnt_valid && data_ready && !cq_ready |-> data_issue);

  // completion bursts and data bursts keep to their own places
  a_cq_places :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(cq_writes_q) <= AXI_MAX_WRITES - DATA_IDS);
  a_data_places :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(writes_q) - 32'(cq_writes_q) <= DATA_IDS);

  // a data burst only while every granted AW owes at most two beats
  a_owed_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_issue |-> 32'(pending_q) <= WR_AHEAD_BEATS);
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(pending_q) <= WR_AHEAD_BEATS + AXI_MAX_BEATS + AXI_MAX_WRITES);
  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(writes_q) <= AXI_MAX_WRITES);

  // The burst at the head of the AW order always has its next beat, but for a narrowed one,
  // whose beats leave the narrowing unit one every four cycles.
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_valid && !order_narrow && w_reg_ready |-> w_sel_valid);

  c_cq_yield :
  cover property (@(posedge clk) disable iff (!rst_n) cq_yield && aw_valid[WRC_CQ]);
  c_full_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
    32'(writes_q) == AXI_MAX_WRITES && m_axi_bvalid && m_axi_bready);

endmodule
