// Directed tests of host memory errors, destroys, pool clean-up and read interleaving

// one collective posted without a model of its result, for contexts that end in an abort
class tb_raw_coll;
  int engine;
  int comm;
  int length;
  erm_cmd_t cmd;
  longint unsigned src;
  longint unsigned dst;
  tb_expect ex;
  tb_port_watch src_watch;
  tb_port_watch dst_watch;
endclass

class tb_tests_errors;
  tb_env env;
  tb_cfg cfg;
  tb_port_monitor monitor[MAX_ENGINES];
  bit monitors_on;

  // Shared between axi_err_random and its watcher. They live in the object, as a
  // process forked in Verilator gets its own copy of each task local it only reads.
  tb_coll random_colls[$];
  tb_axi_burst random_pending[MAX_ENGINES][$];
  bit random_stop;

  localparam int unsigned DESTROY_BOUND = 512;
  localparam int CONTEXTS = 64;
  localparam int PAGES = 256;
  localparam int POOL_BLOCKS_ALL = 64;
  localparam bit [31:0] WATCHDOG_DEFAULT = 32'h0010_0000;

  // registers of host memory errors and free counts
  localparam bit [15:0] REG_FREE_COUNT = 16'h0090;
  localparam bit [15:0] REG_HOST_ERR_STATUS = 16'h00A0;
  localparam bit [15:0] REG_HOST_ERR_ADDR_LO = 16'h00A4;
  localparam bit [15:0] REG_HOST_ERR_ADDR_HI = 16'h00A8;
  localparam bit [15:0] REG_HOST_ERR_COUNT = 16'h00AC;
  localparam bit [15:0] REG_CPL_DROP_COUNT = 16'h00B0;
  localparam bit [15:0] SQ_STATUS = 16'h1C;
  localparam bit [15:0] CQ_STATUS = 16'h1C;
  localparam bit [7:0] ST_HOST_ERROR = 8'h09;

  // what a failed burst touched, for the model
  localparam int AREA_RING = 0;
  localparam int AREA_BUFFER = 1;
  localparam int AREA_QUEUE = 2;

  // sources of prepare_raw go one after another from here when it is set
  longint unsigned source_arena;

  // addresses the first error may have besides the model's, when two came in one cycle
  longint unsigned addr_candidates[$];

  // data packets whose payload left with a hole while the transport was ready
  int unsigned tx_data_packets[MAX_ENGINES];
  int unsigned tx_gap_packets[MAX_ENGINES];
  int unsigned tx_gap_cycles[MAX_ENGINES];
  int unsigned tx_gap_longest[MAX_ENGINES];
  bit tx_check_on;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    for (int e = 0; e < MAX_ENGINES; e++)
      monitor[e] = new(e, env.transport.tx_vif[e], env.transport.rx_vif[e], env.mem[e].vif);
  endfunction

  static function bit owns(string name);
    string names[$] = '{
        "read_interleave",
        "read_interleave_stall",
        "destroy_p4096",
        "destroy_pool",
        "stale_pool",
        "axil_errors",
        "axi_err_fetch",
        "axi_err_load",
        "axi_err_send",
        "axi_err_forward",
        "axi_err_result",
        "axi_err_cpl",
        "axi_err_random"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_errors tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "read_interleave", "read_interleave_stall": read_interleave();
      "destroy_p4096": destroy_p4096();
      "destroy_pool": destroy_pool();
      "stale_pool": stale_pool();
      "axil_errors": axil_errors();
      "axi_err_fetch": axi_err_fetch();
      "axi_err_load": axi_err_load();
      "axi_err_send": axi_err_send();
      "axi_err_forward": axi_err_forward();
      "axi_err_result": axi_err_result();
      "axi_err_cpl": axi_err_cpl();
      "axi_err_random": axi_err_random();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  // common steps

  task start(int rings = 1, int ring_log2 = 6, int cq_log2 = 8);
    env.reset();
    env.bring_up(rings, ring_log2, cq_log2);
    env.transport.tx_log.delete();
    env.transport.log_tx = 1'b1;
    if (!monitors_on) begin
      monitors_on = 1'b1;
      for (int e = 0; e < env.n; e++) begin
        automatic int engine = e;
        fork
          monitor[engine].run();
        join_none
      end
    end
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge env.ctl.clk);
  endtask

  task count(int e, int comm, cnt_idx_e index, output int unsigned value);
    bit [31:0] bits;
    env.sw[e].read_counter(comm, index, bits);
    value = bits;
  endtask

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function bit need_engines(int engines);
    if (env.n >= engines) return 1'b1;
    tb_report::fail($sformatf("test needs +engines=%0d", engines));
    return 1'b0;
  endfunction

  // a communicator of engine 0 alone, the peer model's place taken by silent endpoints
  function tb_comm_cfg peer_comm(int comm, int nranks, int rank);
    tb_comm_cfg cc = new();
    cc.comm = comm;
    cc.nranks = nranks;
    cc.peer_rank = rank;
    cc.engines.push_back(0);
    return cc;
  endfunction

  // An allreduce with random source bytes and no result model, not yet posted. The model
  // gives its sequence number, generation and status at the post.
  function tb_raw_coll prepare_raw(tb_comm_cfg cc, int length);
    int e = cc.engines[0];
    tb_raw_coll raw = new();
    raw.engine = e;
    raw.comm = cc.comm;
    raw.length = length;
    raw.src = source_arena != 0 ? source_arena : env.sw[e].alloc(length + 256, 128);
    if (source_arena != 0) source_arena += longint'(length + 256);
    raw.dst = env.sw[e].alloc(length + 256, 128);
    for (int offset = 0; offset < length; offset += LINE_BYTES) begin
      line_t line;
      for (int word = 0; word < LINE_BYTES / 4; word++) line[32*word+:32] = $urandom;
      env.mem[e].write_span(raw.src + longint'(offset), line,
                            (length - offset) < LINE_BYTES ? length - offset : LINE_BYTES);
    end
    raw.cmd = raw_cmd(e, cc.comm, cc.cq, length, raw.src, raw.dst);
    raw.src_watch = monitor[e].watch(raw.src, length);
    raw.dst_watch = monitor[e].watch(raw.dst, length);
    return raw;
  endfunction

  function tb_packet data_packet(int src, int comm, int gen, int seq, int step, int chunk,
                                 int bytes, int src_rank);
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
    hdr.src_rank = rank_t'(src_rank);
    hdr.payload_bytes = 32'(bytes);
    pkt.src = src;
    pkt.set_header(hdr);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES)
    pkt.add_payload('0, (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    return pkt;
  endfunction

  task wait_taken(tb_packet list[$], int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    foreach (list[i]) begin
      while (list[i].delivered_cycle == 0) begin
        if (tb_cycle - start_cycle > limit) begin
          tb_report::fail(
              $sformatf("packet not taken within %0d cycles: %s", limit, hdr_string(list[i].hdr)));
          return;
        end
        @(posedge env.ctl.clk);
      end
    end
  endtask

  task wait_live(int e, int live, int unsigned limit);
    bit [31:0] status;
    longint unsigned start_cycle = tb_cycle;
    forever begin
      env.sw[e].reg_read(REG_STATUS, status);
      if (int'(status[14:8]) == live) return;
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf(
                        "engine %0d: %0d contexts live after %0d cycles, expected %0d",
                        e,
                        status[14:8],
                        limit,
                        live
                        ));
        return;
      end
    end
  endtask

  // STATUS.IDLE also waits for abort packets still owed, and these may leave well after the
  // last completion (768 of them take about 1,536 cycles), so the wait for it after the live
  // count has reached 0 has a limit of its own.
  task wait_idle(int e, int unsigned live_limit, int unsigned idle_limit);
    bit [31:0] status;
    longint unsigned start_cycle;
    wait_live(e, 0, live_limit);
    start_cycle = tb_cycle;
    do
      env.sw[e].reg_read(REG_STATUS, status);
    while (!status[1] && tb_cycle - start_cycle < idle_limit);
    env.check_idle(e);
  endtask

  // The whole pool of engine 0 is free and counted so by the communicator: four 16 KiB
  // chunks of a later sequence number, 64 blocks in all, are stored and none is refused. A
  // commit to the next generation then frees them again as stale.
  task pool_probe(tb_comm_cfg cc);
    tb_packet sent[$];
    tb_expect commits[$];
    int unsigned admitted_before, admitted, full_before, full, stale_before, stale;
    count(0, cc.comm, CNT_POOL_ADMIT, admitted_before);
    count(0, cc.comm, CNT_STALE_DROP, stale_before);
    count(0, 0, CNT_POOL_FULL, full_before);
    for (int i = 0; i < 4; i++) begin
      tb_packet pkt = data_packet(PEER_BASE + 1, cc.comm, cc.gen, 1000 + i, 1, 0, 16384, 1);
      env.transport.inject(pkt, 0, 20);
      sent.push_back(pkt);
    end
    wait_taken(sent, 20000);
    idle(100);
    count(0, cc.comm, CNT_POOL_ADMIT, admitted);
    count(0, 0, CNT_POOL_FULL, full);
    if (admitted - admitted_before != 4 || full != full_before)
      tb_report::fail($sformatf(
                      "pool not free: %0d of 4 chunks of 16 KiB stored, %0d refused",
                      admitted - admitted_before,
                      full - full_before
                      ));
    cc.gen = (cc.gen + 1) % 256;
    commit_peer(cc, commits);
    env.wait_expects(commits, 20000);
    wait_counter(0, cc.comm, CNT_STALE_DROP, stale_before + admitted - admitted_before,
                 "at the commit");
  endtask

  // Counts that settle some time after their cause, such as STALE_DROP of the entries a commit
  // frees, are polled for a while and the delay is printed.
  task wait_counter(int e, int comm, cnt_idx_e index, int unsigned expected, string after);
    int unsigned value;
    longint unsigned start_cycle = tb_cycle;
    forever begin
      count(e, comm, index, value);
      if (value == expected) break;
      if (tb_cycle - start_cycle > 5000) begin
        tb_report::fail($sformatf(
                        "engine %0d comm %0d: counter %s %0d %s after 5000 cycles, expected %0d",
                        e,
                        comm,
                        index.name(),
                        value,
                        after,
                        expected
                        ));
        return;
      end
    end
    if (tb_cycle - start_cycle > 100)
      $display(
          "COUNTER engine %0d comm %0d %s reached %0d %0d cycles %s (information)",
          e,
          comm,
          index.name(),
          expected,
          tb_cycle - start_cycle,
          after
      );
  endtask

  task commit_peer(tb_comm_cfg cc, output tb_expect list[$]);
    bit refused;
    tb_expect ex;
    list.delete();
    env.sw[0].shadow(cc, cc.peer_rank, refused);
    env.sw[0].commit(cc.ring, cc.comm, cc.cq, cc.gen, ex);
    list.push_back(ex);
  endtask

  // Every scratch page of engine 0 is free: a p = 1 collective of 256 KiB with 16 buffers of
  // 16 KiB reserves all 256 pages.
  task scratch_probe(int comm);
    tb_comm_cfg cc = env.make_comm(comm, 1);
    cc.chunk_code = 4;
    cc.window = 16;
    env.create_comm(cc);
    env.allreduce(cc, 256 * 1024, 60000);
  endtask

  // TX payload continuity

  task watch_tx(int e);
    bit open = 1'b0;
    bit has_gap = 1'b0;
    int unsigned run_length = 0;
    int unsigned beat = 0;
    int unsigned first_hole = 0;
    erm_hdr_t hdr;
    forever begin
      @(posedge env.transport.tx_vif[e].clk);
      if (!env.transport.tx_vif[e].rst_n) begin
        open = 1'b0;
        continue;
      end
      if (open && tx_check_on) begin
        if (env.transport.tx_vif[e].tready === 1'b1 && env.transport.tx_vif[e].tvalid !== 1'b1)
        begin
          tx_gap_cycles[e]++;
          run_length++;
          if (run_length > tx_gap_longest[e]) tx_gap_longest[e] = run_length;
          if (!has_gap) first_hole = beat;
          has_gap = 1'b1;
        end else begin
          run_length = 0;
        end
      end
      if (env.transport.tx_vif[e].tvalid === 1'b1 && env.transport.tx_vif[e].tready === 1'b1) begin
        if (!open) begin
          hdr = env.transport.tx_vif[e].tdata[HDR_W-1:0];
          open = !env.transport.tx_vif[e].tlast && hdr.pkt_type == PKT_DATA;
          has_gap = 1'b0;
          run_length = 0;
          beat = 0;
          if (open && tx_check_on) tx_data_packets[e]++;
        end else begin
          beat++;
          if (env.transport.tx_vif[e].tlast) begin
            open = 1'b0;
            if (has_gap && tx_check_on) begin
              tx_gap_packets[e]++;
              if (tx_gap_packets[e] <= 4)
                $display(
                    "INTERLEAVE engine %0d: hole before payload beat %0d of %0d, %s",
                    e,
                    first_hole,
                    beat,
                    hdr_string(
                        hdr
                    )
                );
            end
          end
        end
      end
    end
  endtask

  // Host reads answer beat by beat in turn among every ready ID. Data packets of p = 2, a
  // fold and halving-doubling must still leave without a hole once started.
  task read_interleave();
    tb_comm_cfg pair;
    tb_comm_cfg fold;
    tb_comm_cfg halving;
    int stall = plusarg_int("tx_stall", 0);
    if (!need_engines(4)) return;
    start();
    for (int e = 0; e < env.n; e++) begin
      automatic int engine = e;
      env.mem[e].rotate_reads   = 1'b1;
      env.transport.tx_stall[e] = stall;
      fork
        watch_tx(engine);
      join_none
    end
    tx_check_on = 1'b1;

    pair = env.make_comm(1, 2);
    pair.chunk_code = 4;
    pair.window = 4;
    env.create_comm(pair);
    fold = env.make_comm(2, 3, 1);
    fold.chunk_code = 2;
    fold.window = 8;
    env.create_comm(fold);
    halving = env.make_comm(3, 4);
    halving.chunk_code = 3;
    halving.window = 4;
    halving.hd_threshold = 0;
    env.create_comm(halving);

    env.allreduce(pair, 64 * 1024, 200000, DT_FP32, OP_SUM, 1'b0, 36, 0);
    env.allreduce(fold, 40 * 1024 + 96, 200000, DT_FP32, OP_SUM, 1'b0, 100, 4);
    env.allreduce(halving, 64 * 1024, 200000);
    fork
      env.allreduce(pair, 48 * 1024, 200000, DT_FP32, OP_SUM, 1'b0, 4, 8);
      env.allreduce(fold, 20 * 1024, 200000);
      env.allreduce(halving, 4 * 8192 + 5 * 1024, 200000, DT_FP32, OP_SUM, 1'b0, 64, 0);
    join
    tx_check_on = 1'b0;

    for (int e = 0; e < 4; e++) begin
      $display(
          "INTERLEAVE engine %0d: %0d data packets, %0d with a hole, %0d hole cycles, longest %0d, %0d ID switches on R",
          e, tx_data_packets[e], tx_gap_packets[e], tx_gap_cycles[e], tx_gap_longest[e],
          env.mem[e].id_switches);
      if (tx_gap_packets[e] != 0)
        tb_report::fail($sformatf(
                        "engine %0d: %0d data packets with a hole in their payload while TX was ready",
                        e,
                        tx_gap_packets[e]
                        ));
      if (env.mem[e].id_switches == 0)
        tb_report::fail($sformatf("engine %0d: read data never switched ID", e));
    end
  endtask

  // destroys

  // One engine holds rank 5 of 4,096 ranks, and every rank it talks to stays silent. All 64
  // contexts are live on the communicator, with their loads queued behind one another on a
  // slow host and some of its chunks in the pool, when it is destroyed.
  task destroy_p4096();
    tb_comm_cfg cc;
    tb_raw_coll colls[$];
    tb_packet stored[$];
    tb_expect list[$];
    erm_cmd_t cmds[$];
    longint unsigned destroy_cycle;
    longint unsigned effective_cycle;
    longint unsigned last_response = 0;
    longint unsigned last_entry = 0;
    longint unsigned free_cycle;
    int unsigned returned_before = 0;
    int unsigned issued_before = 0;
    int unsigned issued_after = 0;
    longint unsigned posted_cycle;
    longint unsigned live_cycle;
    int unsigned admitted, aborts, completions;
    int partners = 12;
    int length = plusarg_int("length", 8192);
    start(1, 7, 8);
    env.mem[0].log_reads = 1'b1;
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    cc = peer_comm(90, 4096, 5);
    cc.chunk_code = 1;
    cc.window = 2;
    cc.quota = 64;
    env.create_comm(cc);

    // chunks in the pool: step 3 of the first four collectives and four later sequence numbers
    for (int i = 0; i < 4; i++) begin
      stored.push_back(data_packet(PEER_BASE + 3, cc.comm, cc.gen, i, 3, 0, 2048, 1));
      stored.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, CONTEXTS + i, 1, 0, 1024, 4));
    end
    foreach (stored[i]) env.transport.inject(stored[i], 0, 1);
    wait_taken(stored, 5000);
    wait_counter(0, cc.comm, CNT_POOL_ADMIT, 8, "with the pool free");

    // 64 contexts of four pages each take every page, posted with one doorbell. Their sources
    // take +source_delay cycles more to read than the commands, so their loads queue up.
    source_arena = env.sw[0].alloc(CONTEXTS * (length + 256), 4096);
    env.mem[0].add_slow(source_arena, CONTEXTS * (length + 256), plusarg_int("source_delay", 8000));
    for (int i = 0; i < CONTEXTS; i++) begin
      colls.push_back(prepare_raw(cc, length));
      cmds.push_back(colls[i].cmd);
    end
    source_arena = 0;
    posted_cycle = tb_cycle;
    post_batch(0, cc.ring, cmds, list);
    foreach (colls[i]) begin
      colls[i].ex = list[i];
      colls[i].ex.allowed = '{ST_ABORT_DESTROY};
    end
    wait_live(0, CONTEXTS, 40000);

    foreach (colls[i]) if (colls[i].src_watch.bursts != 0) returned_before++;
    live_cycle = tb_cycle;
    destroy_timed(0, cc.comm, PAGES, POOL_BLOCKS_ALL, destroy_cycle, effective_cycle, free_cycle);
    env.wait_expects(list, 40000);
    wait_idle(0, 5000, 40000);

    foreach (colls[i]) begin
      tb_raw_coll raw = colls[i];
      longint unsigned latest = raw.src_watch.last_response > raw.dst_watch.last_response ?
          raw.src_watch.last_response : raw.dst_watch.last_response;
      bit early = 1'b0;
      if (latest > last_response) last_response = latest;
      if (env.mem[0].cpl_write_cycle.exists(
              raw.ex.tag
          ) && env.mem[0].cpl_write_cycle[raw.ex.tag] > last_entry)
        last_entry = env.mem[0].cpl_write_cycle[raw.ex.tag];
      foreach (env.mem[0].read_log_addr[k]) begin
        if (env.mem[0].read_log_addr[k] + LINE_BYTES <= raw.src ||
            env.mem[0].read_log_addr[k] >= raw.src + longint'(raw.length))
          continue;
        if (env.mem[0].read_log_cycle[k] > effective_cycle) issued_after++;
        else if (env.mem[0].read_log_cycle[k] < destroy_cycle) early = 1'b1;
      end
      if (early) issued_before++;
    end
    $display(
        "DESTROY p4096: all %0d contexts live %0d cycles after the doorbell; at the destroy %0d had a source read issued and %0d had one back; %0d source reads issued after it",
        CONTEXTS, live_cycle - posted_cycle, issued_before, returned_before, issued_after);
    report_destroy("p4096", destroy_cycle, last_response, last_entry, free_cycle);
    if (issued_after != 0)
      tb_report::fail(
          $sformatf("%0d source reads of destroyed contexts issued after the destroy", issued_after
          ));

    // no new data packet after the destroy, one abort packet to each partner
    foreach (colls[i]) check_aborted(colls[i], effective_cycle, partners);
    count(0, cc.comm, CNT_ABORT, aborts);
    count(0, cc.comm, CNT_COMPLETION, completions);
    if (aborts != CONTEXTS || completions != 0)
      tb_report::fail($sformatf(
                      "comm %0d after the destroy: ABORT %0d, COMPLETION %0d, expected %0d and 0",
                      cc.comm,
                      aborts,
                      completions,
                      CONTEXTS
                      ));

    // every page and pool block back
    scratch_probe(91);
    cc.gen = 7;
    env.create_comm(cc);
    pool_probe(cc);
    check_free(0, PAGES, POOL_BLOCKS_ALL, "at the end");
  endtask

  // DESTROY on one engine, with FREE_COUNT read back to back from the write on until it shows
  // the given counts
  task destroy_timed(int e, int comm, int pages, int blocks, output longint unsigned written,
                     output longint unsigned effective, output longint unsigned free_at);
    bit [31:0] status;
    bit [31:0] value;
    env.sw[e].reg_write(REG_COMM_ID, 32'(comm));
    env.sw[e].reg_write(REG_COMM_CMD, 32'(COMM_CMD_DESTROY));
    written = env.axil[e].accepted_at;
    env.sw[e].wait_comm_idle(status);
    effective = tb_cycle;
    erm_dpi_destroy(env.sw[e].model, comm);
    free_at = 0;
    while (tb_cycle - written < 20000) begin
      env.sw[e].reg_read(REG_FREE_COUNT, value);
      if (int'(value[8:0]) == pages && int'(value[22:16]) == blocks) begin
        free_at = tb_cycle;
        break;
      end
    end
    if (free_at == 0)
      tb_report::fail($sformatf(
                      "engine %0d: FREE_COUNT %08h 20000 cycles after the destroy, expected %0d pages and %0d blocks",
                      e,
                      value,
                      pages,
                      blocks
                      ));
  endtask

  task check_free(int e, int pages, int blocks, string when);
    bit [31:0] value;
    env.sw[e].reg_read(REG_FREE_COUNT, value);
    if (int'(value[8:0]) != pages || int'(value[22:16]) != blocks)
      tb_report::fail($sformatf(
                      "engine %0d: FREE_COUNT %08h %s, expected %0d pages and %0d blocks",
                      e,
                      value,
                      when,
                      pages,
                      blocks
                      ));
  endtask

  function void report_destroy(string label, longint unsigned destroy_cycle,
                               longint unsigned last_response, longint unsigned last_entry,
                               longint unsigned free_cycle);
    longint unsigned from = last_response > destroy_cycle ? last_response : destroy_cycle;
    longint unsigned entry_took = last_entry > from ? last_entry - from : 0;
    longint unsigned free_took = free_cycle > from ? free_cycle - from : 0;
    $display(
        "DESTROY %s: DESTROY at %0d, last AXI response of its contexts at %0d, last abort entry %0d cycles and FREE_COUNT full %0d cycles after the later of the two, bound %0d",
        label, destroy_cycle, last_response, entry_took, free_took, DESTROY_BOUND);
    if (entry_took > DESTROY_BOUND || free_took > DESTROY_BOUND)
      tb_report::fail($sformatf(
                      "destroy %s: abort entries %0d and FREE_COUNT %0d cycles after the destroy and the last AXI response, bound %0d",
                      label,
                      entry_took,
                      free_took,
                      DESTROY_BOUND
                      ));
  endfunction

  // An aborted context sent no data packet after the destroy and one abort packet per partner,
  // each with the context's own abort status.
  function void check_aborted(tb_raw_coll raw, longint unsigned after, int partners,
                              status_e reason = ST_ABORT_DESTROY);
    int aborts = 0;
    if (!raw.ex.done) return;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != raw.engine || int'(pkt.hdr.comm) != raw.comm ||
          int'(pkt.hdr.gen) != raw.ex.gen || int'(pkt.hdr.seq) != raw.ex.seq)
        continue;
      if (pkt.hdr.pkt_type == PKT_DATA && pkt.sent_cycle > after)
        tb_report::fail($sformatf(
                        "seq %0d sent data %0d cycles after the destroy: %s",
                        raw.ex.seq,
                        pkt.sent_cycle - after,
                        hdr_string(
                            pkt.hdr
                        )
                        ));
      if (pkt.hdr.pkt_type != PKT_ABORT) continue;
      aborts++;
      if (pkt.hdr.reason != 8'(reason) || pkt.hdr.payload_bytes != 0)
        tb_report::fail($sformatf(
                        "abort packet %s reason %0d, expected reason %0d",
                        hdr_string(pkt.hdr),
                        pkt.hdr.reason,
                        reason
                        ));
    end
    if (aborts != partners)
      tb_report::fail($sformatf(
                      "comm %0d seq %0d: %0d abort packets for %0d partners",
                      raw.comm,
                      raw.ex.seq,
                      aborts,
                      partners
                      ));
  endfunction

  // A destroy with no context live and the pool full of the communicator's chunks
  task destroy_pool();
    tb_comm_cfg cc;
    tb_comm_cfg other;
    tb_packet   stored [$];
    tb_expect   commits[$];
    int unsigned admitted, invalid_before, invalid, full_before, full;
    longint unsigned destroy_cycle;
    longint unsigned effective_cycle;
    longint unsigned free_cycle;
    start();
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    cc = peer_comm(40, 4096, 5);
    cc.quota = 64;
    env.create_comm(cc);
    other = peer_comm(41, 2, 0);
    other.quota = 64;
    env.create_comm(other);

    for (int i = 0; i < 4; i++) begin
      stored.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, 10 + i, 1, 0, 16384, 4));
      env.transport.inject(stored[i], 0, 1);
    end
    wait_taken(stored, 20000);
    idle(20);
    count(0, cc.comm, CNT_POOL_ADMIT, admitted);
    if (admitted != 4)
      tb_report::fail($sformatf("POOL_ADMIT %0d with the pool free, expected 4", admitted));

    // the pool is full, so another communicator's chunk is refused
    count(0, 0, CNT_POOL_FULL, full_before);
    stored.delete();
    stored.push_back(data_packet(PEER_BASE + 1, other.comm, other.gen, 3, 1, 0, 1024, 1));
    env.transport.inject(stored[0], 0, 1);
    wait_taken(stored, 5000);
    idle(50);
    count(0, 0, CNT_POOL_FULL, full);
    if (full - full_before != 1)
      tb_report::fail($sformatf(
                      "POOL_FULL rose by %0d with the pool full, expected 1", full - full_before));

    check_free(0, PAGES, 0, "with the pool full");
    count(0, 0, CNT_INVALID_COMM, invalid_before);
    destroy_timed(0, cc.comm, PAGES, POOL_BLOCKS_ALL, destroy_cycle, effective_cycle, free_cycle);
    report_destroy("pool", destroy_cycle, 0, 0, free_cycle);
    pool_probe(other);

    // the destroyed communicator's late data counts INVALID_COMM only
    stored.delete();
    stored.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, 14, 1, 0, 1024, 4));
    env.transport.inject(stored[0], 0, 1);
    wait_taken(stored, 5000);
    idle(50);
    count(0, 0, CNT_INVALID_COMM, invalid);
    if (invalid - invalid_before != 1)
      tb_report::fail($sformatf("INVALID_COMM rose by %0d, expected 1", invalid - invalid_before));
    cc.gen = 3;
    env.create_comm(cc);
    pool_probe(cc);
    wait_idle(0, 2000, 2000);
    check_free(0, PAGES, POOL_BLOCKS_ALL, "at the end");
  endtask

  // Several communicators commit while the pool holds their chunks of the retiring
  // generation. The commits free them, and afterwards every quota and the whole pool are free.
  task stale_pool();
    tb_comm_cfg comms  [$];
    tb_comm_cfg whole;
    tb_expect   commits[$];
    start();
    env.sb.allow_unknown_packets = 1'b1;
    env.sb.check_packets = 1'b0;
    env.peer.model = null;
    for (int i = 0; i < 4; i++) begin
      tb_comm_cfg cc = peer_comm(60 + i, 2, 0);
      cc.quota = 16;
      cc.gen   = 10 + 50 * i;
      env.create_comm(cc);
      comms.push_back(cc);
    end
    whole = peer_comm(70, 2, 0);
    whole.quota = 64;
    env.create_comm(whole);

    // each communicator parks its whole quota: 4 KiB, 8 KiB and 4 KiB in separate entries
    foreach (comms[i]) begin
      tb_packet sent[$];
      int unsigned admitted;
      int sizes[3] = '{4096, 8192, 4096};
      foreach (sizes[k]) begin
        tb_packet pkt = data_packet(
            PEER_BASE + 1, comms[i].comm, comms[i].gen, 5 + k, 1, 0, sizes[k], 1
        );
        env.transport.inject(pkt, 0, 1);
        sent.push_back(pkt);
      end
      wait_taken(sent, 10000);
      idle(20);
      count(0, comms[i].comm, CNT_POOL_ADMIT, admitted);
      if (admitted != 3)
        tb_report::fail($sformatf("comm %0d: POOL_ADMIT %0d, expected 3", comms[i].comm, admitted));
    end

    // the same commits on every communicator at once
    check_free(0, PAGES, 0, "with every quota full");
    commits.delete();
    foreach (comms[i]) begin
      tb_expect list[$];
      comms[i].gen = (comms[i].gen + 1) % 256;
      commit_peer(comms[i], list);
      commits.push_back(list[0]);
    end
    env.wait_expects(commits, 20000);
    foreach (comms[i]) begin
      wait_counter(0, comms[i].comm, CNT_STALE_DROP, 3, "after the commit");
    end
    check_free(0, PAGES, POOL_BLOCKS_ALL, "after the commits");

    // every quota is whole again, and then the whole pool
    foreach (comms[i]) quota_probe(comms[i]);
    commit_in_stream(comms);
    pool_probe(whole);
    wait_idle(0, 2000, 2000);
    check_free(0, PAGES, POOL_BLOCKS_ALL, "at the end");
  endtask

  // The communicator's whole quota takes new chunks: 16 blocks stored, the 17th refused.
  task quota_probe(tb_comm_cfg cc);
    tb_packet sent[$];
    tb_expect commits[$];
    int unsigned admitted_before, admitted, full_before, full, stale_before;
    count(0, cc.comm, CNT_POOL_ADMIT, admitted_before);
    count(0, cc.comm, CNT_STALE_DROP, stale_before);
    count(0, 0, CNT_POOL_FULL, full_before);
    for (int i = 0; i < cc.quota; i++) begin
      tb_packet pkt = data_packet(PEER_BASE + 1, cc.comm, cc.gen, 100 + i, 1, 0, 1024, 1);
      env.transport.inject(pkt, 0, 1);
      sent.push_back(pkt);
    end
    sent.push_back(data_packet(PEER_BASE + 1, cc.comm, cc.gen, 100 + cc.quota, 1, 0, 1024, 1));
    env.transport.inject(sent[$], 0, 1);
    wait_taken(sent, 10000);
    idle(50);
    count(0, cc.comm, CNT_POOL_ADMIT, admitted);
    count(0, 0, CNT_POOL_FULL, full);
    if (admitted - admitted_before != cc.quota || full - full_before != 1)
      tb_report::fail($sformatf(
                      "comm %0d quota of %0d: %0d stored and %0d refused, expected %0d and 1",
                      cc.comm,
                      cc.quota,
                      admitted - admitted_before,
                      full - full_before,
                      cc.quota
                      ));
    cc.gen = (cc.gen + 1) % 256;
    commit_peer(cc, commits);
    env.wait_expects(commits, 20000);
    wait_counter(0, cc.comm, CNT_STALE_DROP, stale_before + admitted - admitted_before,
                 "after the quota was freed");
  endtask

  // register responses

  // Unmapped addresses answer DECERR, writes to read-only registers SLVERR, and neither
  // changes anything.
  task axil_errors();
    bit [31:0] value;
    bit [15:0] unmapped[$] = '{
        16'h001C,
        16'h0064,
        16'h0088,
        16'h008C,
        16'h0094,
        16'h009C,
        16'h00B4,
        16'h00FC,
        16'h0FFC,
        16'h1200,
        16'h1FFC,
        16'h2200,
        16'h3000,
        16'h8000,
        16'hFFFC
    };
    bit [15:0] read_only[$] = '{
        REG_ID,
        REG_BUILD,
        REG_STATUS,
        REG_COMM_STATUS,
        REG_CNT_DATA,
        REG_FREE_COUNT,
        REG_HOST_ERR_ADDR_LO,
        REG_HOST_ERR_ADDR_HI,
        REG_HOST_ERR_COUNT,
        REG_CPL_DROP_COUNT,
        REG_SQ_BASE + 16'h20 * 2 + SQ_HEAD,
        REG_SQ_BASE + 16'h20 * 15 + SQ_STATUS,
        REG_CQ_BASE + 16'h20 * 3 + CQ_TAIL,
        REG_CQ_BASE + CQ_STATUS
    };
    bit [31:0] old_values[$];
    tb_axil_drv bus = env.axil[0];
    start();

    foreach (unmapped[i]) begin
      bus.expect_resp = tb_host_mem::AXI_RESP_DECERR;
      env.sw[0].reg_write(unmapped[i], 32'hFFFF_FFFF);
      env.sw[0].reg_read(unmapped[i], value);
      bus.expect_resp = tb_host_mem::AXI_RESP_OKAY;
      if (value != 0) tb_report::fail($sformatf("unmapped %04h reads %08h", unmapped[i], value));
    end

    // a neighbour of an unmapped word keeps its value
    env.sw[0].reg_read(16'h0060, value);
    if (value != 0) tb_report::fail($sformatf("STAGE_HANDLE 6 reads %08h", value));
    env.sw[0].reg_read(REG_CNT_SEL, value);
    if (value != 0) tb_report::fail($sformatf("CNT_SEL reads %08h", value));

    foreach (read_only[i]) begin
      env.sw[0].reg_read(read_only[i], value);
      old_values.push_back(value);
    end
    foreach (read_only[i]) begin
      bus.expect_resp = tb_host_mem::AXI_RESP_SLVERR;
      env.sw[0].reg_write(read_only[i], ~old_values[i]);
      bus.expect_resp = tb_host_mem::AXI_RESP_OKAY;
      env.sw[0].reg_read(read_only[i], value);
      if (value != old_values[i] && read_only[i] != REG_STATUS)
        tb_report::fail($sformatf(
                        "read-only %04h reads %08h after a write, %08h before",
                        read_only[i],
                        value,
                        old_values[i]
                        ));
    end
    env.sw[0].reg_read(REG_ID, value);
    if (value != ID_VALUE) tb_report::fail($sformatf("ID reads %08h", value));

    // the write-only command word reads 0, the error register takes a write, bits 1:0 ignored
    env.sw[0].reg_read(REG_COMM_CMD, value);
    if (value != 0) tb_report::fail($sformatf("COMM_CMD reads %08h", value));
    env.sw[0].reg_write(REG_HOST_ERR_STATUS, 32'hFFFF_FFFF);
    env.sw[0].reg_read(REG_HOST_ERR_STATUS, value);
    if (value != 0) tb_report::fail($sformatf("HOST_ERR_STATUS reads %08h", value));
    env.sw[0].reg_read(REG_FREE_COUNT + 16'h3, value);
    if (value != 32'h0040_0100) tb_report::fail($sformatf("FREE_COUNT reads %08h", value));
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT + 16'h2, 32'h0000_4321);
    env.sw[0].reg_read(REG_WATCHDOG_LIMIT, value);
    if (value != 32'h4321) tb_report::fail($sformatf("WATCHDOG_LIMIT reads %08h", value));
    env.sw[0].reg_write(REG_WATCHDOG_LIMIT, WATCHDOG_DEFAULT);

    // and the engine still works
    begin
      tb_comm_cfg cc = env.make_comm(1, env.n > 1 ? 2 : 1);
      env.create_comm(cc);
      env.allreduce(cc, 3000);
    end
    check_host_err(0, "after the register accesses");
  endtask

  // host memory errors: common steps

  // Commands into the ring, each told to the model, then one doorbell for all of them
  task post_batch(int e, int ring, erm_cmd_t cmds[$], output tb_expect list[$]);
    int mask = (1 << env.sw[e].ring_log2[ring]) - 1;
    list.delete();
    foreach (cmds[i]) begin
      bit [127:0] cpl_bits;
      erm_cpl_t cpl;
      int flags;
      tb_expect ex = new();
      env.mem[e].write_span(
          env.sw[e].ring_base[ring] + longint'(env.sw[e].ring_tail[ring]) * CMD_BYTES, {
          512'd0, cmds[i]}, CMD_BYTES);
      flags = erm_dpi_command(env.sw[e].model, cmds[i], cpl_bits);
      cpl = cpl_bits;
      ex.engine = e;
      ex.tag = cmds[i].user_tag;
      ex.ring = ring;
      ex.cq = int'(cmds[i].cq);
      ex.sq_head = (env.sw[e].ring_tail[ring] + 1) & mask;
      ex.allowed.push_back(cpl.status);
      ex.seq = int'(cpl.seq);
      ex.gen = int'(cpl.gen);
      ex.gen_known = (flags & CMD_GEN_KNOWN) != 0;
      ex.rank = -1;
      env.sb.add_expect(ex);
      list.push_back(ex);
      env.sw[e].ring_tail[ring] = (env.sw[e].ring_tail[ring] + 1) & mask;
    end
    env.sw[e].reg_write(REG_SQ_BASE + 16'(ring) * RING_STRIDE + SQ_TAIL,
                        32'(env.sw[e].ring_tail[ring]));
  endtask

  // an allreduce command over buffers the test places itself
  function erm_cmd_t raw_cmd(int e, int comm, int cq, int length, longint unsigned src,
                             longint unsigned dst);
    erm_cmd_t cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, comm, cq);
    cmd.dtype = DT_FP32;
    cmd.op = OP_SUM;
    cmd.length = len_t'(length);
    cmd.src_addr = src;
    cmd.dst_addr = dst;
    void'(env.mem[e].add_region(dst, length, cmd.user_tag, 1'b0));
    return cmd;
  endfunction

  // the same over new buffers, the source filled with small sums
  function erm_cmd_t buffer_cmd(int e, int comm, int cq, int length);
    longint unsigned src = env.sw[e].alloc(length + 128, 128);
    env.mem[e].fill(src, length, 8'h3C);
    return raw_cmd(e, comm, cq, length, src, env.sw[e].alloc(length + 128, 128));
  endfunction

  task wait_fault(tb_axi_fault fault, int unsigned limit);
    longint unsigned start_cycle = tb_cycle;
    while (fault.hits == 0) begin
      if (tb_cycle - start_cycle > limit) begin
        tb_report::fail($sformatf(
                        "no %s burst touched %0h to %0h within %0d cycles",
                        fault.is_write ? "write" : "read",
                        fault.first,
                        fault.last,
                        limit
                        ));
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // tell the model of one failed burst
  function void model_error(int e, int area, int index, tb_axi_burst burst);
    erm_dpi_host_error(env.sw[e].model, erm_dpi_host_err_clients(area, int'(burst.is_write)), index,
                       int'(burst.is_write), int'(burst.resp == tb_host_mem::AXI_RESP_DECERR),
                       longint'(burst.addr));
  endfunction

  // the error registers of one engine against the model
  task check_host_err(int e, string when);
    bit [31:0] status;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] errors;
    bit [31:0] drops;
    bit [31:0] engine_status;
    longint unsigned addr;
    longint unsigned want_addr;
    bit addr_ok;
    env.sw[e].reg_read(REG_HOST_ERR_STATUS, status);
    env.sw[e].reg_read(REG_HOST_ERR_ADDR_LO, addr_lo);
    env.sw[e].reg_read(REG_HOST_ERR_ADDR_HI, addr_hi);
    env.sw[e].reg_read(REG_HOST_ERR_COUNT, errors);
    env.sw[e].reg_read(REG_CPL_DROP_COUNT, drops);
    env.sw[e].reg_read(REG_STATUS, engine_status);
    addr = {addr_hi, addr_lo};
    want_addr = {
      32'(erm_dpi_host_err_reg(env.sw[e].model, 2)), 32'(erm_dpi_host_err_reg(env.sw[e].model, 1))
    };
    addr_ok = addr == want_addr;
    foreach (addr_candidates[i]) if (addr == addr_candidates[i]) addr_ok = 1'b1;
    addr_candidates.delete();
    if (!erm_dpi_host_err_match(env.sw[e].model, status))
      tb_report::fail($sformatf(
                      "engine %0d %s: HOST_ERR_STATUS %08h, expected %08h",
                      e,
                      when,
                      status,
                      erm_dpi_host_err_reg(
                          env.sw[e].model, 0
                      )
                      ));
    if (!addr_ok)
      tb_report::fail($sformatf(
                      "engine %0d %s: HOST_ERR_ADDR %0h, expected %0h", e, when, addr, want_addr));
    if (int'(errors) != erm_dpi_host_err_reg(env.sw[e].model, 3))
      tb_report::fail($sformatf(
                      "engine %0d %s: HOST_ERR_COUNT %0d, expected %0d",
                      e,
                      when,
                      errors,
                      erm_dpi_host_err_reg(
                          env.sw[e].model, 3
                      )
                      ));
    if (int'(drops) != erm_dpi_host_err_reg(env.sw[e].model, 4))
      tb_report::fail($sformatf(
                      "engine %0d %s: CPL_DROP_COUNT %0d, expected %0d",
                      e,
                      when,
                      drops,
                      erm_dpi_host_err_reg(
                          env.sw[e].model, 4
                      )
                      ));
    if (engine_status[4] != status[0])
      tb_report::fail($sformatf(
                      "engine %0d %s: STATUS.HOST_ERROR %0b with HOST_ERR_STATUS %08h",
                      e,
                      when,
                      engine_status[4],
                      status
                      ));
    for (int r = 0; r < N_RINGS; r++) begin
      bit [31:0] ring_status;
      bit want = erm_dpi_host_err_reg(env.sw[e].model, 5) >> r;
      if (!env.sw[e].ring_on[r] && !want) continue;
      env.sw[e].reg_read(REG_SQ_BASE + 16'(r) * RING_STRIDE + SQ_STATUS, ring_status);
      if (ring_status[0] != want)
        tb_report::fail($sformatf(
                        "engine %0d %s: ring %0d SQ_STATUS %08h, expected error %0b",
                        e,
                        when,
                        r,
                        ring_status,
                        want
                        ));
    end
    for (int q = 0; q < N_CQ; q++) begin
      bit [31:0] queue_status;
      bit want = erm_dpi_host_err_reg(env.sw[e].model, 6) >> q;
      if (!env.sw[e].cq_on[q] && !want) continue;
      env.sw[e].reg_read(REG_CQ_BASE + 16'(q) * RING_STRIDE + CQ_STATUS, queue_status);
      if (queue_status[0] != want)
        tb_report::fail($sformatf(
                        "engine %0d %s: queue %0d CQ_STATUS %08h, expected error %0b",
                        e,
                        when,
                        q,
                        queue_status,
                        want
                        ));
    end
  endtask

  task clear_host_err(int e);
    env.sw[e].reg_write(REG_HOST_ERR_STATUS, 32'h0);
    erm_dpi_host_err_clear(env.sw[e].model);
  endtask

  // No payload beat that left any engine holds the bytes the host memory returns for a
  // failed read, at any byte offset.
  function void check_no_error_bytes();
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.hdr.pkt_type != PKT_DATA) continue;
      for (int beat = 1; beat < pkt.data.size(); beat++) begin
        for (int b = 0; b + 4 <= LINE_BYTES; b++) begin
          if (pkt.data[beat][8*b+:32] == 32'hDEAD_0BAD && pkt.keep[beat][b+:4] == 4'hF) begin
            tb_report::fail(
                $sformatf("engine %0d sent bytes of a failed read: %s", pkt.src, hdr_string(pkt.hdr)
                ));
            return;
          end
        end
      end
    end
  endfunction

  // statuses one collective's ranks may end with when rank hit had a host memory error
  function void allow_error(tb_coll coll, int hit, bit others_wait);
    foreach (coll.expects[rank]) begin
      tb_expect ex = coll.expects[rank];
      if (ex == null) continue;
      if (rank == hit) ex.allowed = '{status_e'(ST_HOST_ERROR)};
      else if (others_wait) ex.allowed = '{ST_PEER_ABORT};
      else ex.allowed = '{ST_OK, ST_PEER_ABORT};
    end
  endfunction

  // COMPLETION and ABORT of every member as its completions say
  task check_outcome_counters(tb_comm_cfg cc, tb_coll colls[$]);
    foreach (cc.engines[rank]) begin
      int e = cc.engines[rank];
      int unsigned ok = 0;
      int unsigned aborted = 0;
      int unsigned completions, aborts;
      foreach (colls[c]) begin
        tb_expect ex = colls[c].expects[rank];
        if (ex == null || !ex.done) continue;
        if (ex.seen.status == ST_OK) ok++;
        else aborted++;
      end
      count(e, cc.comm, CNT_COMPLETION, completions);
      count(e, cc.comm, CNT_ABORT, aborts);
      if (completions != ok || aborts != aborted)
        tb_report::fail($sformatf(
                        "engine %0d comm %0d: COMPLETION %0d ABORT %0d, completions say %0d and %0d",
                        e,
                        cc.comm,
                        completions,
                        aborts,
                        ok,
                        aborted
                        ));
    end
  endtask

  task finish_all(int unsigned limit);
    env.wait_all(limit);
    check_no_error_bytes();
    for (int e = 0; e < env.n; e++) begin
      wait_idle(e, 5000, 5000);
      check_free(e, PAGES, POOL_BLOCKS_ALL, "at the end");
    end
  endtask

  // One collective on every member of cc, with a read or write fault on one rank's source or
  // destination line, and the statuses that such an error allows.
  task fault_coll(tb_comm_cfg cc, int length, int rank, bit on_dst, bit is_write, int line_offset,
                  bit [1:0] resp, bit others_wait, output tb_coll coll);
    tb_axi_fault fault;
    int e = cc.engines[rank];
    coll = env.prepare_coll(cc, OPC_ALLREDUCE, DT_FP32, OP_SUM, length);
    fault = env.mem[e].add_fault(
        is_write,
        (on_dst ? coll.dst[rank] : coll.src[rank]) + longint'(line_offset) * LINE_BYTES,
        LINE_BYTES,
        resp
    );
    for (int member = 0; member < cc.nranks; member++) begin
      env.post_member(cc, coll, member);
      allow_error(coll, rank, others_wait);
    end
    wait_fault(fault, 40000);
    env.wait_expects(coll.expects, 100000);
    if (fault.hits != 0) model_error(e, AREA_BUFFER, 0, fault.bursts[0]);
    env.mem[e].clear_faults();
  endtask

  // host memory errors: one client at a time

  // A fetch error stops its ring until SQ_CTRL is written, and the other ring goes on.
  task axi_err_fetch();
    tb_comm_cfg cc;
    tb_axi_fault fault;
    tb_expect held[$];
    tb_expect later;
    tb_expect other;
    erm_cmd_t cmds[$];
    bit [31:0] value;
    int head;
    int unsigned irq_before;
    start(2, 5, 8);
    cc = env.make_comm(1, 1);
    env.create_comm(cc);
    env.allreduce(cc, 1024);
    env.allreduce(cc, 4096 + 64);
    check_host_err(0, "before the fault");

    head = env.sw[0].ring_tail[0];
    fault = env.mem[0].add_fault(
        1'b0,
        env.sw[0].ring_base[0] + longint'(head) * CMD_BYTES,
        CMD_BYTES,
        tb_host_mem::AXI_RESP_DECERR
    );
    cmds.push_back(buffer_cmd(0, cc.comm, 0, 2048));
    cmds.push_back(env.sw[0].make_cmd(OPC_NOP, 0, 0));
    cmds.push_back(env.sw[0].make_cmd(OPC_BARRIER, cc.comm, 0));
    cmds.push_back(buffer_cmd(0, cc.comm, 0, 512));
    irq_before = env.sw[0].irq_count[0];
    post_batch(0, 0, cmds, held);
    wait_fault(fault, 20000);
    if (fault.hits != 0) model_error(0, AREA_RING, 0, fault.bursts[0]);
    idle(2000);
    foreach (held[i]) if (held[i].done) tb_report::fail("a command of a failed fetch completed");
    env.sw[0].reg_read(REG_SQ_BASE + SQ_HEAD, value);
    if (int'(value[15:0]) != head)
      tb_report::fail($sformatf("SQ_HEAD %0d after the fetch error, expected %0d", value, head));
    if (env.sw[0].irq_count[0] - irq_before != 1)
      tb_report::fail(
          $sformatf(
          "%0d irq[0] pulses for the ring error, expected 1", env.sw[0].irq_count[0] - irq_before));
    check_host_err(0, "after the fetch error");

    // a doorbell is kept while the ring waits, and ring 1 goes on
    env.sw[0].post(0, env.sw[0].make_cmd(OPC_NOP, 0, 0), later);
    env.sw[0].post(1, env.sw[0].make_cmd(OPC_NOP, 0, 0), other);
    env.wait_expects('{other}, 20000);
    idle(1000);
    if (later.done) tb_report::fail("a command was taken from a ring in its error state");

    // SQ_CTRL = 1 fetches again from the head
    env.sw[0].reg_write(REG_SQ_BASE + SQ_CTRL, 32'h1);
    erm_dpi_ring_restart(env.sw[0].model, 0);
    held.push_back(later);
    env.wait_expects(held, 40000);
    check_host_err(0, "after the restart");
    clear_host_err(0);
    check_host_err(0, "after the clear");
    env.allreduce(cc, 2048);
    finish_all(20000);
  endtask

  // A p = 1 load error at 0x10800, then a load error on each rank of p = 2.
  task axi_err_load();
    tb_comm_cfg single;
    tb_comm_cfg pair;
    tb_axi_fault fault;
    tb_expect list[$];
    erm_cmd_t cmds[$];
    tb_coll coll;
    bit [31:0] value;
    longint unsigned dst;
    start();
    single = env.make_comm(1, 1);
    env.create_comm(single);
    dst = env.sw[0].alloc(1024, 128);
    env.mem[0].fill(64'h10800, 1024, 8'h3C);
    fault = env.mem[0].add_fault(1'b0, 64'h10800, 1024, tb_host_mem::AXI_RESP_SLVERR);
    cmds.push_back(raw_cmd(0, single.comm, 0, 1024, 64'h10800, dst));
    post_batch(0, 0, cmds, list);
    list[0].allowed = '{status_e'(ST_HOST_ERROR)};
    env.wait_expects(list, 20000);
    if (fault.hits != 0) model_error(0, AREA_BUFFER, 0, fault.bursts[0]);
    env.mem[0].clear_faults();
    check_host_err(0, "after the p = 1 load error");
    env.sw[0].reg_read(REG_HOST_ERR_STATUS, value);
    if (value != 32'h11)
      tb_report::fail($sformatf("HOST_ERR_STATUS %08h, the example gives 11", value));
    for (int offset = 0; offset < 1024; offset += LINE_BYTES) begin
      if (env.mem[0].read_span(dst + longint'(offset)) != tb_host_mem::UNWRITTEN) begin
        tb_report::fail("the destination of a failed load was written");
        break;
      end
    end
    clear_host_err(0);

    // p = 2: the failing rank ends with HOST_ERROR and its partner with PEER_ABORT
    pair = env.make_comm(2, 2);
    env.create_comm(pair);
    for (int rank = 0; rank < 2; rank++) begin
      fault_coll(pair, 8192, rank, 1'b0, 1'b0, 20,
                 rank == 0 ? tb_host_mem::AXI_RESP_DECERR : tb_host_mem::AXI_RESP_SLVERR, 1'b1,
                 coll);
      check_abort_reason(coll, rank, 1);
      check_host_err(pair.engines[rank], "after the p = 2 load error");
      clear_host_err(pair.engines[rank]);
    end
    env.allreduce(pair, 8192);
    finish_all(20000);
  endtask

  // The failing rank sent one abort packet with reason HOST_ERROR to each partner. Aborts
  // that answer the partners' late data (reason PEER_ABORT, rank 0) may come on top.
  function void check_abort_reason(tb_coll coll, int rank, int partners);
    int e = coll.engines[rank];
    int aborts = 0;
    foreach (env.transport.tx_log[i]) begin
      tb_packet pkt = env.transport.tx_log[i];
      if (pkt.src != e || pkt.hdr.pkt_type != PKT_ABORT) continue;
      if (int'(pkt.hdr.comm) != coll.comm || int'(pkt.hdr.gen) != coll.gen ||
          int'(pkt.hdr.seq) != coll.seq)
        continue;
      if (pkt.hdr.reason == 8'(ST_PEER_ABORT) && pkt.hdr.src_rank == 0) continue;
      aborts++;
      if (pkt.hdr.reason != ST_HOST_ERROR || int'(pkt.hdr.src_rank) != rank)
        tb_report::fail($sformatf(
                        "abort packet with reason %0d from rank %0d, expected reason %0d from rank %0d: %s",
                        pkt.hdr.reason,
                        pkt.hdr.src_rank,
                        ST_HOST_ERROR,
                        rank,
                        hdr_string(
                            pkt.hdr
                        )
                        ));
    end
    if (aborts != partners)
      tb_report::fail($sformatf(
                      "comm %0d seq %0d rank %0d: %0d abort packets for %0d partners",
                      coll.comm,
                      coll.seq,
                      rank,
                      aborts,
                      partners
                      ));
  endfunction

  // Host-sourced sends: the fold send of rank 1 at p = 3, and halving step 0 at p = 4.
  task axi_err_send();
    tb_comm_cfg fold;
    tb_comm_cfg halving;
    tb_coll coll;
    if (!need_engines(4)) return;
    start();
    fold = env.make_comm(1, 3);
    fold.chunk_code = 1;
    env.create_comm(fold);
    fault_coll(fold, 6 * 2048, 1, 1'b0, 1'b0, 17, tb_host_mem::AXI_RESP_SLVERR, 1'b1, coll);
    check_abort_reason(coll, 1, 1);
    check_host_err(1, "after the fold send error");
    clear_host_err(1);

    // the upper half of chunk 2 of rank 0 (lines 20 to 23) goes to rank 2 at halving step 0
    halving = env.make_comm(2, 4);
    halving.hd_threshold = 0;
    halving.window = 4;
    env.create_comm(halving);
    fault_coll(halving, 4 * 1024, 0, 1'b0, 1'b0, 21, tb_host_mem::AXI_RESP_DECERR, 1'b1, coll);
    check_abort_reason(coll, 0, 2);
    check_host_err(0, "after the halving send error");
    clear_host_err(0);
    env.allreduce(fold, 5000);
    env.allreduce(halving, 4 * 1024);
    finish_all(20000);
  endtask

  // Post-fold at p = 3 with halving-doubling on 1 KiB chunks. Rank 0, the fold survivor,
  // loads each whole chunk and sends the post-fold from scratch, so a fault armed on a line of
  // its destination is never hit. A read error on the load of chunk 1 or chunk 3 then ends
  // rank 0 with HOST_ERROR and two abort packets (rank 1 and rank 2), and rank 1, which waits
  // for the post-fold, must end with PEER_ABORT.
  task axi_err_forward();
    tb_comm_cfg fold;
    tb_coll coll;
    tb_axi_fault unread;
    // chunk 1 (lines 8 to 15) and chunk 3 (lines 24 to 31) of rank 0's source
    int lines[2] = '{9, 26};
    int waiting = 1;
    if (!need_engines(3)) return;
    start();
    fold = env.make_comm(1, 3);
    fold.hd_threshold = 0;
    fold.window = 4;
    env.create_comm(fold);

    coll = env.prepare_coll(fold, OPC_ALLREDUCE, DT_FP32, OP_SUM, 4 * 1024);
    unread = env.mem[fold.engines[0]].add_fault(1'b0, coll.dst[0] + 9 * LINE_BYTES, LINE_BYTES,
                                                tb_host_mem::AXI_RESP_SLVERR);
    for (int member = 0; member < 3; member++) env.post_member(fold, coll, member);
    env.wait_expects(coll.expects, 100000);
    if (unread.hits != 0)
      tb_report::fail("the fold survivor read its destination for the post-fold");
    env.mem[fold.engines[0]].clear_faults();
    check_host_err(fold.engines[0], "after a post-fold with a fault on the destination");

    foreach (lines[i]) begin
      fault_coll(fold, 4 * 1024, 0, 1'b0, 1'b0, lines[i],
                 i == 0 ? tb_host_mem::AXI_RESP_SLVERR : tb_host_mem::AXI_RESP_DECERR, 1'b1, coll);
      check_abort_reason(coll, 0, 2);
      if (coll.expects[waiting].done && coll.expects[waiting].seen.status != ST_PEER_ABORT)
        tb_report::fail($sformatf(
                        "rank %0d waiting for the post-fold ended with status %0d",
                        waiting,
                        coll.expects[waiting].seen.status
                        ));
      check_host_err(fold.engines[0], "after the fold survivor's load error");
      clear_host_err(fold.engines[0]);
    end
    env.allreduce(fold, 4 * 1024);
    finish_all(20000);
  endtask

  // A failed result write ends its rank with HOST_ERROR even when every pair has finished.
  task axi_err_result();
    tb_comm_cfg single;
    tb_comm_cfg pair;
    tb_coll coll;
    start();
    single = env.make_comm(1, 1);
    env.create_comm(single);
    fault_coll(single, 4096, 0, 1'b1, 1'b1, 31, tb_host_mem::AXI_RESP_SLVERR, 1'b0, coll);
    check_host_err(0, "after the write-back error");
    clear_host_err(0);
    pair = env.make_comm(2, 2);
    pair.chunk_code = 2;
    env.create_comm(pair);
    fault_coll(pair, 12 * 1024, 0, 1'b1, 1'b1, 40, tb_host_mem::AXI_RESP_DECERR, 1'b0, coll);
    check_abort_reason(coll, 0, 1);
    check_host_err(0, "after the result write error");
    clear_host_err(0);
    env.allreduce(single, 4096);
    env.allreduce(pair, 12 * 1024);
    finish_all(20000);
  endtask

  // A failed completion entry puts its queue in the error state, which drops every later
  // completion for it until the queue is disabled. Queue 0 goes on meanwhile.
  task axi_err_cpl();
    tb_comm_cfg cc;
    tb_axi_fault fault;
    tb_expect dropped[$];
    tb_expect list[$];
    tb_expect other;
    erm_cmd_t cmds[$];
    bit [31:0] value;
    int tail;
    int unsigned irq_before;
    start();
    env.sw[0].cq_setup(1, 4);
    cc = env.make_comm(1, 1);
    cc.cq = 1;
    env.create_comm(cc);
    env.allreduce(cc, 2048);
    env.allreduce(cc, 1024);
    env.sw[0].cq_paused[1] = 1'b1;
    tail = env.sw[0].cq_head[1];
    fault = env.mem[0].add_fault(
        1'b1,
        env.sw[0].cq_base[1] + longint'(tail) * CPL_BYTES,
        CPL_BYTES,
        tb_host_mem::AXI_RESP_SLVERR
    );
    irq_before = env.sw[0].irq_count[0];
    cmds.push_back(buffer_cmd(0, cc.comm, 1, 2048));
    post_batch(0, 0, cmds, list);
    cmds.delete();
    wait_fault(fault, 20000);
    if (fault.hits != 0) model_error(0, AREA_QUEUE, 1, fault.bursts[0]);
    dropped.push_back(list[0]);
    wait_live(0, 0, 20000);
    idle(200);
    env.sw[0].reg_read(REG_CQ_BASE + RING_STRIDE + CQ_TAIL, value);
    if (int'(value[15:0]) != tail)
      tb_report::fail($sformatf("CQ_TAIL %0d after the failed entry, expected %0d", value, tail));
    if (env.sw[0].irq_count[0] - irq_before != 1)
      tb_report::fail(
          $sformatf(
          "%0d irq[0] pulses for the queue error, expected 1", env.sw[0].irq_count[0] - irq_before
          ));
    check_host_err(0, "after the entry error");

    // later completions for queue 1 are dropped and counted, queue 0 goes on
    cmds.push_back(buffer_cmd(0, cc.comm, 1, 4096));
    cmds.push_back(env.sw[0].make_cmd(OPC_NOP, 0, 1));
    cmds.push_back(env.sw[0].make_cmd(OPC_BARRIER, cc.comm, 1));
    cmds.push_back(env.sw[0].make_cmd(OPC_NOP, 0, 0));
    post_batch(0, 0, cmds, list);
    other = list[3];
    for (int i = 0; i < 3; i++) begin
      dropped.push_back(list[i]);
      void'(erm_dpi_cpl_dropped(env.sw[0].model, 1));
    end
    env.wait_expects('{other}, 20000);
    wait_live(0, 0, 20000);
    idle(200);
    env.sw[0].reg_read(REG_SQ_BASE + SQ_HEAD, value);
    if (int'(value[15:0]) != env.sw[0].ring_tail[0])
      tb_report::fail(
          $sformatf(
          "SQ_HEAD %0d with dropped completions, expected %0d", value, env.sw[0].ring_tail[0]));
    env.sw[0].reg_read(REG_CQ_BASE + RING_STRIDE + CQ_TAIL, value);
    if (int'(value[15:0]) != tail)
      tb_report::fail($sformatf("CQ_TAIL %0d with the queue in error, expected %0d", value, tail));
    check_host_err(0, "after the dropped completions");

    // nothing of the dropped ones in the queue's memory
    for (int slot = 0; slot < (1 << env.sw[0].cq_log2[1]); slot++) begin
      erm_cpl_t entry = env.mem[0].read_span(
          env.sw[0].cq_base[1] + longint'(slot) * CPL_BYTES
      ) [CPL_BYTES*8-1:0];
      foreach (dropped[i]) begin
        if (entry.user_tag == dropped[i].tag)
          tb_report::fail(
              $sformatf("dropped completion of tag %0h written to slot %0d", dropped[i].tag, slot));
      end
    end
    foreach (dropped[i]) dropped[i].done = 1'b1;

    // disabling the queue clears its error, and it works again from slot 0
    env.sw[0].reg_write(REG_CQ_BASE + RING_STRIDE + CQ_CTRL, 32'h0);
    erm_dpi_cq_disable(env.sw[0].model, 1);
    env.sw[0].cq_setup(1, 4);
    env.sw[0].cq_paused[1] = 1'b0;
    check_host_err(0, "after the queue was disabled");
    env.allreduce(cc, 3000);
    idle(200);
    env.sw[0].reg_read(REG_CQ_BASE + RING_STRIDE + CQ_TAIL, value);
    if (value != 1) tb_report::fail($sformatf("CQ_TAIL %0d after one entry", value));
    clear_host_err(0);
    finish_all(20000);
  endtask

  // Random errors on source and destination bursts under traffic, at +axi_error_rate in
  // 1/10,000 of bursts, SLVERR and DECERR mixed.
  task axi_err_random();
    tb_comm_cfg comms[$];
    int rate = plusarg_int("axi_error_rate", 300);
    int rounds = plusarg_int("rounds", 12);
    int seen_errors[MAX_ENGINES];
    if (!need_engines(3)) return;
    random_stop = 1'b0;
    start(1, 7, 8);
    for (int e = 0; e < 3; e++) env.sw[e].reg_write(REG_WATCHDOG_LIMIT, 32'd200000);
    comms.push_back(env.make_comm(1, 2));
    comms.push_back(env.make_comm(2, 3));
    comms[1].chunk_code = 1;
    comms.push_back(env.make_comm(3, 2, 1));
    comms[2].hd_threshold = 0;
    comms[2].window = 4;
    foreach (comms[i]) env.create_comm(comms[i]);

    for (int e = 0; e < 3; e++) begin
      env.mem[e].error_rate  = rate;
      env.mem[e].error_mixed = 1'b1;
      env.mem[e].random_skip(env.sw[e].ring_base[0], 64 << env.sw[e].ring_log2[0]);
      env.mem[e].random_skip(env.sw[e].cq_base[0], 16 << env.sw[e].cq_log2[0]);
    end

    // each failed burst names its collective and rank as soon as it is taken
    fork
      while (!random_stop) begin
        for (int e = 0; e < 3; e++) begin
          while (seen_errors[e] < env.mem[e].error_log.size()) begin
            random_pending[e].push_back(env.mem[e].error_log[seen_errors[e]]);
            seen_errors[e]++;
          end
          for (int i = random_pending[e].size() - 1; i >= 0; i--)
          if (mark_random_hit(random_colls, e, random_pending[e][i])) random_pending[e].delete(i);
        end
        @(posedge env.ctl.clk);
      end
    join_none

    for (int round = 0; round < rounds; round++) begin
      foreach (comms[i]) begin
        tb_coll coll;
        int length = 4 * $urandom_range(64, 4000);
        env.start_coll(comms[i], OPC_ALLREDUCE, DT_FP32, OP_SUM, length, 1'b0, $urandom_range(0, 3
                       ) * 4, 0, 1'b0, 0, coll);
        random_colls.push_back(coll);
      end
      if (env.sb.outstanding() > 24) env.wait_all(200000);
    end
    env.wait_all(400000);
    idle(200);
    random_stop = 1'b1;
    for (int e = 0; e < 3; e++) begin
      env.mem[e].error_rate = 0;
      for (int i = 0; i < random_pending[e].size(); i++)
      tb_report::fail(
          $sformatf(
          "engine %0d: failed burst at %0h belongs to no collective", e, random_pending[e][i].addr
          ));
    end

    // the registers against the failed bursts in the order their responses came
    for (int e = 0; e < 3; e++) begin
      tb_axi_burst failed[$];
      foreach (env.mem[e].error_log[i])
      if (env.mem[e].error_log[i].resp_cycle != 0) failed.push_back(env.mem[e].error_log[i]);
      if (failed.size() != env.mem[e].error_log.size())
        tb_report::fail($sformatf(
                        "engine %0d took no response of %0d failed bursts",
                        e,
                        env.mem[e].error_log.size() - failed.size()
                        ));
      failed.sort() with (item.resp_cycle);
      foreach (failed[i]) begin
        model_error(e, AREA_BUFFER, 0, failed[i]);
        if (failed[i].resp_cycle == failed[0].resp_cycle) addr_candidates.push_back(failed[i].addr);
      end
      $display("RANDOM engine %0d: %0d bursts answered with an error", e, failed.size());
      check_host_err(e, "after random errors");
    end
    foreach (comms[i]) begin
      tb_coll mine[$];
      foreach (random_colls[c])
      if (random_colls[c].comm == comms[i].comm) mine.push_back(random_colls[c]);
      check_outcome_counters(comms[i], mine);
    end
    finish_all(20000);
  endtask

  // The first failed burst of a rank makes it HOST_ERROR. Its partners may end with
  // PEER_ABORT, and so may the rank itself once another rank of the collective failed too.
  // A burst of a collective not yet posted on every member waits.
  function bit mark_random_hit(tb_coll colls[$], int e, tb_axi_burst burst);
    foreach (colls[c]) begin
      tb_coll coll = colls[c];
      foreach (coll.engines[rank]) begin
        bit other_hit = 1'b0;
        if (coll.engines[rank] != e || coll.expects[rank] == null) continue;
        if (!env.mem[e].burst_touches(
                burst, coll.src[rank], coll.length
            ) && !env.mem[e].burst_touches(
                burst, coll.dst[rank], coll.length
            ))
          continue;
        if (coll.posted < coll.nranks) return 1'b0;
        foreach (coll.expects[other])
        if (other != rank && coll.expects[other].allows(status_e'(ST_HOST_ERROR))) other_hit = 1'b1;
        foreach (coll.expects[other]) begin
          tb_expect ex = coll.expects[other];
          if (other == rank) begin
            if (other_hit) ex.allowed = '{status_e'(ST_HOST_ERROR), ST_PEER_ABORT};
            else ex.allowed = '{status_e'(ST_HOST_ERROR)};
          end else if (ex.allows(status_e'(ST_HOST_ERROR))) begin
            ex.allowed = '{status_e'(ST_HOST_ERROR), ST_PEER_ABORT};
          end else if (!ex.allows(ST_PEER_ABORT)) begin
            ex.allowed.push_back(ST_PEER_ABORT);
          end
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Old-generation chunks stream in while the commits of all four communicators execute, so
  // some are classified before a commit and stored after it. Each is counted once, as
  // STALE_DROP or, when its quota was full, as POOL_FULL, and none stays in the pool.
  task commit_in_stream(tb_comm_cfg comms[$]);
    tb_expect commits[$];
    tb_packet sent[$];
    int unsigned stale_before[$];
    int unsigned full_before, full, total;
    int packets = 24;
    longint unsigned start_cycle;
    count(0, 0, CNT_POOL_FULL, full_before);
    foreach (comms[i]) begin
      int unsigned value;
      count(0, comms[i].comm, CNT_STALE_DROP, value);
      stale_before.push_back(value);
      for (int k = 0; k < packets; k++) begin
        tb_packet pkt = data_packet(
            PEER_BASE + 1, comms[i].comm, comms[i].gen, 300 + k, 1, 0, 1024, 1
        );
        env.transport.inject(pkt, 0, 1 + 50 * k);
        sent.push_back(pkt);
      end
    end
    foreach (comms[i]) begin
      tb_expect list[$];
      comms[i].gen = (comms[i].gen + 1) % 256;
      commit_peer(comms[i], list);
      commits.push_back(list[0]);
    end
    env.wait_expects(commits, 20000);
    wait_taken(sent, 20000);
    start_cycle = tb_cycle;
    do begin
      count(0, 0, CNT_POOL_FULL, full);
      total = full - full_before;
      foreach (comms[i]) begin
        int unsigned value;
        count(0, comms[i].comm, CNT_STALE_DROP, value);
        total += value - stale_before[i];
      end
    end while (total < sent.size() && tb_cycle - start_cycle < 5000);
    $display("STALE %0d old-generation chunks around the commits, %0d refused", sent.size(),
             full - full_before);
    if (total != sent.size())
      tb_report::fail($sformatf(
                      "%0d old-generation chunks around the commits counted %0d times as STALE_DROP or POOL_FULL",
                      sent.size(),
                      total
                      ));
    check_free(0, PAGES, POOL_BLOCKS_ALL, "after the commits in the stream");
  endtask
endclass
