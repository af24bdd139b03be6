// Watchdog test: expiry window, progress, stop, disabled limit, held expiries
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off SYNCASYNCNET
// verilator lint_off MULTIDRIVENPROC
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// The models keep their books in blocking int variables inside clocked
// blocks, several of them count into one error total, and rst_n drives both
// the design and the models, so these rules do not fit a testbench.
module tb_watchdog;
  import erm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  erm_ctl_t ctl;
  logic start_valid;
  ctx_id_t start_ctx;
  logic stop_valid;
  ctx_id_t stop_ctx;
  logic progress_valid;
  ctx_id_t progress_ctx;
  logic expire_valid;
  ctx_id_t expire_ctx;
  logic expire_ready;

  int unsigned errors = 0;
  int unsigned expiries = 0;
  int unsigned starts = 0;
  int unsigned progresses = 0;
  int unsigned worst_late = 0;
  int unsigned best_late = 1 << 30;

  always #2 clk = ~clk;

  initial begin
    #1 rst_n = 1'b0;
    #20000000;
    $error("tb_watchdog: time limit");
    $finish;
  end

  erm_watchdog u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_ctl         (ctl),
      .seq_wd_start_valid   (start_valid),
      .seq_wd_start_ctx     (start_ctx),
      .seq_wd_stop_valid    (stop_valid),
      .seq_wd_stop_ctx      (stop_ctx),
      .seq_wd_progress_valid(progress_valid),
      .seq_wd_progress_ctx  (progress_ctx),
      .wd_seq_expire_valid  (expire_valid),
      .wd_seq_expire_ctx    (expire_ctx),
      .seq_wd_expire_ready  (expire_ready)
  );

  // reference, in cycles counted at each rising edge
  longint unsigned cycle = 0;
  logic active[N_CTX];
  logic busy[N_CTX];
  int unsigned epoch[N_CTX];
  int expired_epoch[N_CTX];
  longint unsigned last_event[N_CTX];
  logic offered = 1'b0;
  logic timing_checked = 1'b1;

  // An offer seen at an edge was decided in the cycle before, on the events
  // presented up to then, so it is checked against the state one edge back.
  logic snap_active[N_CTX];
  int unsigned snap_epoch[N_CTX];
  longint unsigned snap_last_event[N_CTX];

  // traffic knobs
  int unsigned limit;
  int unsigned start_pct = 0;
  int unsigned stop_pct = 0;
  int unsigned progress_pct = 0;
  int unsigned ready_pct = 100;

  int forced_start[$];
  int forced_stop[$];

  function automatic int pick(logic want_active);
    int c;
    for (int tries = 0; tries < 8; tries++) begin
      c = $urandom_range(0, N_CTX - 1);
      if (active[c] == want_active) return c;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int c;
      int started;
      cycle++;

      if (expire_valid && !offered) begin
        offered = 1'b1;
        c = expire_ctx;
        if (!snap_active[c] || expired_epoch[c] == int'(snap_epoch[c])) begin
          $error("ctx %0d expired while %s", c, snap_active[c] ? "already expired" : "stopped");
          errors++;
        end
        if (limit == 0) begin
          $error("ctx %0d expired with the watchdog off", c);
          errors++;
        end
        if (timing_checked) begin
          longint unsigned late;
          late = cycle - snap_last_event[c];
          if (late < limit || late > limit + 256) begin
            $error("ctx %0d expired %0d cycles after its last progress, limit %0d", c, late, limit);
            errors++;
          end
          if (late - limit > worst_late) worst_late = late - limit;
          if (late - limit < best_late) best_late = late - limit;
        end
        expired_epoch[c] = snap_epoch[c];
        expiries++;
      end
      if (expire_valid && expire_ready) offered = 1'b0;
      for (int i = 0; i < N_CTX; i++) begin
        snap_active[i] = active[i];
        snap_epoch[i] = epoch[i];
        snap_last_event[i] = last_event[i];
      end

      // new events
      start_valid <= 1'b0;
      stop_valid <= 1'b0;
      progress_valid <= 1'b0;
      started = -1;
      if (forced_start.size() > 0 || $urandom_range(1, 100) <= start_pct) begin
        c = (forced_start.size() > 0) ? forced_start.pop_front() : pick(1'b0);
        started = c;
        if (c >= 0) begin
          start_valid <= 1'b1;
          start_ctx   <= ctx_id_t'(c);
          active[c] = 1'b1;
          epoch[c]++;
          busy[c] = ($urandom_range(0, 1) == 1);
          last_event[c] = cycle;
          starts++;
        end
      end
      if (forced_stop.size() > 0 || $urandom_range(1, 100) <= stop_pct) begin
        c = (forced_stop.size() > 0) ? forced_stop.pop_front() : pick(1'b1);
        if (c >= 0 && c != started) begin
          stop_valid <= 1'b1;
          stop_ctx   <= ctx_id_t'(c);
          active[c] = 1'b0;
        end
      end
      // busy contexts see progress well inside the limit, the others only now and then
      if ($urandom_range(1, 100) <= progress_pct) begin
        c = $urandom_range(0, N_CTX - 1);
        if (busy[c] || $urandom_range(0, 19) == 0) begin
          progress_valid <= 1'b1;
          progress_ctx   <= ctx_id_t'(c);
          epoch[c]++;
          last_event[c] = cycle;
          progresses++;
        end
      end
      expire_ready <= ($urandom_range(1, 100) <= ready_pct);
    end
  end

  // every active context that stayed quiet past the window has expired once
  task automatic check_all_expired();
    for (int c = 0; c < N_CTX; c++) begin
      if (active[c] && limit != 0 && cycle - last_event[c] > limit + 256 + 2 * N_CTX &&
          expired_epoch[c] != int'(epoch[c])) begin
        $error("ctx %0d quiet for %0d cycles without expiry, limit %0d", c, cycle - last_event[c],
               limit);
        errors++;
      end
    end
  endtask

  task automatic stop_everything();
    start_pct = 0;
    progress_pct = 0;
    stop_pct = 0;
    repeat (2) @(posedge clk);
    for (int c = 0; c < N_CTX; c++) begin
      if (active[c]) forced_stop.push_back(c);
    end
    while (forced_stop.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic run(int unsigned new_limit, int unsigned length);
    limit = new_limit;
    ctl.watchdog_limit = new_limit;
    repeat (4) @(posedge clk);
    start_pct = 5;
    stop_pct = 2;
    progress_pct = (new_limit < 64) ? 0 : 40;
    repeat (length) @(posedge clk);
    start_pct = 0;
    stop_pct = 0;
    progress_pct = 0;
    repeat (new_limit + 256 + 3 * N_CTX) @(posedge clk);
    check_all_expired();
    stop_everything();
  endtask

  int unsigned limits[11] = '{1, 2, 63, 64, 65, 127, 128, 129, 300, 1000, 2500};

  initial begin
    for (int c = 0; c < N_CTX; c++) begin
      active[c] = 1'b0;
      busy[c] = 1'b0;
      epoch[c] = 0;
      expired_epoch[c] = -1;
      last_event[c] = 0;
      snap_active[c] = 1'b0;
      snap_epoch[c] = 0;
      snap_last_event[c] = 0;
    end
    ctl = '0;
    ctl.watchdog_limit = 32'h0010_0000;
    start_valid = 1'b0;
    stop_valid = 1'b0;
    progress_valid = 1'b0;
    expire_ready = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // limits around the visit period and well above it
    foreach (limits[i]) run(limits[i], 6000);

    // a limit of 0 disables the watchdog
    run(0, 5000);

    // held offers: every context goes quiet at once, none is lost
    limit = 200;
    ctl.watchdog_limit = 200;
    timing_checked = 1'b0;
    ready_pct = 3;
    for (int c = 0; c < N_CTX; c++) forced_start.push_back(c);
    while (forced_start.size() > 0) @(posedge clk);
    for (int c = 0; c < N_CTX; c++) busy[c] = 1'b0;
    repeat (200 + 256 + 64 * 40) @(posedge clk);
    check_all_expired();
    ready_pct = 100;
    timing_checked = 1'b1;
    stop_everything();

    // the reset limit, once
    run(32'h0010_0000, 100);

    // the largest limit in visits
    ctl.watchdog_limit = '1;
    repeat (3) @(posedge clk);
    if (u_dut.threshold_q != 27'h400_0001) begin
      $error("threshold for the largest limit: %h", u_dut.threshold_q);
      errors++;
    end

    $display(
        "TEST tb_watchdog %s: %0d starts, %0d progress events, %0d expiries, %0d to %0d cycles past the limit, %0d errors",
        errors == 0 ? "PASS" : "FAIL", starts, progresses, expiries, best_late, worst_late, errors);
    $finish;
  end

endmodule
