// Assertions on the register slave's handshakes
module erm_regs_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,

    input logic       regs_sq_db_valid,
    input logic [4:0] regs_sq_db_index,
    input logic       regs_cq_db_valid,
    input logic [4:0] regs_cq_db_index,

    input logic          regs_comm_cmd_valid,
    input logic          comm_regs_cmd_ready,
    input erm_comm_cmd_t regs_comm_cmd,
    input logic          comm_regs_cmd_done,

    input logic     regs_cnt_rd_valid,
    input logic     cnt_regs_rd_ready,
    input comm_id_t regs_cnt_rd_comm,
    input cnt_idx_e regs_cnt_rd_idx,
    input logic     cnt_regs_rd_rsp_valid,

    input logic cmd_wait_q,
    input logic cnt_wait_q
);

  // held until taken
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_comm_cmd_valid && !comm_regs_cmd_ready |=> regs_comm_cmd_valid && $stable(
      regs_comm_cmd
  ));
  a_cnt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_cnt_rd_valid && !cnt_regs_rd_ready |=>
      regs_cnt_rd_valid && $stable(
      regs_cnt_rd_comm
  ) && $stable(
      regs_cnt_rd_idx
  ));

  // one register command and one counter read at a time
  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_wait_q |-> !regs_comm_cmd_valid);
  a_cmd_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    comm_regs_cmd_done |-> cmd_wait_q || (regs_comm_cmd_valid && comm_regs_cmd_ready));
  a_cnt_single :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_wait_q |-> !regs_cnt_rd_valid);
  a_cnt_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_regs_rd_rsp_valid |-> cnt_wait_q);

  // doorbells name an existing ring or queue
  a_sq_db_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_sq_db_valid |-> regs_sq_db_index < 5'(N_RINGS));
  a_cq_db_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_cq_db_valid |-> regs_cq_db_index < 5'(N_CQ));

  // nothing is accepted or offered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid && !regs_comm_cmd_valid && !regs_cnt_rd_valid &&
              !regs_sq_db_valid && !regs_cq_db_valid);
    end
  end

endmodule
