// Assertions of the communicator table
module erm_comm_table_chk
  import erm_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            regs_comm_cmd_valid,
    input logic            comm_regs_cmd_ready,
    input erm_comm_cmd_t   regs_comm_cmd,
    input logic            comm_regs_cmd_done,
    input logic            seq_comm_rd_valid,
    input logic            comm_seq_rd_ready,
    input comm_id_t        seq_comm_rd_comm,
    input logic            comm_seq_rsp_valid,
    input logic            seq_comm_commit_valid,
    input logic            comm_seq_commit_ready,
    input erm_commit_req_t seq_comm_commit,
    input logic            comm_seq_commit_done,
    input logic            seq_comm_admit_valid,
    input logic            admit_push_ready,
    input logic            seq_comm_release_valid,
    input logic            release_push_ready,
    input logic            uxp_comm_user_valid,
    input logic            user_push_ready
);

  localparam int unsigned CMD_BOUND = 16;

  int unsigned cmd_outstanding;
  int unsigned seq_outstanding;

  // request bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_outstanding <= 0;
      seq_outstanding <= 0;
    end else begin
      cmd_outstanding <= cmd_outstanding + 32'(regs_comm_cmd_valid && comm_regs_cmd_ready) -
          32'(comm_regs_cmd_done);
      seq_outstanding <= seq_outstanding +
          32'((seq_comm_rd_valid && comm_seq_rd_ready) ||
              (seq_comm_commit_valid && comm_seq_commit_ready)) - 32'(comm_seq_rsp_valid);
    end
  end

  // handshakes
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_comm_cmd_valid && !comm_regs_cmd_ready |=> regs_comm_cmd_valid && $stable(
      regs_comm_cmd
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comm_rd_valid && !comm_seq_rd_ready |=> seq_comm_rd_valid && $stable(
      seq_comm_rd_comm
  ));
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comm_commit_valid && !comm_seq_commit_ready |=>
      seq_comm_commit_valid && $stable(
      seq_comm_commit
  ));

  // answers
  a_cmd_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_comm_cmd_valid && comm_regs_cmd_ready |-> ##[1:CMD_BOUND] comm_regs_cmd_done);
  a_cmd_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) comm_regs_cmd_done |-> cmd_outstanding != 0);
  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) comm_seq_rsp_valid |-> seq_outstanding != 0);
  a_commit_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) comm_seq_commit_done |-> comm_seq_rsp_valid);

  // event queues never overflow
  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comm_admit_valid |-> admit_push_ready);
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comm_release_valid |-> release_push_ready);
  a_user_room :
  assert property (@(posedge clk) disable iff (!rst_n) uxp_comm_user_valid |-> user_push_ready);

endmodule
