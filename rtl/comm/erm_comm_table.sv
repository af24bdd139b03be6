// Communicator table: entry banks, generations, sequence numbers and drain tracking
//
// Every request goes through one state pipeline that takes one operation per
// cycle, so register commands, commits and admission reads are serialized and
// each is answered within a few cycles. Admit, release and pool-user events
// have no back-pressure and wait in small queues in front of the pipeline. A
// shared queue of quiet timers ends the drain of retired generations.
module erm_comm_table
  import erm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // only the drain quiet time is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctl_t regs_all_ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // register commands
    input  logic          regs_comm_cmd_valid,
    output logic          comm_regs_cmd_ready,
    input  erm_comm_cmd_t regs_comm_cmd,
    output logic          comm_regs_cmd_done,
    output logic          comm_cnt_clear_valid,
    output comm_id_t      comm_cnt_clear_comm,

    // admission lookup
    input  logic          seq_comm_rd_valid,
    output logic          comm_seq_rd_ready,
    input  comm_id_t      seq_comm_rd_comm,
    output logic          comm_seq_rsp_valid,
    output erm_comm_rsp_t comm_seq_rsp,
    input  logic          seq_comm_admit_valid,
    input  comm_id_t      seq_comm_admit_comm,

    // commit at admission
    input  logic            seq_comm_commit_valid,
    output logic            comm_seq_commit_ready,
    input  erm_commit_req_t seq_comm_commit,
    output logic            comm_seq_commit_done,
    output commit_res_e     comm_seq_commit_res,

    // live users of a generation
    input logic     seq_comm_release_valid,
    input comm_id_t seq_comm_release_comm,
    input gen_t     seq_comm_release_gen,
    input logic     uxp_comm_user_valid,
    input logic     uxp_comm_user_inc,
    input comm_id_t uxp_comm_user_comm,
    input gen_t     uxp_comm_user_gen,

    // destroy broadcast
    output logic     comm_all_destroy_valid,
    output comm_id_t comm_all_destroy_comm,
    output logic     comm_uxp_commit_valid,
    output comm_id_t comm_uxp_commit_comm,
    output gen_t     comm_uxp_commit_gen,
    output logic     comm_uxp_retired_valid,
    output comm_id_t comm_uxp_retired_comm,
    output gen_t     comm_uxp_retired_gen,
    output logic     comm_uxp_retired_gone,

    // receive classification, answer one cycle after the request
    input  logic         rx_comm_rd_valid,
    input  comm_id_t     rx_comm_rd_comm,
    output erm_comm_rx_t comm_rx_rsp
);

  localparam int unsigned ADMIT_DEPTH = 2;
  localparam int unsigned RELEASE_DEPTH = 8;
  localparam int unsigned USER_DEPTH = 16;

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
  } user_evt_t;

  typedef struct packed {
    logic      inc;
    user_evt_t evt;
  } pool_evt_t;

  logic                                    admit_q_valid;
  logic                                    admit_q_ready;
  comm_id_t                                admit_q_comm;
  logic                                    release_q_valid;
  logic                                    release_q_ready;
  user_evt_t                               release_q_evt;
  logic                                    user_q_valid;
  logic                                    user_q_ready;
  pool_evt_t                               user_q_evt;
  logic                                    drain_valid;
  logic                                    drain_ready;
  comm_id_t                                drain_comm;
  logic                                    timer_push_valid;
  comm_id_t                                timer_push_comm;

  // Queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    admit_push_ready;
  logic                                    release_push_ready;
  logic                                    user_push_ready;
  logic      [  $clog2(ADMIT_DEPTH+1)-1:0] admit_fill;
  logic      [$clog2(RELEASE_DEPTH+1)-1:0] release_fill;
  logic      [   $clog2(USER_DEPTH+1)-1:0] user_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // event queues
  erm_fifo #(
      .data_t(comm_id_t),
      .DEPTH (ADMIT_DEPTH)
  ) u_admit_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seq_comm_admit_valid),
      .push_ready(admit_push_ready),
      .push_data (seq_comm_admit_comm),
      .pop_valid (admit_q_valid),
      .pop_ready (admit_q_ready),
      .pop_data  (admit_q_comm),
      .fill_count(admit_fill)
  );

  erm_fifo #(
      .data_t(user_evt_t),
      .DEPTH (RELEASE_DEPTH)
  ) u_release_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seq_comm_release_valid),
      .push_ready(release_push_ready),
      .push_data ('{comm: seq_comm_release_comm, gen: seq_comm_release_gen}),
      .pop_valid (release_q_valid),
      .pop_ready (release_q_ready),
      .pop_data  (release_q_evt),
      .fill_count(release_fill)
  );

  erm_fifo #(
      .data_t(pool_evt_t),
      .DEPTH (USER_DEPTH)
  ) u_user_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(uxp_comm_user_valid),
      .push_ready(user_push_ready),
      .push_data(
      '{inc: uxp_comm_user_inc, evt: '{comm: uxp_comm_user_comm, gen: uxp_comm_user_gen}}
      ),
      .pop_valid(user_q_valid),
      .pop_ready(user_q_ready),
      .pop_data(user_q_evt),
      .fill_count(user_fill)
  );

  erm_comm_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .admit_valid     (admit_q_valid),
      .admit_ready     (admit_q_ready),
      .admit_comm      (admit_q_comm),
      .admit_pulse     (seq_comm_admit_valid),
      .user_valid      (user_q_valid),
      .user_ready      (user_q_ready),
      .user_inc        (user_q_evt.inc),
      .user_comm       (user_q_evt.evt.comm),
      .user_gen        (user_q_evt.evt.gen),
      .release_valid   (release_q_valid),
      .release_ready   (release_q_ready),
      .release_comm    (release_q_evt.comm),
      .release_gen     (release_q_evt.gen),
      .lookup_valid    (seq_comm_rd_valid),
      .lookup_ready    (comm_seq_rd_ready),
      .lookup_comm     (seq_comm_rd_comm),
      .commit_valid    (seq_comm_commit_valid),
      .commit_ready    (comm_seq_commit_ready),
      .commit_req      (seq_comm_commit),
      .cmd_valid       (regs_comm_cmd_valid),
      .cmd_ready       (comm_regs_cmd_ready),
      .cmd             (regs_comm_cmd),
      .drain_valid     (drain_valid),
      .drain_ready     (drain_ready),
      .drain_comm      (drain_comm),
      .rsp_valid       (comm_seq_rsp_valid),
      .rsp             (comm_seq_rsp),
      .commit_done     (comm_seq_commit_done),
      .commit_res      (comm_seq_commit_res),
      .commit_comm     (comm_uxp_commit_comm),
      .commit_gen      (comm_uxp_commit_gen),
      .cmd_done        (comm_regs_cmd_done),
      .destroy_valid   (comm_all_destroy_valid),
      .destroy_comm    (comm_all_destroy_comm),
      .cnt_clear_valid (comm_cnt_clear_valid),
      .cnt_clear_comm  (comm_cnt_clear_comm),
      .timer_push_valid(timer_push_valid),
      .timer_push_comm (timer_push_comm),
      .retired_valid   (comm_uxp_retired_valid),
      .retired_comm    (comm_uxp_retired_comm),
      .retired_gen     (comm_uxp_retired_gen),
      .retired_gone    (comm_uxp_retired_gone),
      .rx_rd_valid     (rx_comm_rd_valid),
      .rx_rd_comm      (rx_comm_rd_comm),
      .rx_rsp          (comm_rx_rsp)
  );

  // the pool frees entries of the generations an OK commit retired
  assign comm_uxp_commit_valid = comm_seq_commit_done && (comm_seq_commit_res == COMMIT_OK);

  erm_comm_drain u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain_quiet (regs_all_ctl.drain_quiet),
      .push_valid  (timer_push_valid),
      .push_comm   (timer_push_comm),
      .expire_valid(drain_valid),
      .expire_ready(drain_ready),
      .expire_comm (drain_comm)
  );

endmodule
