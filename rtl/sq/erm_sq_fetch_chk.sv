// Assertions on command fetch: handshakes, request order, one offer per ring
module erm_sq_fetch_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    input logic                      all_sq_init_done,

    input logic           sq_dma_fetch_valid,
    input logic           dma_sq_fetch_ready,
    input erm_fetch_req_t sq_dma_fetch,
    input logic           dma_sq_beat_valid,
    input logic           sq_dma_beat_ready,
    input ring_id_t       dma_sq_beat_ring,
    input logic           dma_sq_beat_last,

    input logic      sq_seq_cmd_valid,
    input logic      seq_sq_cmd_ready,
    input erm_cmd_t  sq_seq_cmd,
    input ring_id_t  sq_seq_ring,
    input ring_idx_t sq_seq_head,
    input logic      seq_sq_result_valid,
    input ring_id_t  seq_sq_result_ring,

    input logic                                                                 sel_load,
    input logic                                                                 sel_valid_q,
    input ring_id_t                                                             sel_ring_q,
    input logic      [$clog2(SQ_BATCH_CMDS+1)-1:0]                              sel_count_q,
    input ring_idx_t                                                            sel_index_q,
    input logic                                                                 stage_req_ready,
    input logic                                                                 stage_head_valid,
    input ring_id_t                                                             stage_head_ring,
    input logic                                                                 land_valid,
    input logic                                                                 land_last,
    input logic                                                                 offer_start,
    input ring_id_t                                                             offer_ring,
    input logic      [                N_RINGS-1:0][                        1:0] state_q,
    input logic      [                N_RINGS-1:0][$clog2(SQ_BATCH_CMDS+1)-1:0] staged_q,
    input logic      [                N_RINGS-1:0][$clog2(SQ_BATCH_CMDS+1)-1:0] inflight_q
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_OFFERED = 2'd1;

  // held until taken
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_dma_fetch_valid && !dma_sq_fetch_ready |=> sq_dma_fetch_valid && $stable(
      sq_dma_fetch
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_seq_cmd_valid && !seq_sq_cmd_ready |=>
      sq_seq_cmd_valid && $stable(
      sq_seq_cmd
  ) && $stable(
      sq_seq_ring
  ) && $stable(
      sq_seq_head
  ));

  // batches of one to eight commands that stay inside the ring
  a_fetch_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_dma_fetch_valid |->
      sq_dma_fetch.bytes >= 10'd64 && sq_dma_fetch.bytes <= 10'd512 &&
      sq_dma_fetch.bytes[5:0] == '0 && sq_dma_fetch.addr[5:0] == '0);
  a_fetch_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid_q |->
      ({1'b0, sel_index_q} + 17'(sel_count_q)) <= (17'd1 << regs_sq_cfg[sel_ring_q].log2_size));
  a_fetch_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) sel_load |-> all_sq_init_done);

  // request FIFO: no push when full, no beat without a request, beats in request order
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) sel_load |-> stage_req_ready);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_sq_beat_valid && sq_dma_beat_ready |-> stage_head_valid);
  a_beat_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |-> dma_sq_beat_ring == stage_head_ring && dma_sq_beat_last == land_last);

  // one offer per ring between offer and result, and at most eight commands staged or on the way
  a_offer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) offer_start |-> state_q[offer_ring] == STATE_IDLE);
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sq_result_valid |-> state_q[seq_sq_result_ring] == STATE_OFFERED);
  for (genvar r = 0; r < N_RINGS; r++) begin : g_ring
    a_staging_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      5'(staged_q[r]) + 5'(inflight_q[r]) <= 5'(SQ_BATCH_CMDS));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (!sq_dma_fetch_valid && !sq_dma_beat_ready && !sq_seq_cmd_valid);
    end
  end

endmodule
