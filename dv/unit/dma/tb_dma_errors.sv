// DMA under host memory errors and aborted contexts. Failed fetches, loads, host packets,
// write-backs, host writes and completion entries must be flagged or aborted as specified,
// with one register event per failed burst and done events held until the abort. Requests of
// an aborting context or of an earlier life of its slot must finish without a burst of their
// own, and work that had started must end with the context's busy bit clear.
module tb_dma_errors;
  import erm_pkg::*;

  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  typedef struct {
    logic            write;
    logic            decerr;
    err_client_e     client;
    logic [3:0]      index;
    longint unsigned addr_lo;
    longint unsigned addr_hi;
  } err_exp_t;

  typedef struct {
    int unsigned     ctx;
    longint unsigned due;
  } abort_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  tb_dma_bench u_bench ();

  err_exp_t        err_exp         [$];
  erm_host_err_t   err_seen        [$];
  abort_t          abort_due       [$];
  int unsigned     aborts_seen     [int unsigned];
  int unsigned     aborts_expected [int unsigned];
  range_t          forbidden       [$];
  int unsigned     errors = 0;
  longint unsigned drop_start = 0;
  longint unsigned drop_end = 0;
  longint unsigned stale_start = 0;
  longint unsigned stale_end = 0;

  function automatic void fail(string what);
    errors++;
    $error("tb_dma_errors: %s", what);
  endfunction

  // the sequencer marks a context aborting some cycles after its abort request
  always @(posedge u_bench.clk) begin
    if (u_bench.rst_n) begin
      if (u_bench.dma_seq_abort.valid) begin
        int unsigned c;
        c = u_bench.dma_seq_abort.ctx;
        if (u_bench.dma_seq_abort.reason != ST_HOST_ERROR) fail("abort reason");
        aborts_seen[c] = aborts_seen.exists(c) ? aborts_seen[c] + 1 : 1;
        abort_due.push_back('{c, u_bench.cycle + $urandom_range(100, 300)});
      end
      foreach (abort_due[i]) begin
        if (abort_due[i].due <= u_bench.cycle) u_bench.ctx_abort[abort_due[i].ctx] <= 1'b1;
      end
      if (u_bench.dma_regs_err.count != '0) err_seen.push_back(u_bench.dma_regs_err);
      if (u_bench.m_axi_arvalid && u_bench.m_axi_arready) begin
        foreach (forbidden[i]) begin
          if (u_bench.m_axi_araddr < forbidden[i].hi &&
              u_bench.m_axi_araddr + (u_bench.m_axi_arlen + 1) * LINE_BYTES > forbidden[i].lo)
            fail($sformatf("read burst at %h for a dropped request", u_bench.m_axi_araddr));
        end
      end
      if (u_bench.m_axi_awvalid && u_bench.m_axi_awready) begin
        foreach (forbidden[i]) begin
          if (u_bench.m_axi_awaddr < forbidden[i].hi &&
              u_bench.m_axi_awaddr + (u_bench.m_axi_awlen + 1) * LINE_BYTES > forbidden[i].lo)
            fail($sformatf("write burst at %h for a dropped request", u_bench.m_axi_awaddr));
        end
      end
    end
  end

  // A request's write bursts are its 4 KiB page segments and its read bursts its 2 KiB
  // segments, so the failed line's burst starts at the later of the request's first line and
  // the first line of its segment.
  function automatic longint unsigned burst_of(longint unsigned start, longint unsigned line,
                                               longint unsigned segment_lines = 32);
    longint unsigned first;
    longint unsigned segment;
    first   = start >> 7;
    segment = line & ~(segment_lines - 1);
    return ((first > segment) ? first : segment) << 7;
  endfunction

  function automatic longint unsigned read_burst_of(longint unsigned start, longint unsigned line);
    return burst_of(start, line, 16);
  endfunction

  function automatic void expect_err(logic write, logic [1:0] resp, err_client_e client,
                                     int unsigned index, longint unsigned lo, longint unsigned hi);
    err_exp.push_back('{write, resp == DECERR, client, 4'(index), lo, hi});
  endfunction

  // a failing read of one line of a request
  task automatic fail_read(longint unsigned start, int unsigned line_index, logic [1:0] resp);
    longint unsigned line;
    line = (start >> 7) + line_index;
    u_bench.u_mem.read_resp_of[line] = resp;
  endtask

  task automatic check_events();
    if (err_seen.size() != err_exp.size()) begin
      fail($sformatf("%0d error events, expected %0d", err_seen.size(), err_exp.size()));
    end
    foreach (err_seen[i]) begin
      int found;
      found = -1;
      if (err_seen[i].count != 2'd1) fail("two bursts in error in one cycle");
      foreach (err_exp[j]) begin
        if (found < 0 && err_seen[i].write == err_exp[j].write &&
            err_seen[i].decerr == err_exp[j].decerr && err_seen[i].client == err_exp[j].client &&
            err_seen[i].index == err_exp[j].index && err_seen[i].addr >= err_exp[j].addr_lo &&
            err_seen[i].addr <= err_exp[j].addr_hi)
          found = j;
      end
      if (found < 0) begin
        fail($sformatf("error event %p not expected", err_seen[i]));
      end else begin
        err_exp.delete(found);
      end
    end
    foreach (aborts_expected[c]) begin
      if (!aborts_seen.exists(c)) fail($sformatf("no abort for context %0d", c));
    end
    foreach (aborts_seen[c]) begin
      if (!aborts_expected.exists(c)) fail($sformatf("abort for context %0d not expected", c));
    end
    err_seen.delete();
    err_exp.delete();
    aborts_seen.delete();
    aborts_expected.delete();
  endtask

  task automatic normal_traffic(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes, $urandom_range(0, 3));
      bytes = u_bench.random_bytes();
      u_bench.add_tx(u_bench.take_read(bytes), bytes, $urandom_range(0, 3));
      bytes = 64 * $urandom_range(1, SQ_BATCH_CMDS);
      u_bench.add_fetch(u_bench.take_read(bytes, CMD_BYTES), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_wb(u_bench.take_write(bytes), bytes, 48 + $urandom_range(0, 3));
      u_bench.add_cq(u_bench.take_write(CPL_BYTES) & ~64'(CPL_BYTES - 1));
    end
  endtask

  initial begin
    u_bench.u_mem.read_latency = 200;
    u_bench.u_mem.read_jitter = 100;
    u_bench.u_mem.r_interleave = 1'b1;
    u_bench.u_mem.r_valid_pct = 85;
    u_bench.u_mem.write_latency = 100;
    u_bench.u_mem.write_jitter = 50;
    u_bench.u_mem.aw_ready_pct = 80;
    u_bench.u_mem.w_ready_pct = 80;
    u_bench.u_mem.b_valid_pct = 80;
    u_bench.u_scr.wr_ready_pct = 80;
    u_bench.u_scr.rd_ready_pct = 80;
    u_bench.sq_ready_pct = 80;
    u_bench.tx_ready_pct = 90;
    u_bench.reset();

    // read errors: fetches, loads and host packets, among clean requests
    begin
      longint unsigned a;
      int unsigned ring;
      for (int unsigned k = 0; k < 2; k++) begin
        a = u_bench.take_read(CMD_BYTES, CMD_BYTES);
        fail_read(a, 0, k == 0 ? SLVERR : DECERR);
        u_bench.add_fetch(a, CMD_BYTES, 1'b1);
        ring = u_bench.fetch_exp[$].ring;
        expect_err(1'b0, k == 0 ? SLVERR : DECERR, ERR_CLIENT_FETCH, ring, a & ~64'd127,
                   a & ~64'd127);
      end
      a = u_bench.take_read(2048);
      fail_read(a, 5, SLVERR);
      u_bench.loose_ctx[5] = 1'b1;
      u_bench.add_load(a, 2048, 5, 1'b1, 1'b1);
      expect_err(1'b0, SLVERR, ERR_CLIENT_LOAD, 0, read_burst_of(a, (a >> 7) + 5), read_burst_of(
                 a, (a >> 7) + 5));
      aborts_expected[5] = 1;
      a = u_bench.take_read(700);
      fail_read(a, 0, DECERR);
      u_bench.loose_ctx[9] = 1'b1;
      u_bench.add_load(a, 700, 9, 1'b1, 1'b1);
      expect_err(1'b0, DECERR, ERR_CLIENT_LOAD, 0, a & ~64'd127, a & ~64'd127);
      aborts_expected[9] = 1;
      a = u_bench.take_read(5000);
      fail_read(a, 30, SLVERR);
      u_bench.add_tx(a, 5000, 6, 1'b1);
      expect_err(1'b0, SLVERR, ERR_CLIENT_SEND, 0, read_burst_of(a, (a >> 7) + 30), read_burst_of(
                 a, (a >> 7) + 30));
      aborts_expected[6] = 1;
      a = u_bench.take_read(128);
      fail_read(a, 0, DECERR);
      u_bench.add_tx(a, 128, 10, 1'b1);
      expect_err(1'b0, DECERR, ERR_CLIENT_SEND, 0, a & ~64'd127, a & ~64'd127);
      aborts_expected[10] = 1;
    end
    normal_traffic(10);
    u_bench.drain(200000);
    check_events();

    // write errors: a write-back, a host write and a completion entry
    begin
      longint unsigned a;
      int unsigned pair_ctx;
      a = u_bench.take_write(3000);
      u_bench.u_mem.write_resp_of[(a>>7)+10] = SLVERR;
      u_bench.add_wb(a, 3000, 40, 1'b1);
      expect_err(1'b1, SLVERR, ERR_CLIENT_WB, 0, burst_of(a, (a >> 7) + 10), burst_of(
                 a, (a >> 7) + 10));
      aborts_expected[40] = 1;
      a = u_bench.take_write(1000);
      u_bench.u_mem.write_resp_of[(a>>7)+2] = DECERR;
      u_bench.pair_count = 60;
      pair_ctx = u_bench.pair_count % 64;
      u_bench.add_pair(a, 1000, 1'b1);
      expect_err(1'b1, DECERR, ERR_CLIENT_HOSTWR, 0, burst_of(a, (a >> 7) + 2),
                 ((a >> 7) + 2) << 7);
      aborts_expected[pair_ctx] = 1;
      a = u_bench.take_write(CPL_BYTES) & ~64'(CPL_BYTES - 1);
      u_bench.u_mem.write_resp_of[a>>7] = SLVERR;
      u_bench.add_cq(a, 1'b1);
      expect_err(1'b1, SLVERR, ERR_CLIENT_CPL, u_bench.cq_exp[$].cq, a & ~64'd127, a & ~64'd127);
    end
    for (int unsigned i = 0; i < 10; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_wb(u_bench.take_write(bytes), bytes, 48 + $urandom_range(0, 3));
      u_bench.add_cq(u_bench.take_write(CPL_BYTES) & ~64'(CPL_BYTES - 1));
    end
    u_bench.drain(200000);
    check_events();

    // requests of a context already aborting never reach AXI
    u_bench.ctx_abort[12] = 1'b1;
    u_bench.loose_ctx[12] = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      longint unsigned a;
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      a = u_bench.take_read(bytes);
      forbidden.push_back('{a, a + bytes});
      u_bench.add_load(a, bytes, 12, 1'b1, 1'b1);
      bytes = u_bench.random_bytes();
      a = u_bench.take_read(bytes);
      forbidden.push_back('{a, a + bytes});
      u_bench.add_tx(a, bytes, 12, 1'b1);
      bytes = u_bench.random_bytes();
      a = u_bench.take_write(bytes);
      forbidden.push_back('{a, a + bytes});
      u_bench.add_wb(a, bytes, 12, 1'b1);
    end
    normal_traffic(10);
    u_bench.drain(200000);
    check_events();

    // a context aborted with loads and write-backs queued behind a slow host
    u_bench.u_mem.read_latency = 600;
    u_bench.u_mem.write_latency = 300;
    u_bench.loose_ctx[13] = 1'b1;
    normal_traffic(6);
    for (int unsigned i = 0; i < 12; i++) begin
      u_bench.add_load(u_bench.take_read(16384), 16384, 13, 1'b0, 1'b1);
      u_bench.add_wb(u_bench.take_write(16384), 16384, 13, 1'b1);
    end
    repeat (300) @(posedge u_bench.clk);
    u_bench.ctx_abort[13] <= 1'b1;
    drop_start = u_bench.cycle;
    while (u_bench.load_drop_exp.size() != 0 || u_bench.wb_exp.size() != 0 ||
           u_bench.load_q.size() != 0 || u_bench.wb_q.size() != 0) begin
      @(posedge u_bench.clk);
      if (u_bench.cycle - drop_start > 100000) break;
    end
    drop_end = u_bench.cycle;
    u_bench.drain(200000);
    check_events();

    // Two slots get new tags with loads and write-backs of their old lives queued. The
    // write-backs use a slot of their own, so no load line overwrites their source.
    u_bench.loose_ctx[14] = 1'b1;
    normal_traffic(6);
    for (int unsigned i = 0; i < 12; i++) begin
      u_bench.add_load(u_bench.take_read(16384), 16384, 14, 1'b0, 1'b1);
      u_bench.add_wb(u_bench.take_write(16384), 16384, 15);
    end
    while (u_bench.load_q.size() != 0 || u_bench.wb_q.size() != 0) @(posedge u_bench.clk);
    u_bench.ctx_inc[14] <= 8'd1;
    u_bench.ctx_inc[15] <= 8'd1;
    stale_start = u_bench.cycle;
    while (u_bench.load_drop_exp.size() != 0 || u_bench.wb_exp.size() != 0) begin
      @(posedge u_bench.clk);
      if (u_bench.cycle - stale_start > 100000) break;
    end
    stale_end = u_bench.cycle;
    u_bench.drain(200000);
    check_events();
    u_bench.ctx_inc_seen[14] = 8'd1;
    u_bench.ctx_inc_seen[15] = 8'd1;

    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0 || errors != 0) begin
      $error("tb_dma_errors: %0d bench, %0d host memory and %0d test errors", u_bench.errors,
             u_bench.u_mem.errors, errors);
    end
    $display(
        "tb_dma_errors: %0d fetches, %0d loads, %0d host packets, %0d write-backs, %0d pairs, %0d completions, aborted context's work done %0d cycles after its abort, old life's work %0d cycles after the new tag, %0d errors",
        u_bench.done_fetch, u_bench.done_load, u_bench.done_tx, u_bench.done_wb, u_bench.done_pair,
        u_bench.done_cq, drop_end - drop_start, stale_end - stale_start,
        u_bench.errors + u_bench.u_mem.errors + errors);
    $finish;
  end

endmodule
