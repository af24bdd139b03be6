// Unit test of the communicator table
module tb_comm;
  import erm_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned CMD_BOUND = 16;
  localparam int unsigned QUIET = 40;
  localparam int unsigned N_TRACKED = 8;
  localparam int unsigned SLACK = 20;

  logic clk;
  logic rst_n;
  erm_ctl_t regs_all_ctl;
  logic regs_comm_cmd_valid;
  logic comm_regs_cmd_ready;
  erm_comm_cmd_t regs_comm_cmd;
  logic comm_regs_cmd_done;
  logic comm_cnt_clear_valid;
  comm_id_t comm_cnt_clear_comm;
  logic seq_comm_rd_valid;
  logic comm_seq_rd_ready;
  comm_id_t seq_comm_rd_comm;
  logic comm_seq_rsp_valid;
  erm_comm_rsp_t comm_seq_rsp;
  logic seq_comm_admit_valid;
  comm_id_t seq_comm_admit_comm;
  logic seq_comm_commit_valid;
  logic comm_seq_commit_ready;
  erm_commit_req_t seq_comm_commit;
  logic comm_seq_commit_done;
  commit_res_e comm_seq_commit_res;
  logic seq_comm_release_valid;
  comm_id_t seq_comm_release_comm;
  gen_t seq_comm_release_gen;
  logic uxp_comm_user_valid;
  logic uxp_comm_user_inc;
  comm_id_t uxp_comm_user_comm;
  gen_t uxp_comm_user_gen;
  logic comm_all_destroy_valid;
  comm_id_t comm_all_destroy_comm;
  logic comm_uxp_commit_valid;
  comm_id_t comm_uxp_commit_comm;
  gen_t comm_uxp_commit_gen;
  logic comm_uxp_retired_valid;
  comm_id_t comm_uxp_retired_comm;
  gen_t comm_uxp_retired_gen;
  logic comm_uxp_retired_gone;
  logic rx_comm_rd_valid;
  comm_id_t rx_comm_rd_comm;
  erm_comm_rx_t comm_rx_rsp;

  erm_comm_table u_dut (.*);

  // reference state, written from the rules for communicators and generations
  typedef struct {
    bit valid;
    bit shadow;
    bit held;
    longint unsigned arrival;
    gen_t gen;
    seq_t next_seq;
    erm_comm_entry_t active;
    erm_comm_entry_t staged;
    int users[256];
  } model_t;

  model_t model[N_TRACKED];
  int errors;
  int checks;
  int destroys_seen;
  int clears_seen;
  int commits_seen;
  comm_id_t commit_seen_comm;
  gen_t commit_seen_gen;
  bit flood;
  int unsigned cmd_worst;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // pool users reported back as retired, the flood's communicator left out
  typedef struct {
    comm_id_t comm;
    gen_t gen;
    logic gone;
  } retired_t;
  retired_t retired_seen[$];

  always @(posedge clk) begin
    if (comm_uxp_retired_valid && comm_uxp_retired_comm != comm_id_t'(1000)) begin
      retired_seen.push_back('{comm_uxp_retired_comm, comm_uxp_retired_gen, comm_uxp_retired_gone});
    end
    if (comm_all_destroy_valid) destroys_seen++;
    if (comm_cnt_clear_valid) clears_seen++;
    if (comm_uxp_commit_valid) begin
      commits_seen++;
      commit_seen_comm = comm_uxp_commit_comm;
      commit_seen_gen  = comm_uxp_commit_gen;
    end
  end

  // Pool-user noise on an unrelated communicator, four events in five cycles.
  // The pipeline takes one operation per cycle in all, so a sustained rate of
  // one pool event per cycle would overflow its queue.
  int flood_phase;
  always @(negedge clk) begin
    if (flood && ($urandom_range(0, 4) != 0)) begin
      uxp_comm_user_valid <= 1'b1;
      uxp_comm_user_inc   <= (flood_phase % 2) == 0;
      uxp_comm_user_comm  <= comm_id_t'(1000);
      uxp_comm_user_gen   <= 8'd0;
      flood_phase++;
    end else if (uxp_comm_user_comm == comm_id_t'(1000)) begin
      uxp_comm_user_valid <= 1'b0;
    end
  end

  function automatic void check(bit cond, string what);
    checks++;
    if (!cond) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic erm_comm_entry_t random_entry();
    erm_comm_entry_t entry;
    entry = '0;
    for (int i = 0; i < N_PARTNERS; i++) entry.handles[i] = handle_t'($urandom);
    entry.quota_blocks = QUOTA_W'($urandom_range(0, 64));
    entry.hd_threshold = $urandom;
    entry.window = WINDOW_W'($urandom_range(2, 32));
    entry.chunk_code = chunk_code_e'($urandom_range(0, 4));
    entry.nranks = nranks_t'($urandom_range(1, 4096));
    entry.rank = rank_t'($urandom_range(0, int'(entry.nranks) - 1));
    return entry;
  endfunction

  // creation waits while a user of a destroyed incarnation lives
  function automatic bit any_users(int idx);
    for (int g = 0; g < 256; g++) begin
      if (model[idx].users[g] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // model of the drain: pending while a user of a retired generation lives
  function automatic bit other_users(int idx);
    for (int g = 0; g < 256; g++) begin
      if (gen_t'(g) != model[idx].gen && model[idx].users[g] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // while destroyed, every user belongs to the draining incarnation
  function automatic bit drain_users(int idx);
    return model[idx].valid ? other_users(idx) : any_users(idx);
  endfunction

  task automatic reg_cmd(comm_cmd_op_e op, int idx, erm_comm_entry_t entry);
    int unsigned waited;
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b1;
    regs_comm_cmd <= '{op: op, comm: comm_id_t'(idx), entry: entry};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!comm_regs_cmd_ready);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b0;
    while (!comm_regs_cmd_done) begin
      @(posedge clk);
      waited++;
      #0;
    end
    if (waited > cmd_worst) cmd_worst = waited;
    check(waited <= CMD_BOUND, $sformatf("register command took %0d cycles", waited));
    if (op == COMM_CMD_SHADOW) begin
      model[idx].staged = entry;
      model[idx].shadow = 1'b1;
    end else if (op == COMM_CMD_DESTROY) begin
      if (model[idx].valid) model[idx].held = 1'b1;
      model[idx].valid  = 1'b0;
      model[idx].shadow = 1'b0;
    end
  endtask

  task automatic lookup(int idx, output erm_comm_rsp_t rsp);
    @(negedge clk);
    seq_comm_rd_valid <= 1'b1;
    seq_comm_rd_comm  <= comm_id_t'(idx);
    do @(posedge clk); while (!comm_seq_rd_ready);
    @(negedge clk);
    seq_comm_rd_valid <= 1'b0;
    while (!comm_seq_rsp_valid) @(negedge clk);
    rsp = comm_seq_rsp;
  endtask

  // The first creating commit after a destroy starts the quiet time, so its
  // arrival is noted in the model.
  task automatic commit(int idx, gen_t new_gen, output commit_res_e res, output erm_comm_rsp_t rsp);
    longint unsigned posted;
    @(negedge clk);
    posted = cycle;
    seq_comm_commit_valid <= 1'b1;
    seq_comm_commit <= '{comm: comm_id_t'(idx), new_gen: new_gen};
    do @(posedge clk); while (!comm_seq_commit_ready);
    @(negedge clk);
    seq_comm_commit_valid <= 1'b0;
    while (!comm_seq_commit_done) @(negedge clk);
    res = comm_seq_commit_res;
    rsp = comm_seq_rsp;
    if (!model[idx].valid && model[idx].shadow && model[idx].held) begin
      model[idx].held = 1'b0;
      model[idx].arrival = posted;
    end
  endtask

  task automatic pulse_admit(int idx);
    @(negedge clk);
    seq_comm_admit_valid <= 1'b1;
    seq_comm_admit_comm  <= comm_id_t'(idx);
    @(negedge clk);
    seq_comm_admit_valid <= 1'b0;
    model[idx].next_seq++;
    model[idx].users[model[idx].gen]++;
  endtask

  task automatic pulse_release(int idx, gen_t gen);
    @(negedge clk);
    seq_comm_release_valid <= 1'b1;
    seq_comm_release_comm  <= comm_id_t'(idx);
    seq_comm_release_gen   <= gen;
    @(negedge clk);
    seq_comm_release_valid <= 1'b0;
    model[idx].users[gen]--;
  endtask

  task automatic pool_user(int idx, gen_t gen, bit inc);
    @(negedge clk);
    uxp_comm_user_valid <= 1'b1;
    uxp_comm_user_inc   <= inc;
    uxp_comm_user_comm  <= comm_id_t'(idx);
    uxp_comm_user_gen   <= gen;
    @(negedge clk);
    uxp_comm_user_valid <= 1'b0;
    if (idx < N_TRACKED) model[idx].users[gen] += inc ? 1 : -1;
  endtask

  // A pool entry of a retired generation, or of a communicator that is not
  // valid, is reported back once when it counts in, and nothing else is.
  task automatic pool_user_expect(int idx, gen_t gen, bit want, bit gone, string where);
    retired_seen.delete();
    pool_user(idx, gen, 1'b1);
    idle(24);
    check(retired_seen.size() == (want ? 1 : 0), $sformatf(
          "%s: %0d retired reports for comm %0d gen %0d, want %0d",
          where,
          retired_seen.size(),
          idx,
          gen,
          want
          ));
    if (want && retired_seen.size() == 1) begin
      check(
          retired_seen[0].comm == comm_id_t'(idx) && retired_seen[0].gen == gen &&
              retired_seen[0].gone == gone,
          $sformatf(
          "%s: retired report comm %0d gen %0d gone %0b",
          where,
          retired_seen[0].comm,
          retired_seen[0].gen,
          retired_seen[0].gone
          ));
    end
    retired_seen.delete();
    pool_user(idx, gen, 1'b0);
    idle(24);
    check(retired_seen.size() == 0, $sformatf("%s: retired report for a pool user leaving", where));
  endtask

  task automatic rx_read(int idx, output erm_comm_rx_t rx);
    @(negedge clk);
    rx_comm_rd_valid <= 1'b1;
    rx_comm_rd_comm  <= comm_id_t'(idx);
    @(negedge clk);
    rx_comm_rd_valid <= 1'b0;
    rx = comm_rx_rsp;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // lookup and classification copy against the model
  task automatic check_comm(int idx, string where);
    erm_comm_rsp_t rsp;
    erm_comm_rx_t  rx;
    lookup(idx, rsp);
    rx_read(idx, rx);
    check(rsp.valid == model[idx].valid, $sformatf("%s: comm %0d valid %0b", where, idx, rsp.valid
          ));
    check(rx.valid == model[idx].valid, $sformatf("%s: comm %0d rx valid %0b", where, idx, rx.valid
          ));
    if (model[idx].valid) begin
      check(rsp.gen == model[idx].gen, $sformatf(
            "%s: comm %0d gen %0d, want %0d", where, idx, rsp.gen, model[idx].gen));
      check(rsp.next_seq == model[idx].next_seq, $sformatf(
            "%s: comm %0d seq %0d, want %0d", where, idx, rsp.next_seq, model[idx].next_seq));
      check(rsp.entry == model[idx].active, $sformatf("%s: comm %0d entry differs", where, idx));
      check(
          rx.gen == model[idx].gen && rx.next_seq == model[idx].next_seq &&
            rx.quota_blocks == model[idx].active.quota_blocks && rx.rank == model[idx].active.rank,
          $sformatf("%s: comm %0d rx copy differs from lookup", where, idx));
    end
  endtask

  // commit with the expected answer from the rules
  task automatic commit_expect(int idx, gen_t new_gen, commit_res_e want, string where);
    commit_res_e res;
    erm_comm_rsp_t rsp;
    int clears_before;
    int commits_before;
    clears_before  = clears_seen;
    commits_before = commits_seen;
    commit(idx, new_gen, res, rsp);
    idle(2);
    check(
        commits_seen - commits_before == ((res == COMMIT_OK) ? 1 : 0) &&
          (res != COMMIT_OK || (commit_seen_comm == comm_id_t'(idx) && commit_seen_gen == new_gen)),
        $sformatf("%s: commit event to the pool only for an OK commit", where));
    check(
        res == want, $sformatf(
        "%s: commit comm %0d gen %0d gave %s, want %s", where, idx, new_gen, res.name(), want.name()
        ));
    check(rsp.valid == model[idx].valid, $sformatf("%s: commit answer valid", where));
    if (res == COMMIT_OK) begin
      check((clears_seen != clears_before) == !model[idx].valid, $sformatf(
            "%s: counter clear only at creation", where));
      commit_taken(idx, new_gen);
    end
  endtask

  function automatic void commit_taken(int idx, gen_t new_gen);
    model[idx].held = 1'b0;
    model[idx].valid = 1'b1;
    model[idx].shadow = 1'b0;
    model[idx].gen = new_gen;
    model[idx].next_seq = 0;
    model[idx].active = model[idx].staged;
  endfunction

  // A commit held by a drain is posted again until it goes. It must not go
  // before the quiet time has passed since the drain's last event (from), or
  // for a creation the later of that and the first creating commit's arrival,
  // and must go by the cycle given as latest after it.
  task automatic commit_after_drain(int idx, gen_t new_gen, longint unsigned from,
                                    int unsigned latest, string where);
    commit_res_e res;
    erm_comm_rsp_t rsp;
    longint unsigned taken;
    longint unsigned start;
    int clears_before;
    bit creates;
    creates = !model[idx].valid;
    clears_before = clears_seen;
    do begin
      commit(idx, new_gen, res, rsp);
      taken = cycle;
      start = (creates && model[idx].arrival > from) ? model[idx].arrival : from;
    end while (res == COMMIT_WAIT && taken < start + latest + 4 * SLACK);
    idle(2);
    check(res == COMMIT_OK, $sformatf(
          "%s: commit comm %0d gen %0d gave %s", where, idx, new_gen, res.name()));
    if (res == COMMIT_OK) begin
      check(taken >= start + QUIET && taken <= start + latest, $sformatf(
            "%s: commit comm %0d gen %0d went %0d cycles after the drain's start, want %0d to %0d",
            where,
            idx,
            new_gen,
            taken - start,
            QUIET,
            latest
            ));
      check((clears_seen != clears_before) == creates, $sformatf(
            "%s: counter clear only at creation", where));
      commit_taken(idx, new_gen);
    end
  endtask

  // the rules, for the random part
  function automatic commit_res_e expected(int idx, gen_t new_gen, bit drain_pending, gen_t oldest);
    if (!model[idx].shadow) return COMMIT_INVALID;
    if (!model[idx].valid) begin
      if (model[idx].held || any_users(idx) || drain_pending) return COMMIT_WAIT;
      return COMMIT_OK;
    end
    if (!gen_ahead(model[idx].gen, new_gen)) return COMMIT_BUSY;
    if (drain_pending && !gen_ahead(oldest, new_gen)) return COMMIT_WAIT;
    return COMMIT_OK;
  endfunction

  int result_count[4];
  gen_t oldest[N_TRACKED];
  bit pending[N_TRACKED];

  // Wait out a drain that has no users left, so the expected answer is exact.
  // A creating commit that meets a running timer restarts it at its expiry,
  // which can take up to twice the quiet time.
  task automatic settle_drain(int idx);
    if (pending[idx] && !drain_users(idx)) begin
      idle(2 * QUIET + 12);
      pending[idx] = 1'b0;
    end
  endtask

  task automatic random_phase(int ops);
    erm_comm_rsp_t rsp;
    commit_res_e res;
    commit_res_e want;
    gen_t new_gen;
    int idx;
    int choice;
    for (int n = 0; n < ops; n++) begin
      idx = $urandom_range(0, N_TRACKED - 1);
      choice = $urandom_range(0, 9);
      if (choice < 2) begin
        reg_cmd(COMM_CMD_SHADOW, idx, random_entry());
      end else if (choice < 5) begin
        if ($urandom_range(0, 3) == 0) new_gen = gen_t'($urandom);
        else new_gen = model[idx].gen + gen_t'($urandom_range(1, 40));
        settle_drain(idx);
        want = expected(idx, new_gen, pending[idx], oldest[idx]);
        if (!model[idx].valid && model[idx].shadow && model[idx].held) pending[idx] = 1'b1;
        commit(idx, new_gen, res, rsp);
        result_count[res]++;
        check(res == want, $sformatf(
              "random: commit comm %0d %0d->%0d gave %s, want %s",
              idx,
              model[idx].gen,
              new_gen,
              res.name(),
              want.name()
              ));
        check(rsp.valid == model[idx].valid, "random: commit answer valid");
        if (res == COMMIT_OK) begin
          if (model[idx].valid) begin
            if (!pending[idx]) oldest[idx] = model[idx].gen;
            pending[idx] = 1'b1;
          end
          commit_taken(idx, new_gen);
        end
      end else if (choice < 7) begin
        lookup(idx, rsp);
        if (rsp.valid) pulse_admit(idx);
      end else if (choice < 9) begin
        for (int g = 0; g < 256; g++) begin
          if (model[idx].users[g] != 0) begin
            pulse_release(idx, gen_t'(g));
            break;
          end
        end
      end else if ($urandom_range(0, 3) == 0) begin
        if (model[idx].valid) pending[idx] = 1'b1;
        reg_cmd(COMM_CMD_DESTROY, idx, '0);
      end
      idle(2);
      check_comm(idx, "random");
    end
  endtask

  erm_comm_rsp_t rsp;
  erm_comm_rx_t rx;
  commit_res_e res;
  erm_comm_entry_t entry;
  longint unsigned drain_from;

  initial begin
    errors = 0;
    checks = 0;
    cmd_worst = 0;
    flood = 1'b0;
    regs_all_ctl = '{
        quiesce: 1'b0,
        watchdog_limit: 32'h0010_0000,
        drain_quiet: QUIET,
        retry_holdoff: 16'd64
    };
    regs_comm_cmd_valid = 1'b0;
    regs_comm_cmd = '0;
    seq_comm_rd_valid = 1'b0;
    seq_comm_rd_comm = '0;
    seq_comm_admit_valid = 1'b0;
    seq_comm_admit_comm = '0;
    seq_comm_commit_valid = 1'b0;
    seq_comm_commit = '0;
    seq_comm_release_valid = 1'b0;
    seq_comm_release_comm = '0;
    seq_comm_release_gen = '0;
    uxp_comm_user_valid = 1'b0;
    uxp_comm_user_inc = 1'b0;
    uxp_comm_user_comm = '0;
    uxp_comm_user_gen = '0;
    rx_comm_rd_valid = 1'b0;
    rx_comm_rd_comm = '0;
    for (int i = 0; i < N_TRACKED; i++) begin
      model[i].valid = 1'b0;
      model[i].shadow = 1'b0;
      model[i].held = 1'b0;
      model[i].arrival = 0;
      model[i].gen = '0;
      model[i].next_seq = '0;
      model[i].active = '0;
      model[i].staged = '0;
      foreach (model[i].users[g]) model[i].users[g] = 0;
      pending[i] = 1'b0;
      oldest[i]  = '0;
    end
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;

    // every communicator is invalid after reset
    for (int i = 0; i < N_TRACKED; i++) check_comm(i, "reset");
    rx_read(1023, rx);
    check(!rx.valid, "reset: comm 1023 valid");

    // no shadow: invalid answer on an invalid communicator
    commit_expect(1, 8'd5, COMMIT_INVALID, "no shadow");

    // A communicator never destroyed since reset is created at once, with any
    // generation and its counters cleared.
    entry = random_entry();
    reg_cmd(COMM_CMD_SHADOW, 1, entry);
    commit_expect(1, 8'd250, COMMIT_OK, "create");
    check_comm(1, "create");

    // commit without a new shadow write
    commit_expect(1, 8'd251, COMMIT_INVALID, "reused shadow");

    // serial generation arithmetic and wrap from 255 to 0
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    commit_expect(1, 8'd250, COMMIT_BUSY, "same generation");
    commit_expect(1, 8'd122, COMMIT_BUSY, "128 ahead");
    commit_expect(1, 8'd249, COMMIT_BUSY, "one behind");
    idle(QUIET + 12);
    commit_expect(1, 8'd5, COMMIT_OK, "wrap 250 to 5");
    check_comm(1, "wrap");
    idle(QUIET + 12);
    for (int g = 6; g < 6 + 260; g += 37) begin
      reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
      commit_expect(1, gen_t'(g), COMMIT_OK, "stepping through the wrap");
      idle(QUIET + 12);
    end

    // admits claim sequence numbers and show in the classification copy
    for (int i = 0; i < 3; i++) begin
      lookup(1, rsp);
      check(rsp.next_seq == model[1].next_seq, "admit: lookup before admit");
      pulse_admit(1);
    end
    idle(2);
    check_comm(1, "after admits");

    // A commit that would run more than 127 ahead of a draining generation waits
    // until the last user of that generation is gone and the quiet time passed.
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    commit_expect(1, model[1].gen + 8'd100, COMMIT_OK, "start drain");
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    commit_expect(1, model[1].gen + 8'd100, COMMIT_WAIT, "drain with users");
    idle(4 * QUIET);
    commit_expect(1, model[1].gen + 8'd100, COMMIT_WAIT, "drain with users, later");
    commit_expect(1, model[1].gen + 8'd20, COMMIT_OK, "within 127 of the oldest");
    for (int g = 0; g < 256; g++) begin
      while (model[1].users[g] != 0) pulse_release(1, gen_t'(g));
    end
    idle(QUIET / 2);
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    commit_expect(1, model[1].gen + 8'd120, COMMIT_WAIT, "inside the quiet time");
    idle(QUIET + 12);
    commit_expect(1, model[1].gen + 8'd120, COMMIT_OK, "after the quiet time");
    check_comm(1, "after drain");
    idle(QUIET + 12);

    // pool users of the active generation hold a later drain
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    @(negedge clk);
    uxp_comm_user_valid <= 1'b1;
    uxp_comm_user_inc   <= 1'b1;
    uxp_comm_user_comm  <= 10'd1;
    uxp_comm_user_gen   <= model[1].gen;
    @(negedge clk);
    uxp_comm_user_valid <= 1'b0;
    commit_expect(1, model[1].gen + 8'd1, COMMIT_OK, "pool user retires");
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    idle(2 * QUIET);
    commit_expect(1, model[1].gen + 8'd127, COMMIT_WAIT, "pool user holds the drain");
    @(negedge clk);
    uxp_comm_user_valid <= 1'b1;
    uxp_comm_user_inc   <= 1'b0;
    uxp_comm_user_gen   <= model[1].gen - 8'd1;
    @(negedge clk);
    uxp_comm_user_valid <= 1'b0;
    idle(QUIET + 12);
    commit_expect(1, model[1].gen + 8'd127, COMMIT_OK, "pool user gone");
    idle(QUIET + 12);

    // pool users reported as retired, for any communicator
    pool_user_expect(1, model[1].gen, 1'b0, 1'b0, "active generation");
    pool_user_expect(1, model[1].gen + 8'd3, 1'b0, 1'b0, "generation ahead");
    pool_user_expect(1, model[1].gen - 8'd1, 1'b1, 1'b0, "retired generation");
    pool_user_expect(1, model[1].gen + 8'd128, 1'b1, 1'b0, "128 ahead counts as behind");
    pool_user_expect(6, 8'd9, 1'b1, 1'b1, "communicator never created");
    idle(QUIET + 12);

    // destroy, then creation again
    check(destroys_seen == 0, "no destroy yet");
    pulse_admit(1);
    reg_cmd(COMM_CMD_DESTROY, 1, '0);
    check(destroys_seen == 1, "destroy pulse");
    check_comm(1, "destroyed");
    pool_user_expect(1, model[1].gen, 1'b1, 1'b1, "destroyed communicator");
    commit_expect(1, 8'd3, COMMIT_INVALID, "commit after destroy");
    reg_cmd(COMM_CMD_SHADOW, 1, random_entry());
    commit_expect(1, 8'd77, COMMIT_WAIT, "create while a context of the old one lives");
    pulse_release(1, model[1].gen);
    drain_from = cycle;
    commit_after_drain(1, 8'd77, drain_from, QUIET + SLACK,
                       "create behind the destroyed generation");
    check_comm(1, "recreated");

    // a pool user of a generation ahead that leaves after a destroy
    reg_cmd(COMM_CMD_SHADOW, 3, random_entry());
    commit_expect(3, 8'd188, COMMIT_OK, "ahead user: create");
    reg_cmd(COMM_CMD_DESTROY, 3, '0);
    drain_from = cycle;
    reg_cmd(COMM_CMD_SHADOW, 3, random_entry());
    commit_after_drain(3, 8'd100, drain_from, QUIET + SLACK, "ahead user: create behind it");
    pool_user(3, 8'd188, 1'b1);
    idle(4);
    reg_cmd(COMM_CMD_DESTROY, 3, '0);
    reg_cmd(COMM_CMD_SHADOW, 3, random_entry());
    commit_expect(3, 8'd7, COMMIT_WAIT, "ahead user: create while it lives");
    pool_user(3, 8'd188, 1'b0);
    drain_from = cycle;
    commit_after_drain(3, 8'd7, drain_from, QUIET + SLACK, "ahead user: create after it left");
    check_comm(3, "ahead user");

    // an admission decided before a destroy and applied after it
    reg_cmd(COMM_CMD_SHADOW, 4, random_entry());
    commit_expect(4, 8'd193, COMMIT_OK, "late admit: create");
    lookup(4, rsp);
    reg_cmd(COMM_CMD_DESTROY, 4, '0);
    pulse_admit(4);
    idle(4);
    reg_cmd(COMM_CMD_SHADOW, 4, random_entry());
    commit_expect(4, 8'd150, COMMIT_WAIT, "late admit: create while its context lives");
    pulse_release(4, 8'd193);
    drain_from = cycle;
    commit_after_drain(4, 8'd150, drain_from, QUIET + SLACK,
                       "late admit: create after its release");
    check_comm(4, "late admit");

    // A commit keeps pool users ahead of its generation as users ahead, so a
    // context of a retired generation still holds the drain.
    reg_cmd(COMM_CMD_SHADOW, 5, random_entry());
    commit_expect(5, 8'd10, COMMIT_OK, "split: create");
    lookup(5, rsp);
    pulse_admit(5);
    pool_user(5, 8'd30, 1'b1);
    reg_cmd(COMM_CMD_SHADOW, 5, random_entry());
    commit_expect(5, 8'd12, COMMIT_OK, "split: commit behind a pool user");
    pool_user(5, 8'd30, 1'b0);
    idle(QUIET + 12);
    reg_cmd(COMM_CMD_SHADOW, 5, random_entry());
    commit_expect(5, 8'd138, COMMIT_WAIT, "split: a context of the retired generation lives");
    pulse_release(5, 8'd10);
    idle(QUIET + 12);
    commit_expect(5, 8'd138, COMMIT_OK, "split: drained");
    check_comm(5, "split");

    // A pool user of a generation that a commit skipped holds the drain. The
    // creation goes at once because the pool user that came and went above
    // belonged to no destroyed incarnation.
    reg_cmd(COMM_CMD_SHADOW, 6, random_entry());
    commit_expect(6, 8'd10, COMMIT_OK, "skipped: create");
    pool_user(6, 8'd15, 1'b1);
    reg_cmd(COMM_CMD_SHADOW, 6, random_entry());
    commit_expect(6, 8'd20, COMMIT_OK, "skipped: commit past a pool user");
    idle(2 * QUIET);
    reg_cmd(COMM_CMD_SHADOW, 6, random_entry());
    commit_expect(6, 8'd138, COMMIT_WAIT, "skipped: the pool user holds the drain");
    pool_user(6, 8'd15, 1'b0);
    idle(QUIET + 12);
    commit_expect(6, 8'd138, COMMIT_OK, "skipped: drained");
    check_comm(6, "skipped");
    idle(QUIET + 12);

    // Same generation again: the quiet time runs from the end of the last
    // context, which came after the commit's arrival.
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_expect(7, 8'd40, COMMIT_OK, "same generation: create");
    lookup(7, rsp);
    pulse_admit(7);
    reg_cmd(COMM_CMD_DESTROY, 7, '0);
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    idle(QUIET / 2);
    commit_expect(7, 8'd40, COMMIT_WAIT, "same generation: context lives");
    pulse_release(7, 8'd40);
    drain_from = cycle;
    commit_after_drain(7, 8'd40, drain_from, QUIET + SLACK, "same generation: context ended last");
    check_comm(7, "same generation");

    // Generation behind, the last context ended before the destroy: the quiet
    // time runs from the commit's arrival, not from the destroy.
    lookup(7, rsp);
    pulse_admit(7);
    idle(4);
    pulse_release(7, 8'd40);
    idle(QUIET + 12);
    reg_cmd(COMM_CMD_DESTROY, 7, '0);
    drain_from = cycle;
    idle(QUIET / 2);
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_after_drain(7, 8'd37, drain_from, QUIET + SLACK, "behind: commit arrived last");
    idle(QUIET + 12);

    // A destroy during the quiet time of a commit leaves its timer running,
    // and the creating commit's own quiet time starts again at its expiry.
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_expect(7, 8'd42, COMMIT_OK, "destroy in a quiet time: commit");
    idle(QUIET / 2);
    reg_cmd(COMM_CMD_DESTROY, 7, '0);
    drain_from = cycle;
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_after_drain(7, 8'd42, drain_from, 2 * QUIET + SLACK,
                       "destroy in a quiet time: same generation");
    idle(2 * QUIET + 12);

    // Ahead of the destroyed generation also waits the quiet time after the
    // last context, and the new incarnation starts with no drain.
    lookup(7, rsp);
    pulse_admit(7);
    reg_cmd(COMM_CMD_DESTROY, 7, '0);
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_expect(7, 8'd43, COMMIT_WAIT, "ahead: context lives");
    pulse_release(7, 8'd42);
    drain_from = cycle;
    commit_expect(7, 8'd43, COMMIT_WAIT, "ahead: inside the quiet time");
    commit_after_drain(7, 8'd43, drain_from, QUIET + SLACK, "ahead: after the quiet time");
    check_comm(7, "ahead");
    reg_cmd(COMM_CMD_SHADOW, 7, random_entry());
    commit_expect(7, 8'd170, COMMIT_OK, "ahead: no destroyed generation left to drain");
    check_comm(7, "after the ahead creation");
    idle(2 * QUIET + 12);

    // Destroy while a context of an earlier commit's generation lives. Every
    // generation waits, and the release started a timer before the commit
    // came, so the commit's quiet time starts again at that timer's expiry.
    reg_cmd(COMM_CMD_SHADOW, 0, random_entry());
    commit_expect(0, 8'd10, COMMIT_OK, "earlier drain: create");
    lookup(0, rsp);
    pulse_admit(0);
    reg_cmd(COMM_CMD_SHADOW, 0, random_entry());
    commit_expect(0, 8'd110, COMMIT_OK, "earlier drain: commit");
    reg_cmd(COMM_CMD_DESTROY, 0, '0);
    pulse_release(0, 8'd10);
    drain_from = cycle;
    reg_cmd(COMM_CMD_SHADOW, 0, random_entry());
    commit_expect(0, 8'd140, COMMIT_WAIT, "earlier drain: ahead of the active, not of the oldest");
    commit_expect(0, 8'd60, COMMIT_WAIT, "earlier drain: ahead of the oldest, not of the active");
    commit_expect(0, 8'd110, COMMIT_WAIT, "earlier drain: the active one again");
    commit_after_drain(0, 8'd140, drain_from, 2 * QUIET + SLACK, "earlier drain: drained");
    check_comm(0, "earlier drain");
    idle(2 * QUIET + 12);

    // A pool entry of the destroyed incarnation, of a generation ahead, holds
    // the creation past the commit's own quiet time.
    reg_cmd(COMM_CMD_DESTROY, 0, '0);
    pool_user(0, 8'd150, 1'b1);
    reg_cmd(COMM_CMD_SHADOW, 0, random_entry());
    commit_expect(0, 8'd140, COMMIT_WAIT, "pool entry drain: commit arrives");
    idle(2 * QUIET);
    commit_expect(0, 8'd140, COMMIT_WAIT, "pool entry drain: entry lives");
    pool_user(0, 8'd150, 1'b0);
    drain_from = cycle;
    commit_after_drain(0, 8'd140, drain_from, QUIET + SLACK, "pool entry drain: entry gone");
    check_comm(0, "pool entry drain");
    idle(2 * QUIET + 12);

    // A commit that arrives long after the old incarnation drained still
    // waits its full quiet time from its arrival.
    lookup(5, rsp);
    pulse_admit(5);
    reg_cmd(COMM_CMD_DESTROY, 5, '0);
    pulse_release(5, model[5].gen);
    idle(4 * QUIET);
    reg_cmd(COMM_CMD_SHADOW, 5, random_entry());
    drain_from = cycle;
    commit_expect(5, 8'd139, COMMIT_WAIT, "long after: commit arrives");
    idle(QUIET / 2);
    commit_expect(5, 8'd139, COMMIT_WAIT, "long after: inside its quiet time");
    commit_after_drain(5, 8'd139, drain_from, QUIET + SLACK, "long after: after its quiet time");
    check_comm(5, "long after");
    idle(2 * QUIET + 12);

    // register commands stay within their bound under pool-user traffic
    flood = 1'b1;
    for (int i = 0; i < 20; i++) begin
      reg_cmd(COMM_CMD_SHADOW, 2 + (i % 3), random_entry());
      lookup(1, rsp);
    end
    flood = 1'b0;
    idle(4);

    // random operations against the rules
    for (int i = 0; i < N_TRACKED; i++) begin
      if (model[i].valid) pending[i] = 1'b1;
      if (model[i].valid) oldest[i] = model[i].gen;
    end
    idle(QUIET + 12);
    for (int i = 0; i < N_TRACKED; i++) pending[i] = drain_users(i);
    random_phase(600);

    $display(
        "tb_comm: %0d checks, %0d errors, random commits OK %0d BUSY %0d WAIT %0d INVALID %0d, worst register command %0d cycles, %s",
        checks, errors, result_count[COMMIT_OK], result_count[COMMIT_BUSY],
        result_count[COMMIT_WAIT], result_count[COMMIT_INVALID], cmd_worst,
        (errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

  // cycle watchdog: a hang fails the test instead of running into the wall clock
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_comm: cycle watchdog after %0d cycles", CYCLE_LIMIT);
    $finish;
  end

endmodule
