// Destroys that meet a busy combine path or an allocation of another communicator

class tb_tests_destroy_waits;
  tb_env env;
  tb_cfg cfg;
  tb_tests_destroy base;
  tb_tests_dead_work dead;
  tb_tests_errors errors;

  localparam int PAGES = 256;
  localparam int BLOCKS = 64;

  // drain beats of engine 0 while the destroy runs
  int unsigned drain_longest;
  int unsigned drain_held_cycles;
  int unsigned host_held_cycles;
  int unsigned paused_cycles;
  bit watching;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    base = new(env);
    dead = new(env);
    errors = base.errors;
  endfunction

  static function bit owns(string name);
    return name == "destroy_drain_busy_path" || name == "destroy_free_meets_alloc";
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_destroy_waits tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "destroy_drain_busy_path": drain_busy_path();
      "destroy_free_meets_alloc": free_meets_alloc();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  // Counts, on engine 0, the longest run of a drain beat waiting for the combine path, the
  // cycles it waited while a receive held the path or host beats waited, and the cycles in
  // which a free ran beside a paused allocation.
  task watch();
    int unsigned run_length = 0;
    drain_longest = 0;
    drain_held_cycles = 0;
    host_held_cycles = 0;
    paused_cycles = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge env.ctl.clk);
        if (env.probe[0].uxp_drain_waiting) begin
          run_length++;
          if (run_length > drain_longest) drain_longest = run_length;
          if (env.probe[0].uxp_path_held) drain_held_cycles++;
          if (env.probe[0].cmb_host_pending) host_held_cycles++;
        end else begin
          run_length = 0;
        end
        if (env.probe[0].scr_alloc_paused) paused_cycles++;
      end
    join_none
  endtask

  task wait_sources_back();
    foreach (base.victims[i]) begin
      while (base.victims[i].src_watch.bursts == 0) @(posedge env.ctl.clk);
    end
    idle(2 * (cfg.read_latency + cfg.read_jitter) + 200);
  endtask

  // destroy_drain_busy_path

  // Two halving-doubling communicators of engines 0 and 1 stream 32 KiB allreduces, so
  // engine 0's combine path carries their receives and last-step host writes back to back.
  // Sixteen victims at rank 0 of two with a silent partner are destroyed while a receive holds
  // the path, and each victim's drain beat must find its turn within the bound.
  task drain_busy_path();
    tb_comm_cfg cc;
    tb_comm_cfg streams[$];
    longint unsigned start_cycle;
    base.start(1);
    dead.stream_comms(2, 2, 4, 0, streams);
    dead.peer_victim_comm(62, 2, 0, 0, 2, cc);
    dead.run_streams(streams, 8, 32768);
    idle(3000);
    base.post_victims(cc, 16, 2048);
    wait_sources_back();

    // the DESTROY write goes out while a receive holds the path and host beats wait
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
    start_cycle = tb_cycle;
    while (!(env.probe[0].uxp_path_held && env.probe[0].cmb_host_pending) &&
           tb_cycle - start_cycle < 20000)
      @(posedge env.ctl.clk);
    watch();
    base.destroy_command(cc.comm);
    base.report("drain_busy_path", 1'b0);
    watching = 1'b0;
    $display(
        "DESTROY drain_busy_path: longest drain wait %0d cycles, %0d cycles with a receive on the path, %0d with host beats waiting",
        drain_longest, drain_held_cycles, host_held_cycles);
    if (drain_held_cycles == 0)
      tb_report::fail(
          "no drain beat waited for a receive on the combine path, the case was missed");
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);
    idle(2000);
    dead.stop_streams(100000);
    errors.finish_all(100000);
  endtask

  // destroy_free_meets_alloc

  // Seven victims hold 32 pages each, and a p = 1 collective of another communicator that
  // needs 128 pages waits for them. After the third victim's free it is admitted, and its
  // allocation runs while the last four victims free their pages. The frees must not wait
  // for it, and FREE_COUNT must be full once it has completed.
  task free_meets_alloc();
    tb_comm_cfg cc;
    tb_comm_cfg follow;
    tb_coll follower;
    bit [31:0] value;
    int each;
    int want = 128;
    base.start(1);
    base.victim_comm(63, 2, 0, CHUNK_16K, 2, cc);
    each = tb_tests_destroy::reserved_pages(cc, 32768);
    if (each * 7 + want <= PAGES || each * 4 + PAGES - each * 7 < want) begin
      tb_report::fail($sformatf("testbench: victims of %0d pages do not leave the case", each));
      return;
    end
    base.post_victims(cc, 7, 32768);
    wait_sources_back();

    follow = env.make_comm(71, 1);
    follow.chunk_code = 0;
    while (follow.chunk_code < 4 &&
           ((want >> follow.chunk_code) > 63 || (want % (1 << follow.chunk_code)) != 0))
      follow.chunk_code++;
    follow.window = want >> follow.chunk_code;
    base.post_follower(follow, want, follower);
    idle(1000);
    base.read_free(0, value);
    $display("DESTROY free_meets_alloc: victims hold %0d pages each, %0d pages free, %0d wanted",
             each, value[8:0], want);

    watch();
    env.sw[0].reg_write(REG_COMM_ID, 32'(cc.comm));
    base.destroy_command(cc.comm);
    base.report("free_meets_alloc", 1'b0);
    env.wait_expects(follower.expects, 100000);
    watching = 1'b0;
    $display("DESTROY free_meets_alloc: %0d cycles of frees beside the paused allocation",
             paused_cycles);
    if (paused_cycles == 0)
      tb_report::fail("no free ran while the allocation was open, the case was missed");
    base.read_free(0, value);
    if (int'(value[8:0]) != PAGES || int'(value[22:16]) != BLOCKS)
      tb_report::fail($sformatf("FREE_COUNT %08h once the follower has completed", value));
    base.check_victims(1);
    base.check_aborts_counted(cc.comm);
    errors.finish_all(100000);
  endtask
endclass
