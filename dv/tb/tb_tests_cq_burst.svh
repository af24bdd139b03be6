// Completion bursts: entries of several contexts on one queue, a full queue, a failed burst
class tb_tests_cq_burst;
  tb_env env;
  tb_cfg cfg;
  tb_tests_errors errors;

  localparam int QUEUE = 1;

  // the completion bursts of the queue in AW order, as slot lists
  int burst_slots[$][$];
  bit burst_failed[$];
  longint unsigned burst_addr[$];

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    errors = new(env);
  endfunction

  static function bit owns(string name);
    string names[$] = '{"cq_burst_wrap", "cq_burst_full", "cq_burst_error"};
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_cq_burst tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "cq_burst_wrap": wrap();
      "cq_burst_full": full();
      "cq_burst_error": failed_burst();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task start(int log2_size, output tb_comm_cfg cc);
    errors.start();
    env.mem[0].log_writes = 1'b1;
    env.sw[0].cq_setup(QUEUE, log2_size);
    cc = env.make_comm(1, 1);
    cc.cq = QUEUE;
    env.create_comm(cc);
  endtask

  // p = 1 barriers on the queue, each a context of its own, with one doorbell
  task post_barriers(tb_comm_cfg cc, int count, output tb_expect list[$]);
    erm_cmd_t cmds[$];
    for (int i = 0; i < count; i++) cmds.push_back(env.sw[0].make_cmd(OPC_BARRIER, cc.comm, QUEUE));
    errors.post_batch(0, 0, cmds, list);
  endtask

  // the write log's bursts into the queue, with the slots their strobes cover
  function void collect_bursts();
    longint unsigned base = env.sw[0].cq_base[QUEUE];
    longint unsigned size = longint'(1) << env.sw[0].cq_log2[QUEUE];
    burst_slots.delete();
    burst_failed.delete();
    burst_addr.delete();
    foreach (env.mem[0].write_log[i]) begin
      tb_axi_burst burst = env.mem[0].write_log[i];
      int slots[$];
      if (!env.mem[0].burst_touches(burst, base, int'(size) * CPL_BYTES)) continue;
      foreach (burst.lines[beat]) begin
        for (int lane = 0; lane < LINE_BYTES / CPL_BYTES; lane++) begin
          longint unsigned addr = (burst.lines[beat] << 7) + longint'(lane * CPL_BYTES);
          if (burst.strobes[beat][lane*CPL_BYTES+:CPL_BYTES] == '0) continue;
          if (burst.strobes[beat][lane*CPL_BYTES+:CPL_BYTES] != '1 || addr < base ||
              addr >= base + size * CPL_BYTES)
            tb_report::fail($sformatf("completion burst at %0h strobes %0h", burst.addr, addr));
          slots.push_back(int'((addr - base) / CPL_BYTES));
        end
      end
      for (int k = 1; k < slots.size(); k++) begin
        if (slots[k] != slots[k-1] + 1)
          tb_report::fail($sformatf(
                          "completion burst at %0h: slot %0d follows slot %0d",
                          burst.addr,
                          slots[k],
                          slots[k-1]
                          ));
      end
      burst_slots.push_back(slots);
      burst_failed.push_back(burst.resp != tb_host_mem::AXI_RESP_OKAY);
      burst_addr.push_back(burst.addr);
    end
  endfunction

  function int largest_burst();
    int largest = 0;
    foreach (burst_slots[i]) if (burst_slots[i].size() > largest) largest = burst_slots[i].size();
    return largest;
  endfunction

  function string burst_list();
    string text = "";
    foreach (burst_slots[i])
      text = {
        text,
        $sformatf(
            " %0d-%0d", burst_slots[i][0], burst_slots[i][burst_slots[i].size()-1]
        )
      };
    return text;
  endfunction

  // cq_burst_wrap

  // Barriers of one communicator complete one after another while the host answers writes
  // late (+write_latency), so the entries gather behind the four places of completion bursts.
  // Six entries first and then fourteen on a 16-entry queue: the bursts must stop at slot 15
  // and go on from slot 0 with the other phase, which the poller checks as it consumes.
  task wrap();
    tb_comm_cfg cc;
    tb_expect list[$];
    bit wrapped = 1'b0;
    start(4, cc);
    post_barriers(cc, 6, list);
    env.wait_expects(list, 40000);
    post_barriers(cc, 14, list);
    env.wait_expects(list, 40000);
    collect_bursts();
    $display("CQ_BURST wrap: %0d bursts for 20 entries, the largest of %0d entries, slots%s",
             burst_slots.size(), largest_burst(), burst_list());
    if (largest_burst() < 4)
      tb_report::fail($sformatf(
                      "the largest completion burst holds %0d entries, the entries did not gather",
                      largest_burst()
                      ));
    for (int i = 1; i < burst_slots.size(); i++) begin
      if (burst_slots[i-1][burst_slots[i-1].size()-1] == 15 && burst_slots[i][0] == 0)
        wrapped = 1'b1;
    end
    if (!wrapped) tb_report::fail("no burst ended at slot 15 with the next one at slot 0");
    errors.finish_all(40000);
  endtask

  // cq_burst_full

  // Software stops consuming a queue of eight, so seven entries fill it while five more
  // completions wait. CQ_TAIL stops one slot short of the head until software moves it, and then
  // every entry arrives in order. The commit that created the communicator took one entry.
  task full();
    tb_comm_cfg cc;
    tb_expect list[$];
    bit [31:0] tail_before;
    bit [31:0] value;
    int written;
    start(3, cc);
    for (int i = 0; i < 5000 && env.sw[0].cq_head[QUEUE] != 1; i++) @(posedge env.ctl.clk);
    env.sw[0].cq_paused[QUEUE] = 1'b1;
    env.sw[0].reg_read(REG_CQ_BASE + 16'(QUEUE) * RING_STRIDE + 16'h18, tail_before);
    post_barriers(cc, 12, list);
    errors.idle(4000);
    env.sw[0].reg_read(REG_CQ_BASE + 16'(QUEUE) * RING_STRIDE + 16'h18, value);
    collect_bursts();
    written = 0;
    foreach (burst_slots[i]) written += burst_slots[i].size();
    $display(
        "CQ_BURST full: CQ_TAIL from %0d to %0d with the queue full, %0d entries in %0d bursts, slots%s",
        tail_before, value, written, burst_slots.size(), burst_list());
    if (value != (env.sw[0].cq_head[QUEUE] + 7) % 8 || written != 8)
      tb_report::fail($sformatf(
                      "full queue: CQ_TAIL %0d and %0d entries written, expected %0d and 8",
                      value,
                      written,
                      (env.sw[0].cq_head[QUEUE] + 7) % 8
                      ));
    env.sw[0].cq_paused[QUEUE] = 1'b0;
    env.wait_expects(list, 40000);
    collect_bursts();
    written = 0;
    foreach (burst_slots[i]) written += burst_slots[i].size();
    if (written != 13)
      tb_report::fail($sformatf("full queue: %0d entries written, expected 13", written));
    errors.finish_all(40000);
  endtask

  // cq_burst_error

  // Four barriers take the four places of completion bursts while the host answers late, and
  // twelve more gather behind them. The line of slots 8 to 15 is answered with SLVERR, so the
  // first burst that reaches it fails whole: the queue enters its error state with CQ_TAIL at
  // the burst's first slot, every entry from there on counts in CPL_DROP_COUNT, and
  // HOST_ERR_ADDR holds the burst's AW address. The commit took slot 0.
  task failed_burst();
    tb_comm_cfg cc;
    tb_expect first[$];
    tb_expect list[$];
    tb_axi_fault fault;
    bit [31:0] tail;
    bit [31:0] status;
    bit [31:0] drops;
    bit [31:0] count;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    int failed = -1;
    start(5, cc);
    errors.idle(500);
    fault = env.mem[0].add_fault(
        1'b1,
        env.sw[0].cq_base[QUEUE] + 12 * CPL_BYTES,
        CPL_BYTES,
        tb_host_mem::AXI_RESP_SLVERR
    );
    env.sw[0].cq_paused[QUEUE] = 1'b1;
    post_barriers(cc, 4, first);
    post_barriers(cc, 12, list);
    foreach (list[i]) first.push_back(list[i]);
    errors.wait_fault(fault, 40000);
    errors.wait_live(0, 0, 40000);
    errors.idle(2000);
    collect_bursts();
    foreach (burst_failed[i]) if (burst_failed[i] && failed < 0) failed = i;
    env.sw[0].reg_read(REG_CQ_BASE + 16'(QUEUE) * RING_STRIDE + 16'h18, tail);
    env.sw[0].reg_read(REG_CQ_BASE + 16'(QUEUE) * RING_STRIDE + 16'h1C, status);
    env.sw[0].reg_read(tb_tests_errors::REG_CPL_DROP_COUNT, drops);
    env.sw[0].reg_read(tb_tests_errors::REG_HOST_ERR_COUNT, count);
    env.sw[0].reg_read(tb_tests_errors::REG_HOST_ERR_ADDR_LO, addr_lo);
    env.sw[0].reg_read(tb_tests_errors::REG_HOST_ERR_ADDR_HI, addr_hi);
    $display(
        "CQ_BURST error: bursts%s, CQ_TAIL %0d, CQ_STATUS %0h, CPL_DROP_COUNT %0d, HOST_ERR_COUNT %0d, HOST_ERR_ADDR %0h",
        burst_list(), tail, status, drops, count, {addr_hi, addr_lo});
    if (failed < 0) begin
      tb_report::fail("no completion burst was answered with an error, the case was missed");
    end else begin
      if (burst_slots[failed].size() < 2)
        tb_report::fail($sformatf(
                        "the failed burst holds %0d entry, the entries did not gather",
                        burst_slots[failed].size()
                        ));
      if (tail != burst_slots[failed][0] || status[0] != 1'b1 || drops != 17 - tail ||
          count != 1 || {addr_hi, addr_lo} != burst_addr[failed])
        tb_report::fail($sformatf(
                        "failed burst: CQ_TAIL %0d, ERROR %0b, CPL_DROP_COUNT %0d, HOST_ERR_COUNT %0d, HOST_ERR_ADDR %0h, expected %0d, 1, %0d, 1, %0h",
                        tail,
                        status[0],
                        drops,
                        count,
                        {addr_hi, addr_lo},
                        burst_slots[failed][0],
                        17 - burst_slots[failed][0],
                        burst_addr[failed]
                        ));
    end

    // the written entries are consumed, the dropped ones never come
    env.sw[0].cq_paused[QUEUE] = 1'b0;
    errors.idle(2000);
    foreach (first[i]) if (!env.mem[0].cpl_write_cycle.exists(first[i].tag)) first[i].done = 1'b1;
    env.wait_expects(first, 20000);
    env.sw[0].reg_write(REG_CQ_BASE + 16'(QUEUE) * RING_STRIDE + 16'h10, 32'h0);
    erm_dpi_cq_disable(env.sw[0].model, QUEUE);
    env.sw[0].reg_write(tb_tests_errors::REG_HOST_ERR_STATUS, 32'h0);
    env.mem[0].clear_faults();
    env.wait_all(20000);
  endtask
endclass
