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
    input commit_res_e     comm_seq_commit_res,
    input logic            seq_comm_admit_valid,
    input logic            admit_push_ready,
    input logic            seq_comm_release_valid,
    input logic            release_push_ready,
    input logic            uxp_comm_user_valid,
    input logic            user_push_ready,
    input logic            comm_uxp_commit_valid,
    input comm_id_t        comm_uxp_commit_comm,
    input gen_t            comm_uxp_commit_gen,
    input logic            comm_all_destroy_valid,
    input comm_id_t        comm_all_destroy_comm,
    input logic            timer_push_valid,
    input comm_id_t        timer_push_comm,
    input logic            drain_valid,
    input logic            drain_ready,
    input comm_id_t        drain_comm,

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
    input logic [POOL_BLOCKS-1:0] pool_user_match,

    // drain state of the state pipeline
    input logic     update_valid,
    input comm_id_t update_comm,
    input logic     update_timing,
    input logic     pending_before,
    input logic     pending_after,

    // quiet time setting
    input logic [31:0] drain_quiet
);

  localparam int unsigned CMD_BOUND = 16;
  localparam int unsigned USERS_MAX = N_CTX + POOL_BLOCKS;

  int unsigned cmd_outstanding;
  int unsigned seq_outstanding;
  int unsigned users_before;
  int unsigned users_after;

  // communicators and drains as the commits and destroys left them
  logic [N_COMM-1:0] comm_valid_q;
  gen_t comm_gen_q[N_COMM];
  logic [N_COMM-1:0] drain_pending_q;
  gen_t drain_oldest_q[N_COMM];
  logic [N_COMM-1:0] timer_queued_q;
  logic drain_pop;
  logic drain_pop_q;
  logic drain_ended;
  logic commit_retires;
  logic commit_creates;
  logic destroy_ends;
  logic commit_held;
  logic commit_past_oldest;

  // destroyed incarnations and the creating commits behind them
  longint unsigned now_q;
  int unsigned quiet_floor_q;
  int unsigned users_q[N_COMM];
  longint unsigned users_end_q[N_COMM];
  logic [N_COMM-1:0] create_held_q;
  logic [N_COMM-1:0] create_arrived_q;
  longint unsigned create_arrival_q[N_COMM];
  logic create_arrives;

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

  // A commit on a valid communicator leaves its active generation undrained.
  // A creation starts with no generation draining, and a destroy ends the
  // drain of the generations, whose place the destroyed incarnation takes.
  assign commit_retires = comm_uxp_commit_valid && comm_valid_q[comm_uxp_commit_comm] &&
      !drain_pending_q[comm_uxp_commit_comm];
  assign commit_creates = comm_uxp_commit_valid && !comm_valid_q[comm_uxp_commit_comm];
  assign destroy_ends = comm_all_destroy_valid && comm_valid_q[comm_all_destroy_comm];
  assign drain_ended = users_write && pending_before && !pending_after;

  // A commit or destroy reaches the ports a cycle after its update, so the
  // drain's end, seen at the update of a later operation, goes last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comm_valid_q    <= '0;
      drain_pending_q <= '0;
    end else begin
      if (comm_uxp_commit_valid) begin
        comm_valid_q[comm_uxp_commit_comm] <= 1'b1;
      end
      if (commit_retires) begin
        drain_pending_q[comm_uxp_commit_comm] <= 1'b1;
      end
      if (commit_creates) begin
        drain_pending_q[comm_uxp_commit_comm] <= 1'b0;
      end
      if (comm_all_destroy_valid) begin
        comm_valid_q[comm_all_destroy_comm] <= 1'b0;
      end
      if (destroy_ends) begin
        drain_pending_q[comm_all_destroy_comm] <= 1'b0;
      end
      if (drain_ended) begin
        drain_pending_q[update_comm] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (comm_uxp_commit_valid) begin
      comm_gen_q[comm_uxp_commit_comm] <= comm_uxp_commit_gen;
    end
    if (commit_retires) begin
      drain_oldest_q[comm_uxp_commit_comm] <= comm_gen_q[comm_uxp_commit_comm];
    end
  end

  // The first creating commit after a destroy of a valid communicator is the
  // first commit answered with a wait while it is invalid.
  assign create_arrives = comm_seq_commit_done && !comm_valid_q[comm_uxp_commit_comm] &&
      create_held_q[comm_uxp_commit_comm] && !create_arrived_q[comm_uxp_commit_comm] &&
      (comm_seq_commit_res == COMMIT_WAIT);

  // users, arrivals and destroys by communicator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q            <= 0;
      quiet_floor_q    <= '1;
      create_held_q    <= '0;
      create_arrived_q <= '0;
      for (int c = 0; c < N_COMM; c++) begin
        users_q[c]     <= 0;
        users_end_q[c] <= 0;
      end
    end else begin
      now_q <= now_q + 1;
      // The setting may change between a timer's start and the creation, so
      // the bound uses the lowest setting seen.
      if (drain_quiet < quiet_floor_q) begin
        quiet_floor_q <= drain_quiet;
      end
      if (users_up != users_down) begin
        users_q[update_comm] <= users_up ? users_q[update_comm] + 1 : users_q[update_comm] - 1;
        if (users_down && (users_q[update_comm] == 1)) begin
          users_end_q[update_comm] <= now_q;
        end
      end
      if (create_arrives) begin
        create_arrived_q[comm_uxp_commit_comm] <= 1'b1;
        create_arrival_q[comm_uxp_commit_comm] <= now_q;
      end
      if (commit_creates) begin
        create_held_q[comm_uxp_commit_comm] <= 1'b0;
      end
      if (destroy_ends) begin
        create_held_q[comm_all_destroy_comm]    <= 1'b1;
        create_arrived_q[comm_all_destroy_comm] <= 1'b0;
      end
    end
  end

  // drain timers in the queue
  assign drain_pop = drain_valid && drain_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_queued_q <= '0;
      drain_pop_q    <= 1'b0;
    end else begin
      if (drain_pop) begin
        timer_queued_q[drain_comm] <= 1'b0;
      end
      if (timer_push_valid) begin
        timer_queued_q[timer_push_comm] <= 1'b1;
      end
      drain_pop_q <= drain_pop;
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

  // A commit goes only past the oldest undrained generation.
  assign commit_held = comm_uxp_commit_valid && drain_pending_q[comm_uxp_commit_comm];
  assign commit_past_oldest = gen_ahead(drain_oldest_q[comm_uxp_commit_comm], comm_uxp_commit_gen);

  a_commit_past_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_held && comm_valid_q[comm_uxp_commit_comm] |-> commit_past_oldest);

  // A creation finds no user left. After a destroy it also comes no sooner
  // than the quiet time after both the first creating commit and the end of
  // the last user.
  a_create_no_users :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_creates |-> users_q[comm_uxp_commit_comm] == 0);
  a_create_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_creates && create_held_q[comm_uxp_commit_comm] |->
      create_arrived_q[comm_uxp_commit_comm] &&
      (now_q - create_arrival_q[comm_uxp_commit_comm] >= 64'(quiet_floor_q)) &&
      (now_q - users_end_q[comm_uxp_commit_comm] >= 64'(quiet_floor_q)));

  // The state pipeline counts the users that it was told of.
  a_users_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    users_write |-> users_before == users_q[update_comm]);

  // A communicator has exactly one queued timer while its drain is timing.
  // The expiry that the pipeline updates in this cycle left the queue in the
  // last one.
  a_timer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_push_valid |-> !timer_queued_q[timer_push_comm]);
  a_timer_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |->
      (drain_pop_q ? (update_timing && !timer_queued_q[update_comm]) :
                     (update_timing == timer_queued_q[update_comm])));

  // every pool user has a slot and leaves from its own key
  a_pool_user_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_user_valid && pool_user_inc |-> pool_user_slots != '1);
  a_pool_user_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_user_valid && !pool_user_inc |-> pool_user_match != '0);

endmodule
