// Communicator state pipeline: one operation per cycle on the per-communicator state
//
// Lookups, admits, commits, register commands, user counts and drain expiries
// are picked one per cycle, read the state RAM, and write it back one cycle
// later. The op behind forwards from the one ahead, so back-to-back operations
// on one communicator need no stall. Valid, shadow-written, bank select and
// initialised bits live in flops because nothing may rely on RAM contents after
// reset. Users are counted by their generation against the active one, which a
// destroy leaves as it is, so a release always finds the count that its user
// went into, and a commit splits the counts again with the pool's users. A
// destroy leaves the whole incarnation draining, and the commit that creates
// the communicator again starts a fresh quiet time when it first arrives.
module erm_comm_state
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // operation sources
    input  logic            admit_valid,
    output logic            admit_ready,
    input  comm_id_t        admit_comm,
    input  logic            admit_pulse,
    input  logic            user_valid,
    output logic            user_ready,
    input  logic            user_inc,
    input  comm_id_t        user_comm,
    input  gen_t            user_gen,
    input  logic            release_valid,
    output logic            release_ready,
    input  comm_id_t        release_comm,
    input  gen_t            release_gen,
    input  logic            lookup_valid,
    output logic            lookup_ready,
    input  comm_id_t        lookup_comm,
    input  logic            commit_valid,
    output logic            commit_ready,
    input  erm_commit_req_t commit_req,
    input  logic            cmd_valid,
    output logic            cmd_ready,
    input  erm_comm_cmd_t   cmd,
    input  logic            drain_valid,
    output logic            drain_ready,
    input  comm_id_t        drain_comm,

    // results
    output logic          rsp_valid,
    output erm_comm_rsp_t rsp,
    output logic          commit_done,
    output commit_res_e   commit_res,
    output comm_id_t      commit_comm,
    output gen_t          commit_gen,
    output logic          cmd_done,
    output logic          destroy_valid,
    output comm_id_t      destroy_comm,
    output logic          cnt_clear_valid,
    output comm_id_t      cnt_clear_comm,
    output logic          timer_push_valid,
    output comm_id_t      timer_push_comm,
    output logic          retired_valid,
    output comm_id_t      retired_comm,
    output gen_t          retired_gen,
    output logic          retired_gone,

    // receive classification copy
    input  logic         rx_rd_valid,
    input  comm_id_t     rx_rd_comm,
    output erm_comm_rx_t rx_rsp
);

  localparam int unsigned USER_W = 9;
  localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1);
  localparam int unsigned STARVE_W = 3;
  localparam logic [STARVE_W-1:0] STARVE_LIMIT = 3'd4;

  typedef enum logic [2:0] {
    OP_LOOKUP,
    OP_ADMIT,
    OP_COMMIT,
    OP_CMD,
    OP_USER,
    OP_DRAIN
  } op_kind_e;

  typedef struct packed {
    op_kind_e                kind;
    comm_id_t                comm;
    gen_t                    gen;
    logic                    inc;
    comm_cmd_op_e            cmd_op;
    erm_comm_entry_t         entry;
    logic [POOL_COUNT_W-1:0] pool_equal;
    logic [POOL_COUNT_W-1:0] pool_ahead;
  } op_t;

  typedef struct packed {
    gen_t               gen;
    seq_t               next_seq;
    logic               drain_pending;
    gen_t               drain_oldest;
    logic               drain_timing;
    logic               drain_restart;
    logic               create_hold;
    logic [USER_W-1:0]  active_users;
    logic [USER_W-1:0]  other_users;
    logic [USER_W-1:0]  future_users;
    logic [QUOTA_W-1:0] active_quota;
    logic [QUOTA_W-1:0] shadow_quota;
    rank_t              active_rank;
    rank_t              shadow_rank;
  } state_t;

  typedef struct packed {
    logic valid;
    logic shadow;
    logic bank;
    logic known;
  } flags_t;

  localparam int unsigned STATE_W = $bits(state_t);
  localparam int unsigned RX_W = $bits(erm_comm_rx_t);

  // per-communicator flag bits
  logic            [      N_COMM-1:0] valid_q;
  logic            [      N_COMM-1:0] shadow_q;
  logic            [      N_COMM-1:0] bank_q;
  logic            [      N_COMM-1:0] known_q;

  // stage 0: pick
  logic                               pick_valid;
  op_t                                pick_op;
  logic                               seq_turn_q;
  logic            [    STARVE_W-1:0] wait_cnt_q;
  logic                               request_any;
  logic                               request_starved;
  logic                               seq_request;
  logic                               grant_seq_request;
  logic                               grant_cmd;
  flags_t                             pick_flags;
  logic            [POOL_COUNT_W-1:0] commit_pool_equal;
  logic            [POOL_COUNT_W-1:0] commit_pool_ahead;

  // stage 1: update
  logic                               s1_valid_q;
  logic                               s1_bank_read_q;
  op_t                                s1_op_q;
  flags_t                             s1_flags_q;
  logic            [     STATE_W-1:0] ram_rdata;
  logic                               fwd_valid_q;
  comm_id_t                           fwd_comm_q;
  state_t                             fwd_state_q;
  flags_t                             fwd_flags_q;
  state_t                             base_state;
  flags_t                             base_flags;
  state_t                             new_state;
  flags_t                             new_flags;
  logic                               state_write;
  logic                               rx_write;
  logic                               timer_push;
  logic                               bank_read;
  logic                               bank_write;
  logic                               clear_counters;
  commit_res_e                        s1_commit_res;
  logic            [      USER_W-1:0] users_total;
  logic            [      USER_W-1:0] drain_users;
  logic            [      USER_W-1:0] commit_other;
  logic                               gen_active;
  logic                               gen_future;
  logic                               new_ahead_active;
  logic                               new_ahead_oldest;
  logic                               user_up;
  logic                               user_down;
  logic                               drain_user_down;
  logic                               user_retired;

  // stage 2: answer
  logic                               s2_valid_q;
  op_kind_e                           s2_kind_q;
  comm_id_t                           s2_comm_q;
  gen_t                               s2_new_gen_q;
  comm_cmd_op_e                       s2_cmd_op_q;
  logic                               s2_comm_valid_q;
  gen_t                               s2_gen_q;
  seq_t                               s2_next_seq_q;
  commit_res_e                        s2_commit_res_q;
  logic                               s2_clear_q;
  logic                               s2_retired_q;
  logic                               s2_gone_q;
  erm_comm_entry_t                    bank_entry;

  // ---------------------------------------------------------------------------
  // Stage 0
  // ---------------------------------------------------------------------------

  // Lookups and commits wait while an admit is on its way, so a lookup always
  // sees the sequence number claimed by the admit before it.
  assign seq_request = (lookup_valid || commit_valid) && !admit_valid && !admit_pulse;
  assign request_any = seq_request || cmd_valid;
  assign request_starved = request_any && (wait_cnt_q >= STARVE_LIMIT);

  always_comb begin
    grant_seq_request = 1'b0;
    grant_cmd = 1'b0;
    if (!admit_valid && (request_starved || (!user_valid && !release_valid))) begin
      if (seq_request && (seq_turn_q || !cmd_valid)) begin
        grant_seq_request = 1'b1;
      end else if (cmd_valid) begin
        grant_cmd = 1'b1;
      end
    end
  end

  assign admit_ready   = admit_valid;
  assign user_ready    = !admit_valid && !request_starved && user_valid;
  assign release_ready = !admit_valid && !request_starved && !user_valid && release_valid;
  assign lookup_ready  = grant_seq_request && lookup_valid;
  assign commit_ready  = grant_seq_request && !lookup_valid && commit_valid;
  assign cmd_ready     = grant_cmd;
  assign drain_ready   = !admit_valid && !request_any && !user_valid && !release_valid;

  always_comb begin
    pick_valid = 1'b1;
    pick_op = '0;
    if (admit_valid) begin
      pick_op.kind = OP_ADMIT;
      pick_op.comm = admit_comm;
    end else if (user_ready) begin
      pick_op.kind = OP_USER;
      pick_op.comm = user_comm;
      pick_op.gen  = user_gen;
      pick_op.inc  = user_inc;
    end else if (release_ready) begin
      pick_op.kind = OP_USER;
      pick_op.comm = release_comm;
      pick_op.gen  = release_gen;
    end else if (lookup_ready) begin
      pick_op.kind = OP_LOOKUP;
      pick_op.comm = lookup_comm;
    end else if (commit_ready) begin
      pick_op.kind       = OP_COMMIT;
      pick_op.comm       = commit_req.comm;
      pick_op.gen        = commit_req.new_gen;
      pick_op.pool_equal = commit_pool_equal;
      pick_op.pool_ahead = commit_pool_ahead;
    end else if (cmd_ready) begin
      pick_op.kind   = OP_CMD;
      pick_op.comm   = cmd.comm;
      pick_op.cmd_op = cmd.op;
      pick_op.entry  = cmd.entry;
    end else if (drain_valid) begin
      pick_op.kind = OP_DRAIN;
      pick_op.comm = drain_comm;
    end else begin
      pick_valid = 1'b0;
    end
  end

  assign pick_flags = '{
          valid: valid_q[pick_op.comm],
          shadow: shadow_q[pick_op.comm],
          bank: bank_q[pick_op.comm],
          known: known_q[pick_op.comm]
      };

  // Pool users are recorded when they are picked, so a commit picked later
  // counts every one of them.
  erm_comm_pool_users u_pool_users (
      .clk        (clk),
      .rst_n      (rst_n),
      .user_valid (user_ready),
      .user_inc   (user_inc),
      .user_comm  (user_comm),
      .user_gen   (user_gen),
      .query_comm (commit_req.comm),
      .query_gen  (commit_req.new_gen),
      .query_equal(commit_pool_equal),
      .query_ahead(commit_pool_ahead)
  );

  // fairness between the sequencer and register commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_turn_q <= 1'b1;
      wait_cnt_q <= '0;
    end else begin
      if (grant_seq_request) begin
        seq_turn_q <= 1'b0;
      end else if (grant_cmd) begin
        seq_turn_q <= 1'b1;
      end
      if (!request_any || grant_seq_request || grant_cmd) begin
        wait_cnt_q <= '0;
      end else if (!request_starved) begin
        wait_cnt_q <= wait_cnt_q + 1'b1;
      end
    end
  end

  erm_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(N_COMM)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_write),
      .wr_addr(s1_op_q.comm),
      .wr_data(new_state),
      .rd_en  (pick_valid),
      .rd_addr(pick_op.comm),
      .rd_data(ram_rdata)
  );

  // Lookups and commits read the active bank. The read is decided at the pick,
  // so that the bank's answer select does not wait on the op kind's fan-out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q     <= 1'b0;
      s1_bank_read_q <= 1'b0;
    end else begin
      s1_valid_q     <= pick_valid;
      s1_bank_read_q <= pick_valid && ((pick_op.kind == OP_LOOKUP) || (pick_op.kind == OP_COMMIT));
    end
  end

  assign bank_read = s1_bank_read_q;

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      s1_op_q    <= pick_op;
      s1_flags_q <= pick_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------

  // base state with forwarding from the previous update
  always_comb begin
    if (fwd_valid_q && (fwd_comm_q == s1_op_q.comm)) begin
      base_state = fwd_state_q;
      base_flags = fwd_flags_q;
    end else begin
      base_state = state_t'(ram_rdata);
      base_flags = s1_flags_q;
    end
    if (!base_flags.known) begin
      base_state = '0;
    end
  end

  // user counts
  assign users_total = base_state.active_users + base_state.other_users + base_state.future_users;
  assign user_up = s1_valid_q && ((s1_op_q.kind == OP_ADMIT) ||
                                  ((s1_op_q.kind == OP_USER) && s1_op_q.inc));
  assign user_down = s1_valid_q && (s1_op_q.kind == OP_USER) && !s1_op_q.inc;

  // An admission takes the generation that its lookup showed, the active one.
  assign gen_active = (s1_op_q.kind == OP_ADMIT) || (s1_op_q.gen == base_state.gen);
  assign new_ahead_active = gen_ahead(base_state.gen, s1_op_q.gen);
  assign new_ahead_oldest = gen_ahead(base_state.drain_oldest, s1_op_q.gen);
  assign gen_future = (s1_op_q.kind != OP_ADMIT) && new_ahead_active;

  // Every user of a destroyed communicator belongs to the incarnation that
  // drains, whatever its generation, both for the timer's start and its expiry.
  assign drain_users = base_flags.valid ? base_state.other_users : users_total;
  assign drain_user_down = user_down && (!base_flags.valid || !(gen_active || gen_future));

  // A context holds the active generation or a draining one, and a commit's
  // new generation is ahead of both, so only pool users can be active or ahead
  // after it.
  assign commit_other = users_total - USER_W'(s1_op_q.pool_equal) - USER_W'(s1_op_q.pool_ahead);

  // A pool entry that counts as a user of a retired generation, or of a
  // communicator that is not valid, came in after the commit or destroy that
  // ended its generation. The pool is told so that it can free the entry.
  assign user_retired = s1_valid_q && (s1_op_q.kind == OP_USER) && s1_op_q.inc &&
      !(base_flags.valid && (gen_active || gen_future));

  // commit result
  always_comb begin
    if (!base_flags.shadow) begin
      s1_commit_res = COMMIT_INVALID;
    end else if (!base_flags.valid) begin
      // Peers may run ahead of the destroyed generation and keep sending
      // after our destroy, so no generation is safe. Creation waits for the
      // destroyed incarnation's users and its whole quiet time.
      if (base_state.create_hold || base_state.drain_pending || (users_total != '0)) begin
        s1_commit_res = COMMIT_WAIT;
      end else begin
        s1_commit_res = COMMIT_OK;
      end
    end else if (!new_ahead_active) begin
      s1_commit_res = COMMIT_BUSY;
    end else if (base_state.drain_pending && !new_ahead_oldest) begin
      s1_commit_res = COMMIT_WAIT;
    end else begin
      s1_commit_res = COMMIT_OK;
    end
  end

  always_comb begin
    new_state = base_state;
    new_flags = base_flags;
    state_write = 1'b0;
    rx_write = 1'b0;
    timer_push = 1'b0;
    bank_write = 1'b0;
    clear_counters = 1'b0;

    if (s1_valid_q) begin
      unique case (s1_op_q.kind)
        // An admission decided before a destroy may come after it. Its
        // context counts as a user of the destroyed incarnation below.
        OP_ADMIT: begin
          if (base_flags.valid) begin
            new_state.next_seq = base_state.next_seq + 1'b1;
            rx_write = 1'b1;
          end
        end

        OP_COMMIT: begin
          if (s1_commit_res == COMMIT_OK) begin
            new_flags.valid = 1'b1;
            new_flags.shadow = 1'b0;
            new_flags.bank = !base_flags.bank;
            new_state.gen = s1_op_q.gen;
            new_state.next_seq = '0;
            new_state.active_quota = base_state.shadow_quota;
            new_state.active_rank = base_state.shadow_rank;
            // Pool users of the new generation, such as entries of a peer
            // that committed first, become active. Counting them as older
            // users would hold a drain open that the commit waits for, and
            // nothing could free them before it.
            new_state.active_users = USER_W'(s1_op_q.pool_equal);
            new_state.future_users = USER_W'(s1_op_q.pool_ahead);
            new_state.other_users = commit_other;
            state_write = 1'b1;
            rx_write = 1'b1;
            // A creation finds no drain pending, so it leaves none.
            if (!base_flags.valid) begin
              clear_counters = 1'b1;
            end else begin
              if (!base_state.drain_pending) begin
                new_state.drain_pending = 1'b1;
                new_state.drain_oldest  = base_state.gen;
              end
              // The retired generation needs its own quiet time, so a running
              // timer is told to start over when it expires.
              if (base_state.drain_timing) begin
                new_state.drain_restart = 1'b1;
              end else if (commit_other == '0) begin
                new_state.drain_timing = 1'b1;
                timer_push = 1'b1;
              end
            end
          end else if (!base_flags.valid && base_flags.shadow && base_state.create_hold) begin
            // The first creating commit after a destroy starts the quiet time
            // again, or leaves it to the last user's release.
            state_write = 1'b1;
            new_state.create_hold = 1'b0;
            new_state.drain_pending = 1'b1;
            if (base_state.drain_timing) begin
              new_state.drain_restart = 1'b1;
            end else if (users_total == '0) begin
              new_state.drain_timing = 1'b1;
              timer_push = 1'b1;
            end
          end
        end

        OP_CMD: begin
          unique case (s1_op_q.cmd_op)
            COMM_CMD_SHADOW: begin
              new_flags.shadow = 1'b1;
              new_state.shadow_quota = s1_op_q.entry.quota_blocks;
              new_state.shadow_rank = s1_op_q.entry.rank;
              bank_write = 1'b1;
              state_write = 1'b1;
            end
            COMM_CMD_DESTROY: begin
              new_flags.valid  = 1'b0;
              new_flags.shadow = 1'b0;
              // A running timer keeps going. Its expiry only ends the drain
              // early, and the creating commit starts the drain again.
              if (base_flags.valid) begin
                state_write = 1'b1;
                new_state.drain_pending = 1'b1;
                new_state.create_hold = 1'b1;
              end
            end
            default: begin
            end
          endcase
        end

        OP_DRAIN: begin
          if (base_flags.known) begin
            state_write = 1'b1;
            new_state.drain_restart = 1'b0;
            if (drain_users != '0) begin
              new_state.drain_timing = 1'b0;
            end else if (base_state.drain_restart) begin
              timer_push = 1'b1;
            end else begin
              new_state.drain_timing = 1'b0;
              new_state.drain_pending = 1'b0;
              rx_write = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end

    // users count in and out by their generation against the active one
    if (user_up || user_down) begin
      state_write = 1'b1;
      if (gen_active) begin
        new_state.active_users = user_up ? base_state.active_users + 1'b1 :
            base_state.active_users - 1'b1;
      end else if (gen_future) begin
        new_state.future_users = user_up ? base_state.future_users + 1'b1 :
            base_state.future_users - 1'b1;
      end else if (user_up) begin
        new_state.other_users = base_state.other_users + 1'b1;
      end else begin
        new_state.other_users = base_state.other_users - 1'b1;
      end
    end

    // the drain's last user starts the quiet time
    if (drain_user_down && (drain_users == USER_W'(1)) && base_state.drain_pending) begin
      if (base_state.drain_timing) begin
        new_state.drain_restart = 1'b1;
      end else begin
        new_state.drain_timing = 1'b1;
        timer_push = 1'b1;
      end
    end

    // a state write initialises the entry
    new_flags.known = base_flags.known || state_write;
  end

  // flag bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      shadow_q <= '0;
      bank_q   <= '0;
      known_q  <= '0;
    end else if (s1_valid_q) begin
      valid_q[s1_op_q.comm]  <= new_flags.valid;
      shadow_q[s1_op_q.comm] <= new_flags.shadow;
      bank_q[s1_op_q.comm]   <= new_flags.bank;
      known_q[s1_op_q.comm]  <= new_flags.known;
    end
  end

  // forwarding register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      fwd_comm_q  <= s1_op_q.comm;
      fwd_state_q <= new_state;
      fwd_flags_q <= new_flags;
    end
  end

  assign timer_push_valid = timer_push;
  assign timer_push_comm  = s1_op_q.comm;

  // entry banks: lookups read the active bank, shadow writes go to the other
  erm_comm_banks u_banks (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_valid (bank_read),
      .rd_bank  (base_flags.bank),
      .rd_comm  (s1_op_q.comm),
      .wr_valid (bank_write),
      .wr_bank  (!base_flags.bank),
      .wr_comm  (s1_op_q.comm),
      .wr_entry (s1_op_q.entry),
      .rsp_entry(bank_entry)
  );

  // ---------------------------------------------------------------------------
  // Receive classification copy
  // ---------------------------------------------------------------------------

  erm_comm_rx_t rx_wdata;
  logic [RX_W-1:0] rx_rdata;
  logic rx_valid_q;

  assign rx_wdata = '{
          valid: 1'b1,
          gen: new_state.gen,
          next_seq: new_state.next_seq,
          drain_pending: new_state.drain_pending,
          drain_oldest: new_state.drain_oldest,
          quota_blocks: new_state.active_quota,
          rank: new_state.active_rank
      };

  erm_ram_1r1w #(
      .WIDTH(RX_W),
      .DEPTH(N_COMM)
  ) u_rx_ram (
      .clk    (clk),
      .wr_en  (rx_write),
      .wr_addr(s1_op_q.comm),
      .wr_data(rx_wdata),
      .rd_en  (rx_rd_valid),
      .rd_addr(rx_rd_comm),
      .rd_data(rx_rdata)
  );

  // The valid bit comes from the flag flops, read in the same cycle as the
  // RAM, so a packet sees either all or none of an update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else if (rx_rd_valid) begin
      rx_valid_q <= valid_q[rx_rd_comm];
    end
  end

  always_comb begin
    rx_rsp = erm_comm_rx_t'(rx_rdata);
    rx_rsp.valid = rx_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= 1'b0;
      s2_retired_q <= 1'b0;
    end else begin
      s2_valid_q   <= s1_valid_q;
      s2_retired_q <= user_retired;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_kind_q       <= s1_op_q.kind;
      s2_comm_q       <= s1_op_q.comm;
      s2_new_gen_q    <= s1_op_q.gen;
      s2_cmd_op_q     <= s1_op_q.cmd_op;
      s2_comm_valid_q <= base_flags.valid;
      s2_gen_q        <= base_state.gen;
      s2_next_seq_q   <= base_state.next_seq;
      s2_commit_res_q <= s1_commit_res;
      s2_clear_q      <= clear_counters;
      s2_gone_q       <= !base_flags.valid;
    end
  end

  assign rsp_valid = s2_valid_q && ((s2_kind_q == OP_LOOKUP) || (s2_kind_q == OP_COMMIT));
  assign rsp = '{
          valid: s2_comm_valid_q,
          gen: s2_gen_q,
          next_seq: s2_next_seq_q,
          entry: bank_entry
      };
  assign commit_done = s2_valid_q && (s2_kind_q == OP_COMMIT);
  assign commit_res = s2_commit_res_q;
  assign commit_comm = s2_comm_q;
  assign commit_gen = s2_new_gen_q;
  assign cmd_done = s2_valid_q && (s2_kind_q == OP_CMD);
  assign destroy_valid = cmd_done && (s2_cmd_op_q == COMM_CMD_DESTROY);
  assign destroy_comm = s2_comm_q;
  assign cnt_clear_valid = commit_done && s2_clear_q;
  assign cnt_clear_comm = s2_comm_q;
  assign retired_valid = s2_retired_q;
  assign retired_comm = s2_comm_q;
  assign retired_gen = s2_new_gen_q;
  assign retired_gone = s2_gone_q;

endmodule
