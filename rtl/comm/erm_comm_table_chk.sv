// Assertions of the communicator table
module erm_comm_table_chk
  import erm_pkg::*;
#(
    parameter int unsigned USER_W = 9
) (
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
    input logic            user_push_ready,

    // user counts of the state pipeline
    input logic                   users_write,
    input logic                   users_up,
    input logic                   users_down,
    input logic [     USER_W-1:0] active_before,
    input logic [     USER_W-1:0] other_before,
    input logic [     USER_W-1:0] future_before,
    input logic [     USER_W-1:0] active_after,
    input logic [     USER_W-1:0] other_after,
    input logic [     USER_W-1:0] future_after,
    input logic                   pool_user_valid,
    input logic                   pool_user_inc,
    input logic [POOL_BLOCKS-1:0] pool_user_slots,
    input logic [POOL_BLOCKS-1:0] pool_user_match
);

  localparam int unsigned CMD_BOUND = 16;
  localparam int unsigned USERS_MAX = N_CTX + POOL_BLOCKS;

  int unsigned cmd_outstanding;
  int unsigned seq_outstanding;
  int unsigned users_before;
  int unsigned users_after;

  assign users_before = 32'(active_before) + 32'(other_before) + 32'(future_before);
  assign users_after  = 32'(active_after) + 32'(other_after) + 32'(future_after);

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

  // A user count that wraps shows as users made or lost, because every write
  // changes the sum by the users that came or left and nothing else.
  a_users_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    users_write |-> users_after == users_before + 32'(users_up) - 32'(users_down));
  a_users_bound :
  assert property (@(posedge clk) disable iff (!rst_n) users_write |-> users_after <= USERS_MAX);

  // every pool user has a slot and leaves from its own key
  a_pool_user_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_user_valid && pool_user_inc |-> pool_user_slots != '1);
  a_pool_user_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_user_valid && !pool_user_inc |-> pool_user_match != '0);

endmodule
