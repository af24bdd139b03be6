// Assertions on the counter unit: no event lost, one read at a time
module erm_counters_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     rx_cnt_valid,
    input cnt_idx_e rx_cnt_idx,
    input logic     uxp_cnt_valid,
    input cnt_idx_e uxp_cnt_idx,
    input logic     seq_cnt_valid,
    input cnt_idx_e seq_cnt_idx,

    input logic     regs_cnt_rd_valid,
    input logic     cnt_regs_rd_ready,
    input comm_id_t regs_cnt_rd_comm,
    input cnt_idx_e regs_cnt_rd_idx,
    input logic     cnt_regs_rd_rsp_valid,

    input logic alloc_fail,
    input logic clear_valid_q1,
    input logic clear_push_ready,
    input logic rmw_write_q,
    input logic ram_en
);

  localparam cnt_idx_e LAST_IDX = CNT_EARLY_ABORT_DROP;

  logic read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (regs_cnt_rd_valid && cnt_regs_rd_ready) begin
      read_open_q <= 1'b1;
    end else if (cnt_regs_rd_rsp_valid) begin
      read_open_q <= 1'b0;
    end
  end

  // no increment is ever dropped
  a_cache_room :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_fail);
  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid_q1 |-> clear_push_ready);

  // events name a counter that exists
  a_rx_idx :
  assert property (@(posedge clk) disable iff (!rst_n) rx_cnt_valid |-> rx_cnt_idx <= LAST_IDX);
  a_uxp_idx :
  assert property (@(posedge clk) disable iff (!rst_n) uxp_cnt_valid |-> uxp_cnt_idx <= LAST_IDX);
  a_seq_idx :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cnt_valid |-> seq_cnt_idx <= LAST_IDX);

  // read handshake
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_cnt_rd_valid && !cnt_regs_rd_ready |=>
      regs_cnt_rd_valid && $stable(
      regs_cnt_rd_comm
  ) && $stable(
      regs_cnt_rd_idx
  ));
  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n) read_open_q |-> !cnt_regs_rd_ready);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_regs_rd_rsp_valid |-> read_open_q);

  // the write half of a read-modify-write always has the port
  a_rmw_port :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write_q |-> ram_en);

endmodule
