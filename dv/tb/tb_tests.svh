// Top-level tests, selected by +test=NAME
class tb_tests;
  tb_env env;
  tb_cfg cfg;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  task run(string name);
    case (name)
      "reg_reset": reg_reset();
      "first_access": first_access();
      "p2_one_beat": p2_lengths('{64, 128});
      "p2_one_chunk": p2_lengths('{1024});
      "p2_many_chunks": p2_lengths('{40960 + 512});
      "p2_chunk_sizes": p2_chunk_sizes();
      "p2_mid_beat": p2_lengths('{4, 60, 132, 252, 1020, 1028, 2052, 5116});
      "p2_unaligned": p2_unaligned();
      "p2_in_place": p2_in_place();
      "p1": p1();
      "barrier": barrier();
      "multi_comm": multi_comm();
      "cq_full": cq_full();
      "backpressure": backpressure();
      "reset_mid_traffic": reset_mid_traffic();
      "errors": errors();
      "irq_moderation": irq_moderation();
      "quiesce": quiesce();
      "malformed": malformed();
      "p3", "p4", "p5", "p7", "p8": pn(name.substr(1, name.len() - 1).atoi());
      "dtypes": dtypes();
      "hd": hd();
      "early_arrival": early_arrival();
      "commit_wrap": commit_wrap();
      "destroy_in_flight": destroy_in_flight();
      "watchdog_abort": watchdog_abort();
      "inflight64": inflight64();
      default:
      if (name.substr(0, 3) == "peer") peer();
      else if (tb_tests_perf::owns(name)) tb_tests_perf::run_named(env, name);
      else if (tb_tests_review::owns(name)) tb_tests_review::run_named(env, name);
      else if (tb_tests_errors::owns(name)) tb_tests_errors::run_named(env, name);
      else if (tb_tests_destroy::owns(name)) tb_tests_destroy::run_named(env, name);
      else if (tb_tests_dead_work::owns(name)) tb_tests_dead_work::run_named(env, name);
      else if (tb_tests_destroy_waits::owns(name)) tb_tests_destroy_waits::run_named(env, name);
      else if (tb_tests_early::owns(name)) tb_tests_early::run_named(env, name);
      else if (tb_tests_hd::owns(name)) tb_tests_hd::run_named(env, name);
      else if (tb_tests_fp8::owns(name)) tb_tests_fp8::run_named(env, name);
      else if (tb_tests_cq_burst::owns(name)) tb_tests_cq_burst::run_named(env, name);
      else if (tb_tests_ports::owns(name)) tb_tests_ports::run_named(env, name);
      else if (tb_tests_match_life::owns(name)) tb_tests_match_life::run_named(env, name);
      else if (tb_tests_rx_pressure::owns(name)) tb_tests_rx_pressure::run_named(env, name);
      else if (tb_tests_recreate_drain::owns(name)) tb_tests_recreate_drain::run_named(env, name);
      else if (tb_tests_rx_count::owns(name)) tb_tests_rx_count::run_named(env, name);
      else if (tb_tests_recreate_edges::owns(name)) tb_tests_recreate_edges::run_named(env, name);
      else if (tb_random::owns(name)) begin
        tb_random scenario = new(env);
        scenario.run();
      end else tb_report::fail({"unknown test ", name});
    endcase
  endtask

  task standard_start(int rings = 1, int ring_log2 = 6, int cq_log2 = 8);
    env.reset();
    env.bring_up(rings, ring_log2, cq_log2);
  endtask

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // register values after reset, unmapped addresses and the INIT_DONE bound
  task reg_reset();
    bit [31:0] value;
    bit [31:0] expected[bit [15:0]];
    env.reset();
    env.sw[0].wait_init(env.init_cycles[0]);
    if (env.init_cycles[0] > 320)
      tb_report::fail($sformatf("INIT_DONE after %0d cycles", env.init_cycles[0]));
    expected[REG_ID] = ID_VALUE;
    expected[REG_BUILD] = {31'd0, cfg.ai_build};
    expected[REG_STATUS] = STATUS_INIT_DONE | STATUS_IDLE;
    expected[REG_CONTROL] = 0;
    expected[REG_WATCHDOG_LIMIT] = 32'h0010_0000;
    expected[REG_DRAIN_QUIET] = 4096;
    expected[REG_RETRY_HOLDOFF] = 64;
    expected[REG_COMM_ID] = 0;
    expected[REG_COMM_STATUS] = 0;
    for (bit [15:0] a = REG_STAGE_NRANKS; a <= 16'h0060; a += 4) expected[a] = 0;
    expected[REG_CNT_SEL] = 0;
    expected[tb_tests_errors::REG_FREE_COUNT] = 32'h0040_0100;
    expected[tb_tests_errors::REG_HOST_ERR_STATUS] = 0;
    expected[tb_tests_errors::REG_HOST_ERR_ADDR_LO] = 0;
    expected[tb_tests_errors::REG_HOST_ERR_ADDR_HI] = 0;
    expected[tb_tests_errors::REG_HOST_ERR_COUNT] = 0;
    expected[tb_tests_errors::REG_CPL_DROP_COUNT] = 0;
    for (int r = 0; r < N_RINGS; r++) begin
      for (bit [15:0] o = 0; o <= 16'h1C; o += 4) expected[REG_SQ_BASE+16'(r)*RING_STRIDE+o] = 0;
      for (bit [15:0] o = 0; o <= 16'h1C; o += 4) expected[REG_CQ_BASE+16'(r)*RING_STRIDE+o] = 0;
    end
    foreach (expected[a]) begin
      env.sw[0].reg_read(a, value);
      if (value != expected[a])
        tb_report::fail($sformatf(
                        "register %04h reads %08h after reset, expected %08h", a, value, expected[a]
                        ));
    end

    // unmapped addresses answer DECERR, read 0 and ignore writes
    begin
      bit [15:0] unmapped[$] = '{
          16'h001C,
          16'h0064,
          16'h0088,
          16'h0FFC,
          16'h1200,
          16'h2200,
          16'h3000,
          16'h8000,
          16'hFFFC
      };
      foreach (unmapped[i]) begin
        env.axil[0].expect_resp = tb_host_mem::AXI_RESP_DECERR;
        env.sw[0].reg_write(unmapped[i], 32'hFFFF_FFFF);
        env.sw[0].reg_read(unmapped[i], value);
        env.axil[0].expect_resp = tb_host_mem::AXI_RESP_OKAY;
        if (value != 0) tb_report::fail($sformatf("unmapped %04h reads %08h", unmapped[i], value));
      end
    end

    // read back of writable fields
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, 32'h0000_1234);
    env.sw[0].reg_read(REG_WATCHDOG_LIMIT, value);
    if (value != 32'h1234) tb_report::fail($sformatf("WATCHDOG_LIMIT reads %08h", value));
    env.sw[0].reg_write(REG_RETRY_HOLDOFF, 32'hFFFF_0033);
    env.sw[0].reg_read(REG_RETRY_HOLDOFF, value);
    if (value[15:0] != 16'h0033) tb_report::fail($sformatf("RETRY_HOLDOFF reads %08h", value));
    env.sw[0].reg_write(REG_SQ_BASE + 16'h20 * 3 + SQ_WEIGHT, 32'h0000_0005);
    env.sw[0].reg_read(REG_SQ_BASE + 16'h20 * 3 + SQ_WEIGHT, value);
    if (value != 5) tb_report::fail($sformatf("ring 3 weight reads %08h", value));
  endtask

  // an access in the first cycle after each reset
  task first_access();
    bit [31:0] value;
    env.reset(12);
    fork
      env.axil[0].write(REG_WATCHDOG_LIMIT, 32'h00AB_CDEF, 1'b1);
      if (env.n > 1) env.axil[1].write(REG_DRAIN_QUIET, 32'h0000_0777, 1'b1);
    join
    tb_report::note($sformatf(
                    "first-cycle write accepted after %0d cycles", env.axil[0].accept_cycles));
    env.sw[0].reg_read(REG_WATCHDOG_LIMIT, value);
    if (value != 32'h00AB_CDEF) tb_report::fail($sformatf("first-cycle write lost: %08h", value));
    if (env.n > 1) begin
      env.sw[1].reg_read(REG_DRAIN_QUIET, value);
      if (value != 32'h777)
        tb_report::fail($sformatf("first-cycle write lost on engine 1: %08h", value));
    end

    env.reset(5);
    env.axil[0].read(REG_WATCHDOG_LIMIT, value, 1'b1);
    if (value != 32'h0010_0000)
      tb_report::fail($sformatf("first-cycle read after reset %08h, expected the reset value", value
                      ));

    env.reset(3);
    env.axil[0].read(REG_ID, value, 1'b1);
    if (value != ID_VALUE) tb_report::fail($sformatf("first-cycle ID read %08h", value));

    // and traffic right after
    env.bring_up();
    begin
      tb_comm_cfg cc = env.make_comm(1, env.n > 1 ? 2 : 1);
      env.create_comm(cc);
      env.allreduce(cc, 256);
    end
  endtask

  task p2_lengths(int lengths[$]);
    tb_comm_cfg cc;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    foreach (lengths[i]) env.allreduce(cc, lengths[i]);
  endtask

  task p2_chunk_sizes();
    standard_start();
    for (int code = 0; code <= 4; code++) begin
      tb_comm_cfg cc = env.make_comm(2 + code, 2);
      cc.chunk_code = code;
      cc.window = 4;
      env.create_comm(cc);
      env.allreduce(cc, (1024 << code) * 2 + (1024 << code) / 2 + 36);
      env.allreduce(cc, (1024 << code));
    end
  endtask

  task p2_unaligned();
    tb_comm_cfg cc;
    standard_start();
    cc = env.make_comm(1, 2);
    cc.chunk_code = 1;
    env.create_comm(cc);
    repeat (8) begin
      int length = 4 * $urandom_range(1, 2500);
      env.allreduce(cc, length, 200000, DT_FP32, OP_SUM, 1'b0, $urandom_range(1, 127),
                    $urandom_range(1, 127));
    end
    env.allreduce(cc, 4096, 200000, DT_FP32, OP_SUM, 1'b0, 0, 77);
    env.allreduce(cc, 4096, 200000, DT_FP32, OP_SUM, 1'b0, 77, 0);
  endtask

  task p2_in_place();
    tb_comm_cfg cc;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    env.allreduce(cc, 256, 200000, DT_FP32, OP_SUM, 1'b0, 0, 0, 1'b1);
    env.allreduce(cc, 9000, 200000, DT_FP32, OP_SUM, 1'b0, 0, 0, 1'b1);
    env.allreduce(cc, 3000, 200000, DT_FP32, OP_SUM, 1'b0, 5, 0, 1'b1);
  endtask

  task p1();
    tb_comm_cfg cc;
    tb_coll coll;
    standard_start();
    cc = env.make_comm(3, 1);
    env.create_comm(cc);
    env.allreduce(cc, 128);
    env.allreduce(cc, 4100);
    env.allreduce(cc, 20000, 200000, DT_FP32, OP_SUM, 1'b0, 3, 9);
    env.allreduce(cc, 2048, 200000, DT_FP32, OP_MAX, 1'b0, 0, 0, 1'b1);
    env.start_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0, 1'b0, 0, 0, 1'b0, 0, coll);
    env.wait_expects(coll.expects, 20000);
  endtask

  task barrier();
    tb_comm_cfg cc;
    tb_coll coll;
    standard_start();
    cc = env.make_comm(1, env.n);
    env.create_comm(cc);
    repeat (3) begin
      env.start_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0, 1'b0, 0, 0, 1'b0, 0, coll);
      env.wait_expects(coll.expects, 50000);
    end
    // a barrier ignores the datatype, operation and length it is given
    env.start_coll(cc, OPC_BARRIER, dtype_e'(4'hF), redop_e'(4'hF), 0, 1'b0, 0, 0, 1'b0, 0, coll);
    env.wait_expects(coll.expects, 50000);
    env.allreduce(cc, 512);
  endtask

  // Linked communicators share one ring per rank, in one order; NOPs and errors go on others.
  task multi_comm();
    tb_comm_cfg comms[$];
    tb_coll coll;
    env.reset();
    env.bring_up(4, 6, 8);
    for (int e = 0; e < 2; e++) begin
      env.sw[e].cq_setup(1, 5);
      env.sw[e].cq_setup(2, 4, 4, 200);
    end
    for (int i = 0; i < 3; i++) begin
      tb_comm_cfg cc = env.make_comm(10 + i, 2, i % 2);
      cc.ring = 1;
      cc.cq = i % 2;
      cc.chunk_code = i;
      cc.window = 4 + 2 * i;
      env.create_comm(cc);
      comms.push_back(cc);
    end
    fork
      begin
        for (int k = 0; k < 5; k++) begin
          foreach (comms[i]) begin
            env.start_coll(comms[i], OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * $urandom_range(1, 3000),
                           1'b0, $urandom_range(0, 3), 0, 1'b0, 0, coll);
          end
        end
      end
      begin
        for (int k = 0; k < 12; k++) begin
          for (int e = 0; e < 2; e++) begin
            tb_expect ex;
            erm_cmd_t cmd = env.sw[e].make_cmd(k % 3 == 0 ? opcode_e'(8'h55) : OPC_NOP, 0, 2);
            env.sw[e].post(k % 2 == 0 ? 0 : 2, cmd, ex);
          end
        end
      end
    join
    env.wait_all(400000);
  endtask

  // A full queue holds its completions, and other queues go on.
  task cq_full();
    tb_comm_cfg held;
    tb_comm_cfg free_flowing;
    tb_coll coll;
    tb_expect others[$];
    bit [31:0] tail;
    standard_start();
    for (int e = 0; e < 2; e++) begin
      env.sw[e].cq_setup(1, 2);
      env.sw[e].cq_paused[1] = 1'b1;
    end
    held = env.make_comm(20, 2);
    held.cq = 1;
    free_flowing = env.make_comm(21, 2);
    env.create_comm(free_flowing);
    for (int e = 0; e < 2; e++) env.sw[e].cq_paused[1] = 1'b0;
    env.create_comm(held);
    for (int e = 0; e < 2; e++) env.sw[e].cq_paused[1] = 1'b1;
    repeat (7) env.start_coll(held, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256, 1'b0, 0, 0, 1'b0, 0, coll);
    repeat (3) begin
      env.start_coll(free_flowing, OPC_ALLREDUCE, DT_FP32, OP_SUM, 256, 1'b0, 0, 0, 1'b0, 0, coll);
      foreach (coll.expects[i]) others.push_back(coll.expects[i]);
    end
    env.wait_expects(others, 100000);
    repeat (2000) @(posedge env.ctl.clk);
    // three entries wait behind the head, and the slot behind them is not overwritten
    for (int e = 0; e < 2; e++) begin
      int head = env.sw[e].cq_head[1];
      env.sw[e].reg_read(REG_CQ_BASE + 16'h20 + CQ_TAIL, tail);
      if (int'(tail[15:0]) != ((head + 3) & 3))
        tb_report::fail($sformatf(
                        "engine %0d full queue tail %0d with head %0d", e, tail[15:0], head));
      for (int i = 0; i < 4; i++) begin
        erm_cpl_t entry = env.mem[e].read_span(env.sw[e].cq_base[1] + longint'(16 * i)) [127:0];
        if (!entry.phase)
          tb_report::fail($sformatf("engine %0d full queue slot %0d phase 0", e, i));
      end
      env.sw[e].cq_paused[1] = 1'b0;
    end
    env.wait_all(200000);
  endtask

  task backpressure();
    tb_comm_cfg cc;
    if (cfg.stall == 0) cfg.stall = 30;
    standard_start();
    cc = env.make_comm(1, 2);
    cc.chunk_code = 1;
    env.create_comm(cc);
    env.allreduce(cc, 128, 400000);
    env.allreduce(cc, 24 * 1024 + 36, 400000, DT_FP32, OP_SUM, 1'b0, 13, 101);
    env.allreduce(cc, 3000, 400000, DT_FP32, OP_SUM, 1'b0, 0, 0, 1'b1);
  endtask

  task reset_mid_traffic();
    tb_comm_cfg cc;
    tb_coll coll;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 48 * 1024, 1'b0, 0, 0, 1'b0, 0, coll);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4096, 1'b0, 0, 0, 1'b0, 0, coll);
    repeat ($urandom_range(600, 3000)) @(posedge env.ctl.clk);
    tb_report::note("reset in mid-traffic");
    env.reset($urandom_range(1, 20));
    env.bring_up();
    env.create_comm(cc);
    env.allreduce(cc, 48 * 1024 + 4);
    env.allreduce(cc, 128);
  endtask

  // commands that complete at once
  task errors();
    tb_comm_cfg cc;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    for (int e = 0; e < 2; e++) begin
      erm_cmd_t cmd;
      tb_expect ex;
      cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, 1, 0);
      cmd.dtype = cfg.ai_build ? DT_INT32 : DT_FP16;
      cmd.length = 64;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, 1, 0);
      cmd.dtype = DT_FP32;
      cmd.op = OP_BAND;
      cmd.length = 64;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, 1, 0);
      cmd.dtype = DT_FP32;
      cmd.length = 6;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, 1, 0);
      cmd.dtype = DT_FP32;
      cmd.length = 0;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, 900, 0);
      cmd.dtype = DT_FP32;
      cmd.length = 64;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_BARRIER, 901, 0);
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(opcode_e'(8'h7E), 1, 0);
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_NOP, 1, 0);
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_COMMIT, 1, 0);
      cmd.new_gen = 9;
      env.sw[e].post(0, cmd, ex);
      cmd = env.sw[e].make_cmd(OPC_COMMIT, 902, 0);
      env.sw[e].post(0, cmd, ex);
    end
    env.wait_all(20000);
    // nothing above took a sequence number
    env.allreduce(cc, 128);
  endtask

  // count 4 and timer 1,000: ten entries give events after the 4th and 8th and 1,000 cycles
  // after the 9th; count 0 counts as 1; a queue with its interrupt disabled never pulses
  task irq_moderation();
    tb_expect entries[$];
    longint unsigned written;
    longint unsigned delay;
    standard_start();
    env.sw[0].cq_setup(1, 5, 4, 1000);
    env.sw[0].cq_setup(2, 5, 0, 0);
    env.sw[0].cq_setup(3, 5, 1, 0, 1'b0);
    for (int i = 0; i < 10; i++) begin
      tb_expect ex;
      env.sw[0].post(0, env.sw[0].make_cmd(OPC_NOP, 0, 1), ex);
      entries.push_back(ex);
    end
    for (int i = 0; i < 5; i++) begin
      tb_expect ex;
      env.sw[0].post(0, env.sw[0].make_cmd(OPC_NOP, 0, 2), ex);
      env.sw[0].post(0, env.sw[0].make_cmd(OPC_NOP, 0, 3), ex);
    end
    env.wait_all(20000);
    repeat (3000) @(posedge env.ctl.clk);
    if (env.sw[0].irq_count[1] != 3)
      tb_report::fail($sformatf("queue 1: %0d interrupts, expected 3", env.sw[0].irq_count[1]));
    if (env.sw[0].irq_count[2] != 5)
      tb_report::fail($sformatf("queue 2: %0d interrupts, expected 5", env.sw[0].irq_count[2]));
    if (env.sw[0].irq_count[3] != 0)
      tb_report::fail(
          $sformatf("queue 3: %0d interrupts with its interrupt disabled", env.sw[0].irq_count[3]));
    if (env.sw[0].irq_count[1] == 3 && env.mem[0].cpl_write_cycle.exists(entries[8].tag)) begin
      written = env.mem[0].cpl_write_cycle[entries[8].tag];
      delay   = env.sw[0].irq_cycles[1][2] - written;
      if (delay < 1000 || delay > 1000 + 2 * cfg.write_latency + 64)
        tb_report::fail($sformatf("timer interrupt %0d cycles after the 9th entry's write", delay));
    end
  endtask

  // no command is taken while quiesced, and the doorbell is kept
  task quiesce();
    tb_comm_cfg cc;
    tb_coll coll;
    bit [31:0] value;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    for (int e = 0; e < 2; e++) env.sw[e].reg_write(REG_CONTROL, 32'h1);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2048, 1'b0, 0, 0, 1'b0, 0, coll);
    repeat (3000) @(posedge env.ctl.clk);
    for (int e = 0; e < 2; e++) begin
      env.sw[e].reg_read(REG_STATUS, value);
      if ((value & STATUS_QUIESCED) == 0 || value[14:8] != 0)
        tb_report::fail($sformatf("engine %0d quiesced STATUS %08h", e, value));
      env.sw[e].reg_read(REG_SQ_BASE + SQ_HEAD, value);
      if (value[15:0] != 16'(env.sw[e].ring_tail[0] - 1))
        tb_report::fail($sformatf(
                        "engine %0d took a command while quiesced: head %0d", e, value[15:0]));
      if (coll.expects[e].done)
        tb_report::fail($sformatf("engine %0d completed while quiesced", e));
    end
    for (int e = 0; e < 2; e++) env.sw[e].reg_write(REG_CONTROL, 32'h0);
    env.wait_all(100000);
    env.sw[0].reg_read(REG_STATUS, value);
    if ((value & STATUS_QUIESCED) != 0)
      tb_report::fail($sformatf("STATUS %08h after quiesce", value));
  endtask

  // malformed packets are dropped and counted, and traffic goes on
  task malformed();
    tb_comm_cfg cc;
    bit [31:0] before_count;
    bit [31:0] after_count;
    tb_packet pkt;
    erm_hdr_t hdr;
    standard_start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    env.allreduce(cc, 512);
    env.sw[1].read_counter(0, CNT_MALFORMED, before_count);
    hdr = '0;
    hdr.comm = 1;
    hdr.gen = gen_t'(cc.gen);
    hdr.seq = 1000;
    hdr.step = 1;
    hdr.dtype = DT_FP32;
    hdr.src_rank = 0;

    // unknown type
    pkt = new();
    pkt.src = 0;
    hdr.pkt_type = pkt_type_e'(8'h07);
    pkt.set_header(hdr);
    env.transport.inject(pkt, 1, 10);

    // header beat tkeep not all ones
    pkt = new();
    pkt.src = 0;
    hdr.pkt_type = PKT_DATA;
    hdr.payload_bytes = 0;
    pkt.set_header(hdr);
    pkt.keep[0] = keep_low(64);
    env.transport.inject(pkt, 1, 20);

    // tlast before the payload ends
    pkt = new();
    pkt.src = 0;
    hdr.payload_bytes = 256;
    hdr.chunk = 1;
    pkt.set_header(hdr);
    pkt.add_payload('1, LINE_BYTES);
    env.transport.inject(pkt, 1, 30);

    // payload over 16 KiB
    pkt = new();
    pkt.src = 0;
    hdr.payload_bytes = 16384 + 128;
    hdr.chunk = 2;
    pkt.set_header(hdr);
    for (int i = 0; i < 129; i++) pkt.add_payload('0, LINE_BYTES);
    env.transport.inject(pkt, 1, 40);

    // a retry with payload
    pkt = new();
    pkt.src = 0;
    hdr.pkt_type = PKT_RETRY;
    hdr.payload_bytes = 128;
    pkt.set_header(hdr);
    pkt.add_payload('0, LINE_BYTES);
    env.transport.inject(pkt, 1, 50);

    repeat (cfg.transport_latency + 2000) @(posedge env.ctl.clk);
    env.sw[1].read_counter(0, CNT_MALFORMED, after_count);
    if (after_count - before_count != 5)
      tb_report::fail($sformatf("MALFORMED rose by %0d, expected 5", after_count - before_count));
    env.allreduce(cc, 4096);
  endtask

  task pn(int nranks);
    tb_comm_cfg cc;
    if (env.n < nranks) begin
      tb_report::fail($sformatf("test needs +engines=%0d", nranks));
      return;
    end
    standard_start();
    cc = env.make_comm(1, nranks);
    env.create_comm(cc);
    env.allreduce(cc, 128);
    env.allreduce(cc, 1000);
    env.allreduce(cc, 3 * 1024 + 100);
    cc = env.make_comm(2, nranks, 1);
    cc.chunk_code = 2;
    cc.window = 4;
    env.create_comm(cc);
    env.allreduce(cc, 5 * 4096 + 12, 400000, DT_FP32, OP_SUM, 1'b0, 7, 3);
  endtask

  task dtypes();
    tb_comm_cfg cc;
    tb_coll coll;
    int nranks = env.n >= 3 ? 3 : 2;
    standard_start();
    cc = env.make_comm(1, nranks);
    env.create_comm(cc);
    for (int dtype = 0; dtype < 8; dtype++) begin
      for (int op = 0; op <= 10; op++) begin
        bit supported = build_supports(dtype_e'(dtype), redop_e'(op));
        for (int variant = 0; variant < (dtype <= 3 && supported ? 4 : 1); variant++) begin
          env.start_coll(cc, OPC_ALLREDUCE, dtype_e'(dtype), redop_e'(op), 1024 + 64, variant[0], 0,
                         0, 1'b0, variant[1] ? 2 : 0, coll);
        end
        if (env.sb.outstanding() > 40) env.wait_all(400000);
      end
    end
    env.wait_all(400000);
  endtask

  task hd();
    int sizes[3] = '{4, 5, 8};
    if (env.n < 8) begin
      tb_report::fail("test needs +engines=8");
      return;
    end
    standard_start();
    foreach (sizes[i]) begin
      tb_comm_cfg cc = env.make_comm(1 + i, sizes[i]);
      cc.hd_threshold = 0;
      cc.window = 8;
      env.create_comm(cc);
      env.allreduce(cc, 1024 * 8, 400000);
      env.allreduce(cc, 1024 * 9 + 100, 400000, DT_FP32, OP_SUM, 1'b0, 3, 0);
      env.allreduce(cc, 1024 * 17, 400000);
    end
  endtask

  // one rank posts thousands of cycles after the other: retry with quota 0, the pool otherwise
  task early_arrival();
    bit [31:0] value;
    int quotas[2] = '{0, 16};
    standard_start();
    foreach (quotas[i]) begin
      tb_comm_cfg cc = env.make_comm(30 + i, 2);
      tb_coll coll;
      cc.quota = quotas[i];
      env.create_comm(cc);
      start_staggered(cc, 4096 + 128, 3000, coll);
      env.wait_expects(coll.expects, 200000);
      if (quotas[i] == 0) begin
        env.sw[1].read_counter(cc.comm, CNT_RETRY_SENT, value);
        if (value == 0) tb_report::fail("late rank sent no retry with quota 0");
        env.sw[0].read_counter(cc.comm, CNT_RETRY_RCVD, value);
        if (value == 0) tb_report::fail("early rank received no retry with quota 0");
      end else begin
        env.sw[1].read_counter(cc.comm, CNT_POOL_ADMIT, value);
        if (value == 0) tb_report::fail("late rank admitted nothing to the pool");
      end
    end
  endtask

  // rank 0 posts, rank 1 posts delay cycles later
  task start_staggered(tb_comm_cfg cc, int length, int unsigned delay, output tb_coll coll);
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    env.post_member(cc, coll, 0);
    repeat (delay) @(posedge env.ctl.clk);
    env.post_member(cc, coll, 1);
  endtask

  task commit_wrap();
    tb_comm_cfg cc;
    tb_expect ex;
    tb_expect list[$];
    bit [31:0] stale_before;
    bit [31:0] stale_after;
    bit [31:0] seq_before;
    bit [31:0] seq_after;
    int gen = 250;
    standard_start();
    cc = env.make_comm(40, 2);
    cc.gen = gen;
    env.create_comm(cc);
    for (int round = 0; round < 5; round++) begin
      tb_coll coll;
      env.allreduce(cc, 2048 + 64 * round);
      env.start_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0, 1'b0, 0, 0, 1'b0, 0, coll);
      env.wait_expects(coll.expects, 50000);

      // a commit to the same generation is refused on every rank
      list.delete();
      for (int e = 0; e < 2; e++) begin
        bit refused;
        env.sw[e].shadow(cc, e, refused);
        env.sw[e].commit(0, cc.comm, 0, gen, ex);
        list.push_back(ex);
      end
      env.wait_expects(list, 20000);

      // the next generation, wrapping past 255
      gen = (gen + 3 + round) % 256;
      list.delete();
      for (int e = 0; e < 2; e++) begin
        env.sw[e].commit(0, cc.comm, 0, gen, ex);
        list.push_back(ex);
      end
      env.wait_expects(list, 20000);

      // a commit without a new shadow
      list.delete();
      for (int e = 0; e < 2; e++) begin
        env.sw[e].commit(0, cc.comm, 0, (gen + 1) % 256, ex);
        list.push_back(ex);
      end
      env.wait_expects(list, 20000);
    end

    // packets of an older generation and of a finished sequence are dropped and counted
    env.sw[1].read_counter(cc.comm, CNT_STALE_DROP, stale_before);
    env.sw[1].read_counter(cc.comm, CNT_SEQ_DROP, seq_before);
    env.sb.allow_unknown_packets = 1'b1;
    inject_data(0, 1, cc.comm, (gen + 256 - 3) % 256, 0, 1, 0, 512);
    inject_data(0, 1, cc.comm, (gen + 256 - 1) % 256, 1, 1, 0, 128);
    env.allreduce(cc, 1024);
    inject_data(0, 1, cc.comm, gen, 0, 1, 0, 1024);
    repeat (2000) @(posedge env.ctl.clk);
    env.allreduce(cc, 1024);
    env.sw[1].read_counter(cc.comm, CNT_STALE_DROP, stale_after);
    env.sw[1].read_counter(cc.comm, CNT_SEQ_DROP, seq_after);
    if (stale_after - stale_before != 2)
      tb_report::fail($sformatf("STALE_DROP rose by %0d, expected 2", stale_after - stale_before));
    if (seq_after - seq_before != 1)
      tb_report::fail($sformatf("SEQ_DROP rose by %0d, expected 1", seq_after - seq_before));
  endtask

  // a made-up data packet from one engine to another, payload all ones
  task inject_data(int src, int dst, int comm, int gen, int seq, int step, int chunk, int bytes);
    tb_packet pkt = new();
    erm_hdr_t hdr = '0;
    hdr.pkt_type = PKT_DATA;
    hdr.comm = comm_id_t'(comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    hdr.step = step_t'(step);
    hdr.chunk = chunk_t'(chunk);
    hdr.dtype = DT_FP32;
    hdr.op = OP_SUM;
    hdr.src_rank = rank_t'(src);
    hdr.payload_bytes = 32'(bytes);
    pkt.src = src;
    pkt.set_header(hdr);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES)
      pkt.add_payload('1, (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    env.transport.inject(pkt, dst, cfg.transport_latency);
  endtask

  task destroy_in_flight();
    tb_comm_cfg cc;
    tb_coll coll;
    longint unsigned destroy_cycle;
    int unsigned bound;
    standard_start();
    for (int e = 0; e < 2; e++) env.sw[e].reg_write(REG_WATCHDOG_LIMIT, 32'd30000);
    cc = env.make_comm(50, 2);
    cc.chunk_code = 2;
    env.create_comm(cc);
    env.sb.allow_unknown_packets = 1'b1;
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 64 * 1024);
    env.post_member(cc, coll, 0);
    coll.expects[0].allowed = '{ST_ABORT_DESTROY};
    repeat (1200) @(posedge env.ctl.clk);
    destroy_cycle = tb_cycle;
    env.sw[0].destroy(cc.comm);
    repeat (1300) @(posedge env.ctl.clk);
    env.post_member(cc, coll, 1);
    coll.expects[1].allowed = '{ST_PEER_ABORT, ST_ABORT_WATCHDOG};
    env.wait_all(200000);
    bound = 512 + cfg.read_latency + cfg.read_jitter + 4 * cfg.write_latency + 200;
    if (coll.expects[0].done && coll.expects[0].done_cycle - destroy_cycle > bound)
      tb_report::fail($sformatf(
                      "destroy took %0d cycles to its completion, bound %0d",
                      coll.expects[0].done_cycle - destroy_cycle,
                      bound
                      ));
    for (int e = 0; e < 2; e++) env.check_idle(e);

    // afterwards: a fresh communicator and a collective that needs every page
    env.sw[1].destroy(cc.comm);
    cc.chunk_code = 4;
    cc.window = 16;
    env.create_comm(cc);
    env.allreduce(cc, 16 * 16 * 1024, 400000);
  endtask

  task watchdog_abort();
    tb_comm_cfg cc;
    tb_coll coll;
    int unsigned limit = 3000;
    longint unsigned elapsed;
    standard_start();
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, limit);
    cc = env.make_comm(60, 2);
    env.create_comm(cc);
    env.sb.allow_unknown_packets = 1'b1;
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 2048);
    env.post_member(cc, coll, 0);
    coll.expects[0].allowed = '{ST_ABORT_WATCHDOG};
    env.wait_expects('{coll.expects[0]}, 50000);
    elapsed = coll.expects[0].done_cycle - coll.expects[0].post_cycle;
    if (elapsed < limit || elapsed > limit + 256 + 2 * cfg.read_latency + 2000)
      tb_report::fail($sformatf(
                      "watchdog abort %0d cycles after the post, limit %0d", elapsed, limit));

    // the silent rank posts later and learns of the abort
    env.post_member(cc, coll, 1);
    coll.expects[1].allowed = '{ST_PEER_ABORT};
    env.wait_all(50000);
    env.allreduce(cc, 1024);
    for (int e = 0; e < 2; e++) env.check_idle(e);
  endtask

  task inflight64();
    tb_comm_cfg cc;
    tb_coll coll;
    standard_start(1, 7, 8);
    cc = env.make_comm(70, 2);
    env.create_comm(cc);
    repeat (64) env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 128, 1'b0, 0, 0, 1'b0, 0, coll);
    env.wait_all(400000);
  endtask

  // one engine among model ranks: +ranks=P +rank=R
  task peer();
    tb_comm_cfg cc;
    tb_coll coll;
    int nranks = plusarg_int("ranks", 4096);
    int rank = plusarg_int("rank", 5);
    int length = plusarg_int("length", 2048);
    standard_start();
    cc = new();
    cc.comm = 80;
    cc.nranks = nranks;
    cc.peer_rank = rank;
    cc.engines.push_back(0);
    env.sb.check_packets = 1'b0;
    env.create_comm(cc);
    env.start_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, 0, 0, 1'b0, 0, coll);
    env.peer.setup(coll.model, rank, 0);
    env.wait_all(400000);
    if (env.peer.missing_sends() != 0)
      tb_report::fail($sformatf("%0d sends of rank %0d never seen", env.peer.missing_sends(), rank
                      ));
  endtask
endclass
