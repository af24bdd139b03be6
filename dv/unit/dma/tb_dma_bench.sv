// DMA test bench: the engine between the host memory and scratch models, with a driver and a
// byte-exact checker for every client. The test tops queue requests and set the models. A
// request marked failed or dropped is checked for its flags and done event, not its bytes.
module tb_dma_bench
  import erm_pkg::*;
();

  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
    int unsigned     ring;
    bit              fail;
  } fetch_t;

  typedef struct {
    int unsigned     ctx;
    int unsigned     pair;
    longint unsigned src;
    int unsigned     bytes;
    int unsigned     vline;
    bit              fail;
  } load_t;

  typedef struct {
    int unsigned     ctx;
    longint unsigned src;
    int unsigned     bytes;
    bit              fail;
  } tx_t;

  typedef struct {
    int unsigned     ctx;
    int unsigned     pair;
    int unsigned     vline;
    longint unsigned dst;
    int unsigned     bytes;
    bit              fail;
  } wb_t;

  typedef struct {
    longint unsigned dst;
    int unsigned     bytes;
    logic [7:0]      data[$];
    bit              fail;
  } pair_t;

  // a completion burst of consecutive entries from addr
  typedef struct {
    longint unsigned addr;
    int unsigned     cq;
    erm_cpl_t        entries[$];
    bit              fail;
  } cq_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // engine ports
  logic [AXI_ID_W-1:0] m_axi_awid;
  addr_t m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  line_t m_axi_wdata;
  keep_t m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  addr_t m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  line_t m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic sq_dma_fetch_valid = 1'b0;
  logic dma_sq_fetch_ready;
  erm_fetch_req_t sq_dma_fetch;
  logic dma_sq_beat_valid;
  logic sq_dma_beat_ready = 1'b0;
  erm_fetch_beat_t dma_sq_beat;
  logic seq_dma_load_valid = 1'b0;
  logic dma_seq_load_ready;
  erm_load_req_t seq_dma_load;
  logic dma_seq_load_done_valid;
  erm_dma_done_t dma_seq_load_done;
  logic dma_scr_wr_valid;
  logic scr_dma_wr_ready;
  erm_scr_wr_t dma_scr_wr;
  logic seq_dma_wb_valid = 1'b0;
  logic dma_seq_wb_ready;
  erm_wb_req_t seq_dma_wb;
  logic dma_seq_wb_done_valid;
  erm_dma_done_t dma_seq_wb_done;
  logic dma_scr_rd_valid;
  logic scr_dma_rd_ready;
  erm_scr_addr_t dma_scr_rd_addr;
  logic scr_dma_rd_data_valid;
  line_t scr_dma_rd_data;
  logic tx_dma_rd_valid = 1'b0;
  logic dma_tx_rd_ready;
  erm_txrd_req_t tx_dma_rd;
  logic dma_tx_beat_valid;
  logic tx_dma_beat_ready = 1'b0;
  erm_txrd_beat_t dma_tx_beat;
  logic cmb_dma_hostwr_valid = 1'b0;
  logic dma_cmb_hostwr_ready;
  erm_hostwr_beat_t cmb_dma_hostwr;
  logic dma_uxp_hostwr_done_valid;
  erm_dma_done_t dma_uxp_hostwr_done;
  logic cq_dma_wr_valid = 1'b0;
  logic dma_cq_wr_ready;
  erm_cplwr_req_t cq_dma_wr;
  logic cq_dma_beat_valid = 1'b0;
  logic dma_cq_beat_ready;
  erm_cplwr_beat_t cq_dma_beat;
  erm_cplwr_beat_t cq_beat_q[$];
  logic dma_cq_wr_done;
  logic dma_cq_wr_err;
  logic [N_CTX-1:0] ctx_abort = '0;
  inc_t [N_CTX-1:0] ctx_inc = '0;
  erm_ctx_key_t [N_CTX-1:0] ctx_keys;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_keys[c] = '0;
      ctx_keys[c].valid = 1'b1;
      ctx_keys[c].aborting = ctx_abort[c];
      ctx_keys[c].inc = ctx_inc[c];
    end
  end
  logic [N_CTX-1:0] dma_seq_ctx_busy;
  logic scr_dma_wr_done;
  erm_abort_t dma_seq_abort;
  erm_host_err_t dma_regs_err;

  // settings, changed by the test
  int unsigned sq_ready_pct = 100;
  int unsigned tx_ready_pct = 100;
  int unsigned hostwr_valid_pct = 100;
  int unsigned hostwr_pause_pct = 0;
  bit check_tx_bubbles = 1'b1;

  // requests waiting for their port, and results expected
  fetch_t fetch_q[$];
  fetch_t fetch_exp[$];
  load_t load_q[$];
  load_t load_exp[$];
  load_t load_done_exp[$];
  load_t load_drop_exp[$];
  // contexts whose loads may be dropped: their lines are not checked
  bit loose_ctx[N_CTX];
  tx_t tx_q[$];
  tx_t tx_exp[$];
  wb_t wb_q[$];
  wb_t wb_exp[int unsigned];
  erm_hostwr_beat_t hostwr_q[$];
  pair_t pair_exp[int unsigned];
  cq_t cq_q[$];
  cq_t cq_exp[$];

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned fetch_beat = 0;
  int unsigned load_beat = 0;
  int unsigned tx_beat = 0;
  bit tx_streaming = 1'b0;
  int unsigned tx_bubbles = 0;
  int unsigned hostwr_pause = 0;
  int unsigned done_fetch = 0;
  int unsigned done_load = 0;
  int unsigned done_tx = 0;
  int unsigned done_wb = 0;
  int unsigned done_pair = 0;
  int unsigned done_cq = 0;
  longint unsigned read_next = 64'h1_0000_0000;
  longint unsigned write_next = 64'h2_0000_0000;
  int unsigned wb_count = 0;
  int unsigned pair_count = 0;

  // done events of failed requests must wait for their context's abort
  longint unsigned abort_cycle[int unsigned];
  int unsigned early_dones = 0;

  // Dead work gets no done event. One may still come in the cycle that the abort or a new
  // tag shows, because the engine judges it a cycle ahead of the event. A test that moves a
  // tag on sets ctx_inc_seen once the context counts as live again.
  int unsigned dead_age[N_CTX] = '{default: 0};
  inc_t ctx_inc_seen[N_CTX] = '{default: '0};
  int unsigned dead_settled = 0;

  // load lines handed over and acknowledged, and the line count at each load's last line
  int unsigned lines_taken = 0;
  int unsigned lines_acked = 0;
  int unsigned load_last_line[$];

  function automatic bit dead_for_long(int unsigned ctx);
    return dead_age[ctx] >= 2;
  endfunction

  function automatic void check_held(int unsigned ctx, string what);
    if (!ctx_abort[ctx]) begin
      early_dones++;
      fail($sformatf("%s of context %0d before its abort", what, ctx));
    end
  endfunction

  erm_dma u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .sq_dma_fetch_valid       (sq_dma_fetch_valid),
      .dma_sq_fetch_ready       (dma_sq_fetch_ready),
      .sq_dma_fetch             (sq_dma_fetch),
      .dma_sq_beat_valid        (dma_sq_beat_valid),
      .sq_dma_beat_ready        (sq_dma_beat_ready),
      .dma_sq_beat              (dma_sq_beat),
      .seq_dma_load_valid       (seq_dma_load_valid),
      .dma_seq_load_ready       (dma_seq_load_ready),
      .seq_dma_load             (seq_dma_load),
      .dma_seq_load_done_valid  (dma_seq_load_done_valid),
      .dma_seq_load_done        (dma_seq_load_done),
      .dma_scr_wr_valid         (dma_scr_wr_valid),
      .scr_dma_wr_ready         (scr_dma_wr_ready),
      .dma_scr_wr               (dma_scr_wr),
      .seq_dma_wb_valid         (seq_dma_wb_valid),
      .dma_seq_wb_ready         (dma_seq_wb_ready),
      .seq_dma_wb               (seq_dma_wb),
      .dma_seq_wb_done_valid    (dma_seq_wb_done_valid),
      .dma_seq_wb_done          (dma_seq_wb_done),
      .dma_scr_rd_valid         (dma_scr_rd_valid),
      .scr_dma_rd_ready         (scr_dma_rd_ready),
      .dma_scr_rd_addr          (dma_scr_rd_addr),
      .scr_dma_rd_data_valid    (scr_dma_rd_data_valid),
      .scr_dma_rd_data          (scr_dma_rd_data),
      .tx_dma_rd_valid          (tx_dma_rd_valid),
      .dma_tx_rd_ready          (dma_tx_rd_ready),
      .tx_dma_rd                (tx_dma_rd),
      .dma_tx_beat_valid        (dma_tx_beat_valid),
      .tx_dma_beat_ready        (tx_dma_beat_ready),
      .dma_tx_beat              (dma_tx_beat),
      .cmb_dma_hostwr_valid     (cmb_dma_hostwr_valid),
      .dma_cmb_hostwr_ready     (dma_cmb_hostwr_ready),
      .cmb_dma_hostwr           (cmb_dma_hostwr),
      .dma_uxp_hostwr_done_valid(dma_uxp_hostwr_done_valid),
      .dma_uxp_hostwr_done      (dma_uxp_hostwr_done),
      .cq_dma_wr_valid          (cq_dma_wr_valid),
      .dma_cq_wr_ready          (dma_cq_wr_ready),
      .cq_dma_wr                (cq_dma_wr),
      .cq_dma_beat_valid        (cq_dma_beat_valid),
      .dma_cq_beat_ready        (dma_cq_beat_ready),
      .cq_dma_beat              (cq_dma_beat),
      .dma_cq_wr_done           (dma_cq_wr_done),
      .dma_cq_wr_err            (dma_cq_wr_err),
      .seq_dma_ctx_keys         (ctx_keys),
      .scr_dma_wr_done          (scr_dma_wr_done),
      .dma_seq_ctx_busy         (dma_seq_ctx_busy),
      .dma_seq_abort            (dma_seq_abort),
      .dma_regs_err             (dma_regs_err)
  );

  tb_dma_host_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  tb_dma_scratch u_scr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dma_scr_wr_valid     (dma_scr_wr_valid),
      .scr_dma_wr_ready     (scr_dma_wr_ready),
      .dma_scr_wr           (dma_scr_wr),
      .scr_dma_wr_done      (scr_dma_wr_done),
      .dma_scr_rd_valid     (dma_scr_rd_valid),
      .scr_dma_rd_ready     (scr_dma_rd_ready),
      .dma_scr_rd_addr      (dma_scr_rd_addr),
      .scr_dma_rd_data_valid(scr_dma_rd_data_valid),
      .scr_dma_rd_data      (scr_dma_rd_data)
  );

  function automatic void fail(string what);
    errors++;
    $error("bench: %s", what);
  endfunction

  // address ranges, each request in a fresh range that starts anywhere in a 4 KiB page
  function automatic longint unsigned take_read(int unsigned bytes, int unsigned align = 1);
    longint unsigned a;
    a = read_next + $urandom_range(0, 4095);
    a = a - (a % align);
    read_next = ((a + bytes + 4095) / 4096 + 1) * 4096;
    return a;
  endfunction

  function automatic longint unsigned take_write(int unsigned bytes);
    longint unsigned a;
    a = write_next + $urandom_range(0, 4095);
    write_next = ((a + bytes + 4095) / 4096 + 1) * 4096;
    return a;
  endfunction

  function automatic int unsigned random_bytes();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 3) return $urandom_range(1, 256);
    if (pick < 7) return $urandom_range(257, 4096);
    return $urandom_range(4097, 16384);
  endfunction

  // requests
  function automatic void add_fetch(longint unsigned addr, int unsigned bytes, bit fail = 1'b0);
    fetch_t f;
    f.addr  = addr;
    f.bytes = bytes;
    f.ring  = $urandom_range(0, N_RINGS - 1);
    f.fail  = fail;
    fetch_q.push_back(f);
    fetch_exp.push_back(f);
  endfunction

  // a dropped load may or may not write its lines, so only its done event is checked
  function automatic void add_load(longint unsigned src, int unsigned bytes, int ctx = -1,
                                   bit fail = 1'b0, bit drop = 1'b0);
    load_t l;
    l.ctx   = (ctx < 0) ? $urandom_range(0, 31) : ctx;
    l.fail  = fail;
    l.pair  = $urandom_range(0, N_PAIRS - 1);
    l.src   = src;
    l.bytes = bytes;
    l.vline = $urandom_range(0, SCRATCH_LINES - 1);
    load_q.push_back(l);
    if (drop) begin
      load_drop_exp.push_back(l);
    end else begin
      load_exp.push_back(l);
      load_done_exp.push_back(l);
    end
  endfunction

  function automatic void add_tx(longint unsigned src, int unsigned bytes, int ctx = -1,
                                 bit fail = 1'b0);
    tx_t t;
    t.ctx   = (ctx < 0) ? $urandom_range(0, 31) : ctx;
    t.fail  = fail;
    t.src   = src;
    t.bytes = bytes;
    tx_q.push_back(t);
    tx_exp.push_back(t);
  endfunction

  function automatic void add_wb(longint unsigned dst, int unsigned bytes, int ctx = -1,
                                 bit fail = 1'b0);
    wb_t w;
    int unsigned lines;
    w.ctx   = (ctx < 0) ? 32 + (wb_count % 32) : ctx;
    w.fail  = fail;
    w.pair  = (ctx < 0) ? (wb_count / 32) % N_PAIRS : wb_count % N_PAIRS;
    w.vline = $urandom_range(0, SCRATCH_LINES - 1);
    w.dst   = dst;
    w.bytes = bytes;
    wb_count++;
    lines = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    for (int unsigned i = 0; i < lines; i++) begin
      line_t d;
      for (int unsigned j = 0; j < DATA_W / 32; j++) d[j*32+:32] = $urandom;
      u_scr.mem[{6'(w.ctx), 11'(w.vline+i)}] = d;
    end
    u_mem.allow(dst, bytes);
    wb_q.push_back(w);
    wb_exp[{ctx_id_t'(w.ctx), pair_id_t'(w.pair)}] = w;
  endfunction

  // beats of one received pair, line-aligned in the vector
  function automatic void add_pair(longint unsigned dst, int unsigned bytes, bit fail = 1'b0);
    pair_t p;
    int unsigned beats;
    int unsigned tag;
    tag = pair_count;
    pair_count++;
    p.fail  = fail;
    p.dst   = dst;
    p.bytes = bytes;
    beats   = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    for (int unsigned k = 0; k < beats; k++) begin
      erm_hostwr_beat_t b;
      b.ctx = ctx_id_t'(tag % 64);
      b.pair = pair_id_t'(tag / 64);
      b.inc = '0;
      b.dst_addr = dst + k * LINE_BYTES;
      b.last = (k == beats - 1);
      b.dst_dtype = DT_FP32;
      b.quarter = '0;
      for (int unsigned j = 0; j < DATA_W / 32; j++) b.data[j*32+:32] = $urandom;
      for (int unsigned i = 0; i < LINE_BYTES; i++) begin
        b.keep[i] = (k * LINE_BYTES + i < bytes);
        if (b.keep[i]) p.data.push_back(b.data[i*8+:8]);
      end
      hostwr_q.push_back(b);
    end
    u_mem.allow(dst, bytes);
    pair_exp[tag%2048] = p;
  endfunction

  // two pairs whose beats reach the engine interleaved, as combine and pool replay can send them
  function automatic void add_pair_mix(longint unsigned dst_a, int unsigned bytes_a,
                                       longint unsigned dst_b, int unsigned bytes_b);
    erm_hostwr_beat_t a[$];
    erm_hostwr_beat_t b[$];
    add_pair(dst_a, bytes_a);
    while (hostwr_q.size() != 0) a.push_back(hostwr_q.pop_back());
    add_pair(dst_b, bytes_b);
    while (hostwr_q.size() != 0) b.push_back(hostwr_q.pop_back());
    while (a.size() != 0 || b.size() != 0) begin
      if (b.size() == 0 || (a.size() != 0 && $urandom_range(0, 1) == 0)) begin
        hostwr_q.push_back(a.pop_back());
      end else begin
        hostwr_q.push_back(b.pop_back());
      end
    end
  endfunction

  // A burst of count entries, which the caller keeps inside one 4 KiB page.
  function automatic void add_cq(longint unsigned addr, bit fail = 1'b0, int unsigned count = 1);
    cq_t c;
    c.addr = addr;
    c.cq   = $urandom_range(0, N_CQ - 1);
    c.fail = fail;
    for (int unsigned e = 0; e < count; e++) begin
      erm_cpl_t entry;
      for (int unsigned j = 0; j < 4; j++) entry[j*32+:32] = $urandom;
      c.entries.push_back(entry);
    end
    u_mem.allow(addr, CPL_BYTES * count);
    cq_q.push_back(c);
    cq_exp.push_back(c);
  endfunction

  // the W beats of a burst, line by line with strobes for its entries
  function automatic void push_cq_beats(cq_t c);
    longint unsigned first_line = c.addr >> 7;
    longint unsigned last_line = (c.addr + CPL_BYTES * c.entries.size() - 1) >> 7;
    for (longint unsigned line = first_line; line <= last_line; line++) begin
      erm_cplwr_beat_t beat;
      beat = '0;
      beat.last = (line == last_line);
      foreach (c.entries[e]) begin
        longint unsigned a = c.addr + CPL_BYTES * e;
        if ((a >> 7) != line) continue;
        beat.data[a[6:4]*CPL_BYTES*8+:CPL_BYTES*8] = c.entries[e];
        beat.strb[a[6:4]*CPL_BYTES+:CPL_BYTES] = '1;
      end
      cq_beat_q.push_back(beat);
    end
  endfunction

  function automatic int unsigned outstanding();
    return fetch_exp.size() + load_exp.size() + load_done_exp.size() + load_drop_exp.size() +
        tx_exp.size() + wb_exp.size() + pair_exp.size() + cq_exp.size();
  endfunction

  task automatic reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // wait until every request has finished, or fail after a limit
  task automatic drain(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (outstanding() != 0 && cycle - start < limit) @(posedge clk);
    if (outstanding() != 0) begin
      fail($sformatf(
           "hang: fetch %0d load %0d/%0d tx %0d wb %0d pair %0d cq %0d still open after %0d cycles",
           fetch_exp.size(),
           load_exp.size(),
           load_done_exp.size(),
           tx_exp.size(),
           wb_exp.size(),
           pair_exp.size(),
           cq_exp.size(),
           limit
           ));
    end
    repeat (20) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle++;
  end

  // request drivers hold each request until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      sq_dma_fetch_valid <= 1'b0;
      seq_dma_load_valid <= 1'b0;
      tx_dma_rd_valid    <= 1'b0;
      seq_dma_wb_valid   <= 1'b0;
      cq_dma_wr_valid    <= 1'b0;
    end else begin
      if (sq_dma_fetch_valid && dma_sq_fetch_ready) void'(fetch_q.pop_front());
      if (fetch_q.size() != 0) begin
        sq_dma_fetch_valid <= 1'b1;
        sq_dma_fetch.addr  <= fetch_q[0].addr;
        sq_dma_fetch.bytes <= 10'(fetch_q[0].bytes);
        sq_dma_fetch.ring  <= ring_id_t'(fetch_q[0].ring);
      end else begin
        sq_dma_fetch_valid <= 1'b0;
      end

      if (seq_dma_load_valid && dma_seq_load_ready) void'(load_q.pop_front());
      if (load_q.size() != 0) begin
        seq_dma_load_valid <= 1'b1;
        seq_dma_load.ctx <= ctx_id_t'(load_q[0].ctx);
        seq_dma_load.pair <= pair_id_t'(load_q[0].pair);
        seq_dma_load.src_addr <= load_q[0].src;
        seq_dma_load.bytes <= pkt_bytes_t'(load_q[0].bytes);
        seq_dma_load.dst_vline <= vline_t'(load_q[0].vline);
        seq_dma_load.inc <= ctx_inc[load_q[0].ctx];
        seq_dma_load.src_dtype <= DT_FP32;
      end else begin
        seq_dma_load_valid <= 1'b0;
      end

      if (tx_dma_rd_valid && dma_tx_rd_ready) void'(tx_q.pop_front());
      if (tx_q.size() != 0) begin
        tx_dma_rd_valid <= 1'b1;
        tx_dma_rd.ctx <= ctx_id_t'(tx_q[0].ctx);
        tx_dma_rd.src_addr <= tx_q[0].src;
        tx_dma_rd.bytes <= pkt_bytes_t'(tx_q[0].bytes);
        tx_dma_rd.inc <= ctx_inc[tx_q[0].ctx];
        tx_dma_rd.src_dtype <= DT_FP32;
      end else begin
        tx_dma_rd_valid <= 1'b0;
      end

      if (seq_dma_wb_valid && dma_seq_wb_ready) void'(wb_q.pop_front());
      if (wb_q.size() != 0) begin
        seq_dma_wb_valid <= 1'b1;
        seq_dma_wb.ctx <= ctx_id_t'(wb_q[0].ctx);
        seq_dma_wb.pair <= pair_id_t'(wb_q[0].pair);
        seq_dma_wb.src_vline <= vline_t'(wb_q[0].vline);
        seq_dma_wb.dst_addr <= wb_q[0].dst;
        seq_dma_wb.bytes <= pkt_bytes_t'(wb_q[0].bytes);
        seq_dma_wb.inc <= ctx_inc[wb_q[0].ctx];
        seq_dma_wb.dst_dtype <= DT_FP32;
      end else begin
        seq_dma_wb_valid <= 1'b0;
      end

      // the beats of a burst are ready from the cycle after its hand-off, as the writer has them
      if (cq_dma_beat_valid && dma_cq_beat_ready) void'(cq_beat_q.pop_front());
      if (cq_dma_wr_valid && dma_cq_wr_ready) push_cq_beats(cq_q.pop_front());
      cq_dma_beat_valid <= (cq_beat_q.size() != 0);
      if (cq_beat_q.size() != 0) cq_dma_beat <= cq_beat_q[0];
      if (cq_q.size() != 0) begin
        cq_dma_wr_valid <= 1'b1;
        cq_dma_wr.cq    <= cq_id_t'(cq_q[0].cq);
        cq_dma_wr.addr  <= cq_q[0].addr;
        cq_dma_wr.len   <= AXI_LEN_W'(((cq_q[0].addr + CPL_BYTES * cq_q[0].entries.size() - 1) >>
            7) - (cq_q[0].addr >> 7));
      end else begin
        cq_dma_wr_valid <= 1'b0;
      end
    end
  end

  // received payload beats, with gaps and now and then a long pause
  always @(posedge clk) begin
    if (!rst_n) begin
      cmb_dma_hostwr_valid <= 1'b0;
    end else begin
      if (cmb_dma_hostwr_valid && dma_cmb_hostwr_ready) void'(hostwr_q.pop_front());
      if (!cmb_dma_hostwr_valid || dma_cmb_hostwr_ready) begin
        if (hostwr_pause != 0) begin
          hostwr_pause--;
          cmb_dma_hostwr_valid <= 1'b0;
        end else if (hostwr_q.size() != 0 && $urandom_range(1, 100) <= hostwr_valid_pct) begin
          cmb_dma_hostwr_valid <= 1'b1;
          cmb_dma_hostwr <= hostwr_q[0];
          cmb_dma_hostwr.inc <= ctx_inc[hostwr_q[0].ctx];
          if ($urandom_range(1, 100) <= hostwr_pause_pct) hostwr_pause = $urandom_range(17, 40);
        end else begin
          cmb_dma_hostwr_valid <= 1'b0;
        end
      end
    end
  end

  // A dead context with nothing at its ports and its busy bit clear owes nothing more, so its
  // open expectations are closed. Host packets still return their flagged beats.
  always @(posedge clk) begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      if (!rst_n || (!ctx_abort[c] && ctx_inc[c] == ctx_inc_seen[c])) begin
        dead_age[c] = 0;
      end else if (dead_age[c] < 1000) begin
        dead_age[c]++;
      end
    end
    if (rst_n) begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        bit queued;
        if (dead_age[c] < 4 || dma_seq_ctx_busy[c]) continue;
        queued = 1'b0;
        foreach (load_q[i]) queued |= (load_q[i].ctx == c);
        foreach (wb_q[i]) queued |= (wb_q[i].ctx == c);
        foreach (hostwr_q[i]) queued |= (hostwr_q[i].ctx == ctx_id_t'(c));
        if (queued) continue;
        for (int i = load_drop_exp.size() - 1; i >= 0; i--) begin
          if (load_drop_exp[i].ctx == c) begin
            load_drop_exp.delete(i);
            dead_settled++;
          end
        end
        foreach (wb_exp[tag]) begin
          if (wb_exp[tag].ctx == c) begin
            wb_exp.delete(tag);
            dead_settled++;
          end
        end
        foreach (pair_exp[tag]) begin
          if (tag % 64 == c) begin
            pair_exp.delete(tag);
            dead_settled++;
          end
        end
      end
    end
  end

  // a done event comes while its context is still busy
  always @(posedge clk) begin
    if (rst_n && dma_seq_load_done_valid && !dma_seq_ctx_busy[dma_seq_load_done.ctx])
      fail($sformatf("load done of context %0d with its busy bit clear", dma_seq_load_done.ctx));
    if (rst_n && dma_seq_wb_done_valid && !dma_seq_ctx_busy[dma_seq_wb_done.ctx])
      fail($sformatf("write-back done of context %0d with its busy bit clear", dma_seq_wb_done.ctx
           ));
    if (rst_n && dma_uxp_hostwr_done_valid && !dma_seq_ctx_busy[dma_uxp_hostwr_done.ctx]) begin
      fail($sformatf(
           "host write done of context %0d with its busy bit clear", dma_uxp_hostwr_done.ctx));
    end
  end

  // consumers
  always @(posedge clk) begin
    sq_dma_beat_ready <= rst_n && ($urandom_range(1, 100) <= sq_ready_pct);
    tx_dma_beat_ready <= rst_n && ($urandom_range(1, 100) <= tx_ready_pct);
  end

  // command fetch beats
  always @(posedge clk) begin
    if (rst_n && dma_sq_beat_valid && sq_dma_beat_ready) begin
      if (fetch_exp.size() == 0) begin
        fail("fetch beat with no fetch open");
      end else begin
        fetch_t f;
        int unsigned beats;
        f = fetch_exp[0];
        beats = (f.bytes + LINE_BYTES - 1) / LINE_BYTES;
        if (dma_sq_beat.ring != ring_id_t'(f.ring)) fail("fetch ring");
        if (!f.fail && dma_sq_beat.err)
          fail($sformatf("fetch %h beat %0d flagged", f.addr, fetch_beat));
        if (f.fail && dma_sq_beat.last && !dma_sq_beat.err) begin
          fail($sformatf("failed fetch %h without a flag on its last beat", f.addr));
        end
        if (dma_sq_beat.last != (fetch_beat == beats - 1)) begin
          fail($sformatf("fetch last %0d on beat %0d of %0d", dma_sq_beat.last, fetch_beat, beats));
        end
        for (int unsigned i = 0; i < LINE_BYTES; i++) begin
          if (!f.fail && fetch_beat * LINE_BYTES + i < f.bytes && dma_sq_beat.data[i*8+:8] != u_mem.read_byte(
                  f.addr + fetch_beat * LINE_BYTES + i
              )) begin
            fail($sformatf("fetch %h beat %0d byte %0d", f.addr, fetch_beat, i));
            break;
          end
        end
        fetch_beat++;
        if (fetch_beat == beats) begin
          void'(fetch_exp.pop_front());
          fetch_beat = 0;
          done_fetch++;
        end
      end
    end
  end

  // load lines into scratch, then the done event after the last line's acknowledgement
  always @(posedge clk) begin
    if (!rst_n) begin
      lines_taken = 0;
      lines_acked = 0;
      load_last_line.delete();
    end
    if (rst_n && scr_dma_wr_done) lines_acked++;
    if (rst_n && dma_scr_wr_valid && scr_dma_wr_ready) lines_taken++;
    // lines of a dropped load are written or not, as the drop found them
    if (rst_n && dma_scr_wr_valid && scr_dma_wr_ready && loose_ctx[dma_scr_wr.addr.ctx]) begin
    end else if (rst_n && dma_scr_wr_valid && scr_dma_wr_ready) begin
      if (load_exp.size() == 0) begin
        fail("scratch write with no load open");
      end else begin
        load_t l;
        int unsigned beats;
        l = load_exp[0];
        beats = (l.bytes + LINE_BYTES - 1) / LINE_BYTES;
        if (dma_scr_wr.addr.ctx != ctx_id_t'(l.ctx) ||
            dma_scr_wr.addr.vline != vline_t'(l.vline + load_beat)) begin
          fail($sformatf(
               "load line %0d to %0d:%0d", load_beat, dma_scr_wr.addr.ctx, dma_scr_wr.addr.vline));
        end
        for (int unsigned i = 0; i < LINE_BYTES; i++) begin
          if (!l.fail && load_beat * LINE_BYTES + i < l.bytes && dma_scr_wr.data[i*8+:8] != u_mem.read_byte(
                  l.src + load_beat * LINE_BYTES + i
              )) begin
            fail($sformatf("load %h (%0d bytes) line %0d byte %0d", l.src, l.bytes, load_beat, i));
            break;
          end
        end
        load_beat++;
        if (load_beat == beats) begin
          void'(load_exp.pop_front());
          load_beat = 0;
          load_last_line.push_back(lines_taken);
        end
      end
    end
    if (rst_n && dma_seq_load_done_valid && loose_ctx[dma_seq_load_done.ctx]) begin
      int found;
      found = -1;
      foreach (load_drop_exp[i]) begin
        if (found < 0 && dma_seq_load_done.ctx == ctx_id_t'(load_drop_exp[i].ctx) &&
            dma_seq_load_done.pair == pair_id_t'(load_drop_exp[i].pair))
          found = i;
      end
      if (found < 0) begin
        fail("done of a dropped load not expected");
      end else if (dead_for_long(dma_seq_load_done.ctx)) begin
        fail($sformatf("load done of dead context %0d", dma_seq_load_done.ctx));
      end else begin
        if (load_drop_exp[found].fail) check_held(load_drop_exp[found].ctx, "load done");
        load_drop_exp.delete(found);
      end
    end else if (rst_n && dma_seq_load_done_valid) begin
      if (load_done_exp.size() == 0) begin
        fail("load done with no load open");
      end else if (load_done_exp.size() == load_exp.size()) begin
        fail("load done ahead of its last line");
      end else if (load_last_line[0] > lines_acked) begin
        fail("load done ahead of its last line's acknowledgement");
      end else if (dma_seq_load_done.ctx != ctx_id_t'(load_done_exp[0].ctx) ||
                   dma_seq_load_done.pair != pair_id_t'(load_done_exp[0].pair)) begin
        fail("load done out of order");
      end else begin
        if (load_done_exp[0].fail) check_held(load_done_exp[0].ctx, "load done");
        void'(load_done_exp.pop_front());
        void'(load_last_line.pop_front());
        done_load++;
      end
    end
  end

  // host-packet beats: whole payload in before the first beat, then no bubble
  always @(posedge clk) begin
    if (rst_n && dma_tx_beat_valid && tx_beat == 0 && !tx_streaming) begin
      if (tx_exp.size() == 0) begin
        fail("host-packet beat with no read open");
      end else if (tx_exp[0].fail) begin
        if (!dma_tx_beat.err)
          fail($sformatf("failed host packet %h offered unflagged", tx_exp[0].src));
        check_held(tx_exp[0].ctx, "failed host packet");
        tx_streaming = 1'b1;
      end else begin
        longint unsigned first;
        longint unsigned last;
        first = tx_exp[0].src >> 7;
        last  = (tx_exp[0].src + tx_exp[0].bytes - 1) >> 7;
        for (longint unsigned line = first; line <= last; line++) begin
          if (!u_mem.rtime.exists(line) || u_mem.rtime[line] >= u_mem.cycle) begin
            fail($sformatf("host packet %h offered before line %h arrived", tx_exp[0].src, line));
            break;
          end
        end
        tx_streaming = 1'b1;
      end
    end
    if (rst_n && tx_streaming && tx_beat != 0 && !dma_tx_beat_valid) begin
      tx_bubbles++;
      if (check_tx_bubbles) fail($sformatf("bubble in host packet %h", tx_exp[0].src));
    end
    if (rst_n && dma_tx_beat_valid && tx_dma_beat_ready && tx_exp.size() != 0) begin
      tx_t t;
      int unsigned beats;
      t = tx_exp[0];
      beats = (t.bytes + LINE_BYTES - 1) / LINE_BYTES;

      // a payload read that died before its reservation returns one flagged last beat
      if (tx_beat == 0 && dma_tx_beat.err && dma_tx_beat.last && beats > 1) begin
        if (!t.fail || dead_age[t.ctx] == 0)
          fail($sformatf("host packet %h cut short with its context live", t.src));
        beats = 1;
      end
      if (dma_tx_beat.err != t.fail) begin
        fail($sformatf("host packet %h beat %0d flag %0d", t.src, tx_beat, dma_tx_beat.err));
      end
      if (dma_tx_beat.last != (tx_beat == beats - 1)) begin
        fail($sformatf("host packet last %0d on beat %0d of %0d", dma_tx_beat.last, tx_beat, beats
             ));
      end
      for (int unsigned i = 0; i < LINE_BYTES; i++) begin
        if (!t.fail && tx_beat * LINE_BYTES + i < t.bytes && dma_tx_beat.data[i*8+:8] != u_mem.read_byte(
                t.src + tx_beat * LINE_BYTES + i
            )) begin
          fail($sformatf("host packet %h (%0d bytes) beat %0d byte %0d", t.src, t.bytes, tx_beat, i
               ));
          break;
        end
      end
      tx_beat++;
      if (tx_beat == beats) begin
        void'(tx_exp.pop_front());
        tx_beat = 0;
        tx_streaming = 1'b0;
        done_tx++;
      end
    end
  end

  // write-back, received payload and completion done events
  always @(posedge clk) begin
    if (rst_n && dma_seq_wb_done_valid) begin
      int unsigned tag;
      tag = {dma_seq_wb_done.ctx, dma_seq_wb_done.pair};
      if (!wb_exp.exists(tag)) begin
        fail("write-back done for no open write-back");
      end else begin
        wb_t w;
        w = wb_exp[tag];
        if (u_mem.write_pending(w.dst, w.dst + w.bytes))
          fail("write-back done ahead of its responses");
        if (dead_for_long(w.ctx)) fail($sformatf("write-back done of dead context %0d", w.ctx));
        if (w.fail) check_held(w.ctx, "write-back done");
        for (int unsigned i = 0; i < w.bytes && !w.fail; i++) begin
          line_t s;
          s = u_scr.mem[{6'(w.ctx), 11'(w.vline+i/LINE_BYTES)}];
          if (u_mem.read_byte(w.dst + i) != s[(i%LINE_BYTES)*8+:8]) begin
            fail($sformatf("write-back to %h (%0d bytes) byte %0d", w.dst, w.bytes, i));
            break;
          end
        end
        wb_exp.delete(tag);
        done_wb++;
      end
    end
    if (rst_n && dma_uxp_hostwr_done_valid) begin
      int unsigned tag;
      tag = {dma_uxp_hostwr_done.pair, dma_uxp_hostwr_done.ctx};
      if (!pair_exp.exists(tag)) begin
        fail("host write done for no open pair");
      end else begin
        pair_t p;
        p = pair_exp[tag];
        if (u_mem.write_pending(p.dst, p.dst + p.bytes))
          fail("host write done ahead of its responses");
        if (dead_for_long(dma_uxp_hostwr_done.ctx))
          fail($sformatf("host write done of dead context %0d", dma_uxp_hostwr_done.ctx));
        if (p.fail) check_held(dma_uxp_hostwr_done.ctx, "host write done");
        for (int unsigned i = 0; i < p.bytes && !p.fail; i++) begin
          if (u_mem.read_byte(p.dst + i) != p.data[i]) begin
            fail($sformatf("host write to %h (%0d bytes) byte %0d", p.dst, p.bytes, i));
            break;
          end
        end
        pair_exp.delete(tag);
        done_pair++;
      end
    end
    if (rst_n && dma_cq_wr_done) begin
      if (cq_exp.size() == 0) begin
        fail("completion done with no entry open");
      end else begin
        cq_t c;
        c = cq_exp.pop_front();
        if (u_mem.write_pending(c.addr, c.addr + CPL_BYTES * c.entries.size()))
          fail("completion done ahead of its response");
        if (dma_cq_wr_err != c.fail)
          fail($sformatf("completion at %h error flag %0d", c.addr, dma_cq_wr_err));
        foreach (c.entries[e]) begin
          for (int unsigned i = 0; i < CPL_BYTES && !c.fail; i++) begin
            if (u_mem.read_byte(c.addr + CPL_BYTES * e + i) != c.entries[e][i*8+:8]) begin
              fail($sformatf("completion at %h entry %0d byte %0d", c.addr, e, i));
              break;
            end
          end
        end
        done_cq++;
      end
    end
  end

endmodule
