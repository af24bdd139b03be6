// Ring heads that wait for admission

class tb_tests_ports;
  tb_env env;
  tb_cfg cfg;
  tb_tests_errors errors;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    errors   = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "ring_head_pages",
        "ring_head_pages_six",
        "ring_head_nops",
        "ring_head_three_rings"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_ports tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "ring_head_pages": ring_head_pages(3);
      "ring_head_pages_six": ring_head_pages(6);
      "ring_head_nops": ring_head_nops();
      "ring_head_three_rings": ring_head_three_rings();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  // commands into a ring without a doorbell

  // One command into the ring's next slot, told to the model, with its expected completion
  function tb_expect ring_cmd(int e, int ring, erm_cmd_t cmd);
    int mask = (1 << env.sw[e].ring_log2[ring]) - 1;
    bit [127:0] cpl_bits;
    erm_cpl_t cpl;
    int flags;
    tb_expect ex = new();
    if (((env.sw[e].ring_tail[ring] + 1) & mask) == env.sw[e].ring_head[ring])
      tb_report::fail($sformatf("testbench: ring %0d of engine %0d is full", ring, e));
    env.mem[e].write_span(
        env.sw[e].ring_base[ring] + longint'(env.sw[e].ring_tail[ring]) * CMD_BYTES, {512'd0, cmd},
        CMD_BYTES);
    flags = erm_dpi_command(env.sw[e].model, cmd, cpl_bits);
    cpl = cpl_bits;
    ex.engine = e;
    ex.tag = cmd.user_tag;
    ex.ring = ring;
    ex.cq = int'(cmd.cq);
    ex.sq_head = (env.sw[e].ring_tail[ring] + 1) & mask;
    ex.allowed.push_back(cpl.status);
    ex.seq = int'(cpl.seq);
    ex.gen = int'(cpl.gen);
    ex.gen_known = (flags & CMD_GEN_KNOWN) != 0;
    ex.rank = -1;
    env.sb.add_expect(ex);
    if (tb_cov::current != null) tb_cov::current.posted(e, cmd, ex);
    env.sw[e].ring_tail[ring] = (env.sw[e].ring_tail[ring] + 1) & mask;
    return ex;
  endfunction

  // A collective of a communicator that engine 0 alone belongs to, with its result checked
  function void ring_coll(tb_comm_cfg cc, tb_coll coll);
    tb_expect ex = ring_cmd(coll.engines[0], cc.ring, coll.cmds[0]);
    ex.rank = 0;
    coll.expects[0] = ex;
    coll.gen = ex.gen;
    coll.seq = ex.seq;
    erm_dpi_coll_set_key(coll.model, cc.comm, ex.gen, ex.seq);
    if (ex.allowed[0] == ST_OK) begin
      env.sb.add_coll(coll);
      ex.coll = coll;
    end
    coll.posted++;
  endfunction

  task doorbell(int e, int ring);
    env.sw[e].reg_write(REG_SQ_BASE + 16'(ring) * RING_STRIDE + SQ_TAIL,
                        32'(env.sw[e].ring_tail[ring]));
  endtask

  // Wait for every completion of the list; stop at the first stretch of stall_limit cycles
  // without a new one, because a ring that lost a command never ends.
  task wait_progress(tb_expect list[$], int unsigned stall_limit, string label);
    longint unsigned last_change = tb_cycle;
    int done_before = 0;
    forever begin
      int done_now = 0;
      foreach (list[i]) if (list[i].done) done_now++;
      if (done_now == list.size()) return;
      if (done_now != done_before) begin
        done_before = done_now;
        last_change = tb_cycle;
      end
      if (tb_cycle - last_change > stall_limit) begin
        tb_report::fail($sformatf(
                        "%s: %0d of %0d completions, none for %0d cycles",
                        label,
                        done_now,
                        list.size(),
                        stall_limit
                        ));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  task read_ring_head(int e, int ring, output int head);
    bit [31:0] value;
    env.sw[e].reg_read(REG_SQ_BASE + 16'(ring) * RING_STRIDE + SQ_HEAD, value);
    head = int'(value[15:0]);
  endtask

  // Every command of the list completed, and SQ_HEAD of the ring is at its tail
  task check_ring(int e, int ring, tb_expect list[$], string label);
    int head;
    int missing = 0;
    foreach (list[i]) if (!list[i].done) missing++;
    read_ring_head(e, ring, head);
    $display("RING %s: ring %0d SQ_HEAD %0d, tail %0d, %0d of %0d commands without a completion",
             label, ring, head, env.sw[e].ring_tail[ring], missing, list.size());
    if (head != env.sw[e].ring_tail[ring])
      tb_report::fail(
          $sformatf(
          "%s: ring %0d SQ_HEAD %0d, expected %0d", label, ring, head, env.sw[e].ring_tail[ring]));
    if (missing != 0)
      tb_report::fail($sformatf(
                      "%s: %0d commands of ring %0d have no completion", label, missing, ring));
  endtask

  // ring_head_pages, ring_head_pages_six

  int most_live;
  int head_waits;

  // STATUS and SQ_HEAD every 100 cycles until the list is done: the live count, and how
  // often the head stood at a collective while two others held every page
  task watch_head(int ring, tb_expect list[$]);
    int base = list[0].sq_head - 1;
    most_live  = 0;
    head_waits = 0;
    forever begin
      bit [31:0] status;
      int head;
      int pending = 0;
      foreach (list[i]) if (!list[i].done) pending++;
      if (pending == 0 || tb_report::errors != 0) return;
      env.sw[0].reg_read(REG_STATUS, status);
      read_ring_head(0, ring, head);
      if (int'(status[14:8]) > most_live) most_live = int'(status[14:8]);
      if (int'(status[14:8]) == 2 && head - base >= 2 && head - base < list.size()) head_waits++;
      idle(100);
    end
  endtask

  // A p = 1 communicator with 16 KiB chunks and W = 8 reserves 128 pages for a 128 KiB
  // allreduce, so of three behind one doorbell the third waits at the ring head until the
  // first has freed its pages, and of six each later one waits in turn. Every command
  // completes once, with its sequence number in ring order and the source as its result.
  task ring_head_pages(int count);
    tb_comm_cfg cc;
    tb_coll colls[$];
    tb_expect list[$];
    string label = $sformatf("%0d collectives of 128 KiB", count);
    errors.start(1, 6, 8);
    cc = env.make_comm(20, 1);
    cc.chunk_code = CHUNK_16K;
    cc.window = 8;
    env.create_comm(cc);
    for (int i = 0; i < count; i++) begin
      tb_coll coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, 128 * 1024);
      if (erm_dpi_coll_pages(coll.model, 0) != 128)
        tb_report::fail(
            $sformatf(
            "testbench: %0d pages reserved, expected 128", erm_dpi_coll_pages(coll.model, 0)));
      ring_coll(cc, coll);
      colls.push_back(coll);
      list.push_back(coll.expects[0]);
    end
    doorbell(0, cc.ring);
    fork
      wait_progress(list, 20000, label);
      watch_head(cc.ring, list);
    join
    check_ring(0, cc.ring, list, label);
    $display(
        "RING %s: at most %0d live, the head seen waiting behind two live collectives %0d times",
        label, most_live, head_waits);
    if (most_live != 2 || head_waits == 0)
      tb_report::fail($sformatf("%s: the case was missed", label));
    foreach (colls[i]) begin
      if (colls[i].expects[0].done)
        $display("RING seq %0d completed at %0d", colls[i].seq, colls[i].expects[0].done_cycle);
    end
    if (tb_report::errors != 0) return;
    errors.finish_all(100000);
  endtask

  // ring_head_nops

  // Two rings of 30 NOPs each, one doorbell each. The rings take turns, so the head of one
  // waits while the other's is taken, and host reads come back in order after 20 to 60
  // cycles (list line). Every NOP completes once, with the ring slot that follows it.
  task ring_head_nops();
    tb_expect lists[2][$];
    errors.start(2, 6, 8);
    if (!cfg.in_order || cfg.read_latency != 20 || cfg.read_jitter != 40)
      tb_report::fail("test needs +read_latency=20 +read_jitter=40 +in_order=1");
    for (int round = 0; round < 2; round++) begin
      for (int ring = 0; ring < 2; ring++) begin
        lists[ring].delete();
        for (int i = 0; i < 30; i++)
        lists[ring].push_back(ring_cmd(0, ring, env.sw[0].make_cmd(OPC_NOP, 0, 0)));
      end
      fork
        doorbell(0, 0);
        doorbell(0, 1);
      join
      wait_progress({lists[0], lists[1]}, 5000, $sformatf("NOPs, round %0d", round));
      for (int ring = 0; ring < 2; ring++)
      check_ring(0, ring, lists[ring], $sformatf("NOPs, round %0d", round));
      if (tb_report::errors != 0) return;
    end
    errors.finish_all(20000);
  endtask

  // ring_head_three_rings

  // Three rings of 100 commands, one doorbell each: allreduces of 1 to 128 KiB, barriers
  // and NOPs on one p = 1 communicator per ring. The 128 KiB heads wait for pages and the
  // others for their turn. Each ring posts to a queue of its own.
  task ring_head_three_rings();
    tb_comm_cfg comms[3];
    tb_expect lists[3][$];
    int lengths[20] = '{
        131072,
        0,
        4096,
        -1,
        16384,
        1024,
        8704,
        0,
        2048,
        512,
        32768,
        0,
        4096,
        -1,
        65536,
        1024,
        8704,
        0,
        2048,
        512
    };
    errors.start(3, 7, 8);
    for (int ring = 0; ring < 3; ring++) begin
      if (ring != 0) env.sw[0].cq_setup(ring, 7);
      comms[ring] = env.make_comm(30 + ring, 1);
      comms[ring].chunk_code = CHUNK_16K;
      comms[ring].window = 8;
      comms[ring].ring = ring;
      comms[ring].cq = ring;
      env.create_comm(comms[ring]);
    end
    for (int ring = 0; ring < 3; ring++) begin
      for (int i = 0; i < 100; i++) begin
        int length = lengths[(i+7*ring)%20];
        if (length == 0) begin
          lists[ring].push_back(ring_cmd(0, ring, env.sw[0].make_cmd(OPC_NOP, 0, ring)));
        end else begin
          tb_coll coll = env.prepare_coll(
              comms[ring],
              length < 0 ? OPC_BARRIER : OPC_ALLREDUCE,
              DT_FP32,
              OP_SUM,
              length < 0 ? 0 : length
          );
          ring_coll(comms[ring], coll);
          lists[ring].push_back(coll.expects[0]);
        end
      end
    end
    fork
      doorbell(0, 0);
      doorbell(0, 1);
      doorbell(0, 2);
    join
    wait_progress({lists[0], lists[1], lists[2]}, 20000, "three rings");
    for (int ring = 0; ring < 3; ring++) check_ring(0, ring, lists[ring], "three rings");
    if (tb_report::errors != 0) return;
    errors.finish_all(100000);
  endtask
endclass
