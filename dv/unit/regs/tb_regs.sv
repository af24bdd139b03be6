// Register file test: bus handshakes, register map and responses, commands, counter window,
// host memory errors, reset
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
module tb_regs;
  import erm_pkg::*;

  localparam int unsigned RANDOM_OPS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [AXIL_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  erm_ctl_t all_ctl;
  erm_sq_cfg_t [N_RINGS-1:0] sq_cfg;
  erm_db_t sq_db;
  ring_idx_t [N_RINGS-1:0] sq_head;
  erm_cq_cfg_t [N_CQ-1:0] cq_cfg;
  erm_db_t cq_db;
  ring_idx_t [N_CQ-1:0] cq_tail;

  logic comm_cmd_valid;
  logic comm_cmd_ready;
  erm_comm_cmd_t comm_cmd;
  logic comm_cmd_done;

  logic cnt_rd_valid;
  logic cnt_rd_ready;
  comm_id_t cnt_rd_comm;
  cnt_idx_e cnt_rd_idx;
  logic cnt_rsp_valid;
  logic [CNT_W-1:0] cnt_rsp_data;

  logic init_done;
  logic idle;
  logic [CTX_W:0] live_count;

  logic [N_RINGS-1:0] sq_restart;
  logic [N_RINGS-1:0] sq_error;
  logic [N_CQ-1:0] cq_error;
  logic [1:0] drop_count;
  erm_host_err_t dma_err;
  logic err_irq;
  npages_t free_pages;
  logic [QUOTA_W-1:0] free_blocks;

  // bus pressure, set per phase
  int unsigned b_ready_pct = 50;
  int unsigned r_ready_pct = 50;
  int unsigned max_gap = 3;

  int unsigned errors = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned commands = 0;
  int unsigned refusals = 0;
  int unsigned counter_reads = 0;

  always #2 clk = ~clk;

  initial begin
    #1 rst_n = 1'b0;
    #800000;
    $error("tb_regs: time limit");
    $finish;
  end

  erm_regs u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (awaddr),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_bresp         (bresp),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_araddr        (araddr),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .regs_all_ctl         (all_ctl),
      .regs_sq_cfg          (sq_cfg),
      .regs_sq_db           (sq_db),
      .regs_sq_restart      (sq_restart),
      .sq_regs_head         (sq_head),
      .sq_regs_error        (sq_error),
      .regs_cq_cfg          (cq_cfg),
      .regs_cq_db           (cq_db),
      .cq_regs_tail         (cq_tail),
      .cq_regs_error        (cq_error),
      .cq_regs_drop_count   (drop_count),
      .dma_regs_err         (dma_err),
      .regs_top_err_irq     (err_irq),
      .regs_comm_cmd_valid  (comm_cmd_valid),
      .comm_regs_cmd_ready  (comm_cmd_ready),
      .regs_comm_cmd        (comm_cmd),
      .comm_regs_cmd_done   (comm_cmd_done),
      .regs_cnt_rd_valid    (cnt_rd_valid),
      .cnt_regs_rd_ready    (cnt_rd_ready),
      .regs_cnt_rd_comm     (cnt_rd_comm),
      .regs_cnt_rd_idx      (cnt_rd_idx),
      .cnt_regs_rd_rsp_valid(cnt_rsp_valid),
      .cnt_regs_rd_rsp_data (cnt_rsp_data),
      .all_regs_init_done   (init_done),
      .seq_regs_idle        (idle),
      .seq_regs_live_count  (live_count),
      .scr_regs_free_pages  (free_pages),
      .uxp_regs_free_blocks (free_blocks)
  );

  // ---------------------------------------------------------------------------
  // register model

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_CONTROL = 16'h000C;
  localparam logic [15:0] A_WATCHDOG = 16'h0010;
  localparam logic [15:0] A_DRAIN = 16'h0014;
  localparam logic [15:0] A_HOLDOFF = 16'h0018;
  localparam logic [15:0] A_COMM_ID = 16'h0020;
  localparam logic [15:0] A_COMM_CMD = 16'h0024;
  localparam logic [15:0] A_COMM_STATUS = 16'h0028;
  localparam logic [15:0] A_NRANKS = 16'h0030;
  localparam logic [15:0] A_RANK = 16'h0034;
  localparam logic [15:0] A_CHUNK = 16'h0038;
  localparam logic [15:0] A_WINDOW = 16'h003C;
  localparam logic [15:0] A_HD = 16'h0040;
  localparam logic [15:0] A_QUOTA = 16'h0044;
  localparam logic [15:0] A_HANDLE = 16'h0048;
  localparam logic [15:0] A_CNT_SEL = 16'h0080;
  localparam logic [15:0] A_CNT_DATA = 16'h0084;
  localparam logic [15:0] A_FREE = 16'h0090;
  localparam logic [15:0] A_ERR_STATUS = 16'h00A0;
  localparam logic [15:0] A_ERR_ADDR_LO = 16'h00A4;
  localparam logic [15:0] A_ERR_ADDR_HI = 16'h00A8;
  localparam logic [15:0] A_ERR_COUNT = 16'h00AC;
  localparam logic [15:0] A_DROP_COUNT = 16'h00B0;

  typedef enum int {
    K_UNMAPPED,
    K_CONST,
    K_STORE,
    K_STATUS,
    K_COMM_CMD,
    K_COMM_STATUS,
    K_CNT_DATA,
    K_SQ_STORE,
    K_SQ_FIXED,
    K_SQ_CTRL,
    K_SQ_TAIL,
    K_SQ_HEAD,
    K_CQ_STORE,
    K_CQ_FIXED,
    K_CQ_CTRL,
    K_CQ_HEAD,
    K_CQ_TAIL,
    K_FREE,
    K_ERR_STATUS,
    K_ERR_RO,
    K_SQ_STATUS,
    K_CQ_STATUS
  } kind_e;

  typedef struct {
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    int unsigned queue;
  } reg_info_t;

  logic comm_busy;
  logic [31:0] model[logic [15:0]];
  logic [15:0] mapped[$];
  logic cmd_error;

  function automatic reg_info_t info(logic [15:0] addr);
    reg_info_t r;
    logic [15:0] word;
    r.kind = K_UNMAPPED;
    r.reset_value = '0;
    r.mask = '0;
    r.queue = 0;
    word = {addr[15:2], 2'b00};
    if (word[15:8] == 8'h00) begin
      r.kind = K_STORE;
      case (word)
        A_ID: begin
          r.kind = K_CONST;
          r.reset_value = 32'h4552_4D01;
        end
        A_BUILD: r.kind = K_CONST;
        A_STATUS: r.kind = K_STATUS;
        A_CONTROL: r.mask = 32'h1;
        A_WATCHDOG: begin
          r.mask = '1;
          r.reset_value = 32'h0010_0000;
        end
        A_DRAIN: begin
          r.mask = '1;
          r.reset_value = 32'd4096;
        end
        A_HOLDOFF: begin
          r.mask = 32'hFFFF;
          r.reset_value = 32'd64;
        end
        A_COMM_ID: r.mask = 32'h3FF;
        A_COMM_CMD: r.kind = K_COMM_CMD;
        A_COMM_STATUS: r.kind = K_COMM_STATUS;
        A_NRANKS: r.mask = 32'h1FFF;
        A_RANK: r.mask = 32'hFFF;
        A_CHUNK: r.mask = 32'h7;
        A_WINDOW: r.mask = 32'h3F;
        A_HD: r.mask = '1;
        A_QUOTA: r.mask = 32'h7F;
        16'h0048, 16'h004C, 16'h0050, 16'h0054, 16'h0058, 16'h005C: r.mask = '1;
        16'h0060: r.mask = 32'hFFFF;
        A_CNT_SEL: r.mask = 32'h000F_03FF;
        A_CNT_DATA: r.kind = K_CNT_DATA;
        A_FREE: r.kind = K_FREE;
        A_ERR_STATUS: r.kind = K_ERR_STATUS;
        A_ERR_ADDR_LO, A_ERR_ADDR_HI, A_ERR_COUNT, A_DROP_COUNT: r.kind = K_ERR_RO;
        default: r.kind = K_UNMAPPED;
      endcase
    end else if ((word[15:12] == 4'h1 || word[15:12] == 4'h2) && word[11:9] == 3'd0) begin
      logic sq;
      sq = (word[15:12] == 4'h1);
      r.queue = int'(word[8:5]);
      case (word[4:2])
        3'd0: begin
          r.kind = sq ? K_SQ_FIXED : K_CQ_FIXED;
          r.mask = sq ? 32'hFFFF_FFC0 : 32'hFFFF_FFF0;
        end
        3'd1: begin
          r.kind = sq ? K_SQ_FIXED : K_CQ_FIXED;
          r.mask = '1;
        end
        3'd2: begin
          r.kind = sq ? K_SQ_FIXED : K_CQ_FIXED;
          r.mask = 32'h1F;
        end
        3'd3: begin
          r.kind = sq ? K_SQ_STORE : K_CQ_STORE;
          r.mask = sq ? 32'hFF : 32'hFFFF_00FF;
        end
        3'd4: begin
          r.kind = sq ? K_SQ_CTRL : K_CQ_CTRL;
          r.mask = sq ? 32'h1 : 32'h3;
        end
        3'd5: begin
          r.kind = sq ? K_SQ_TAIL : K_CQ_HEAD;
          r.mask = 32'hFFFF;
        end
        3'd6: r.kind = sq ? K_SQ_HEAD : K_CQ_TAIL;
        default: r.kind = sq ? K_SQ_STATUS : K_CQ_STATUS;
      endcase
    end
    return r;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic logic [15:0] size_mask(logic [31:0] log2_size);
    logic [15:0] m;
    for (int b = 0; b < 16; b++) m[b] = (b < log2_size[4:0]);
    return m;
  endfunction

  function automatic logic [31:0] model_value(logic [15:0] addr);
    logic [15:0] word;
    word = {addr[15:2], 2'b00};
    return model.exists(word) ? model[word] : 32'h0;
  endfunction

  // host memory error model
  logic err_valid = 1'b0;
  logic [31:0] err_status = '0;
  logic [63:0] err_addr = '0;
  logic [31:0] err_count = '0;
  logic [31:0] drop_total = '0;

  function automatic void model_reset();
    model.delete();
    cmd_error  = 1'b0;
    err_valid  = 1'b0;
    err_status = '0;
    err_addr   = '0;
    err_count  = '0;
    drop_total = '0;
    foreach (mapped[i]) begin
      reg_info_t r;
      r = info(mapped[i]);
      model[mapped[i]] = r.reset_value;
    end
  endfunction

  function automatic logic [15:0] queue_reg(logic sq, int unsigned queue, int unsigned slot);
    return (sq ? 16'h1000 : 16'h2000) + 16'(32 * queue + 4 * slot);
  endfunction

  function automatic logic staged_ok();
    int unsigned nranks, rank, chunk, window, quota;
    nranks = model_value(A_NRANKS);
    rank   = model_value(A_RANK);
    chunk  = model_value(A_CHUNK);
    window = model_value(A_WINDOW);
    quota  = model_value(A_QUOTA);
    return nranks >= 1 && nranks <= 4096 && rank < nranks && chunk <= 4 && window >= 2 &&
        window <= 32 && (window << chunk) <= 256 && quota <= 64;
  endfunction

  // expected responses: DECERR for unmapped, SLVERR for a write to a read-only register
  function automatic logic [1:0] read_resp(logic [15:0] addr);
    return (info(addr).kind == K_UNMAPPED) ? 2'b11 : 2'b00;
  endfunction

  function automatic logic [1:0] write_resp(logic [15:0] addr);
    case (info(
        addr
    ).kind)
      K_UNMAPPED: return 2'b11;
      K_CONST, K_STATUS, K_COMM_STATUS, K_CNT_DATA, K_SQ_HEAD, K_CQ_TAIL, K_FREE, K_ERR_RO,
          K_SQ_STATUS, K_CQ_STATUS:
      return 2'b10;
      default: return 2'b00;
    endcase
  endfunction

  // expected read value, for registers the model can predict
  function automatic logic [31:0] expected(logic [15:0] addr);
    reg_info_t r;
    r = info(addr);
    case (r.kind)
      K_UNMAPPED, K_COMM_CMD: return 32'h0;
      K_STATUS: begin
        logic [31:0] v;
        v = '0;
        v[0] = init_done;
        v[1] = idle;
        v[2] = model_value(A_CONTROL) != 0 && idle;
        v[3] = comm_busy;
        v[4] = err_valid;
        v[14:8] = live_count;
        return v;
      end
      K_COMM_STATUS: return {30'd0, cmd_error, comm_busy};
      K_SQ_HEAD: return 32'(sq_head[r.queue]);
      K_CQ_TAIL: return 32'(cq_tail[r.queue]);
      K_SQ_STATUS: return 32'(sq_error[r.queue]);
      K_CQ_STATUS: return 32'(cq_error[r.queue]);
      K_FREE: return {9'd0, free_blocks, 7'd0, free_pages};
      K_ERR_STATUS: return err_status;
      K_ERR_RO: begin
        case ({
          addr[15:2], 2'b00
        })
          A_ERR_ADDR_LO: return err_addr[31:0];
          A_ERR_ADDR_HI: return err_addr[63:32];
          A_ERR_COUNT: return err_count;
          default: return drop_total;
        endcase
      end
      default: return model_value(addr);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // communicator table and counter models

  int unsigned comm_ready_pct = 50;
  int unsigned comm_done_min = 0;
  int unsigned comm_done_max = 16;
  int unsigned done_count = 0;
  int comm_done_timer = -1;
  erm_comm_cmd_t cmd_seen[$];

  assign comm_busy = comm_cmd_valid || (comm_done_timer >= 0);

  always @(posedge clk) begin
    comm_cmd_done <= 1'b0;
    if (!rst_n) begin
      comm_done_timer = -1;
    end else if (comm_done_timer == 0) begin
      comm_cmd_done <= 1'b1;
      done_count++;
      comm_done_timer = -1;
    end else if (comm_done_timer > 0) begin
      comm_done_timer--;
    end
    if (comm_cmd_valid && comm_cmd_ready) begin
      cmd_seen.push_back(comm_cmd);
      comm_done_timer = $urandom_range(comm_done_min, comm_done_max - 1);
    end
    comm_cmd_ready <= ($urandom_range(1, 100) <= comm_ready_pct);
  end

  int cnt_timer = -1;
  comm_id_t cnt_comm_seen;
  cnt_idx_e cnt_idx_seen;

  function automatic logic [31:0] counter_value(comm_id_t comm, logic [3:0] idx);
    return {4'hA, idx, 6'd0, comm, 8'h5C};
  endfunction

  // neither model answers a request from before a reset
  always @(posedge clk) begin
    cnt_rsp_valid <= 1'b0;
    if (!rst_n) begin
      cnt_timer = -1;
    end else if (cnt_timer == 0) begin
      cnt_rsp_valid <= 1'b1;
      cnt_rsp_data  <= counter_value(cnt_comm_seen, cnt_idx_seen);
      cnt_timer = -1;
    end else if (cnt_timer > 0) begin
      cnt_timer--;
    end
    if (cnt_rd_valid && cnt_rd_ready) begin
      cnt_comm_seen = cnt_rd_comm;
      cnt_idx_seen = cnt_rd_idx;
      cnt_timer = $urandom_range(0, 6);
    end
    cnt_rd_ready <= ($urandom_range(0, 1) == 1) && (cnt_timer < 0);
  end

  // doorbell monitor
  erm_db_t sq_db_seen[$];
  erm_db_t cq_db_seen[$];

  int unsigned restart_seen[$];

  always @(negedge clk) begin
    if (sq_db.valid) sq_db_seen.push_back(sq_db);
    if (cq_db.valid) cq_db_seen.push_back(cq_db);
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      if (sq_restart[r]) restart_seen.push_back(r);
    end
  end

  // bus ready pressure
  always @(posedge clk) begin
    bready <= ($urandom_range(1, 100) <= b_ready_pct);
    rready <= ($urandom_range(1, 100) <= r_ready_pct);
  end

  // ---------------------------------------------------------------------------
  // bus master

  task automatic gap();
    repeat ($urandom_range(0, max_gap)) @(posedge clk);
  endtask

  task automatic bus_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int unsigned order;
    order = $urandom_range(0, 2);
    fork
      begin
        if (order == 1) gap();
        awaddr  <= addr;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
        awaddr  <= 'x;
      end
      begin
        if (order == 0) gap();
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
        wdata  <= 'x;
      end
    join
    do @(posedge clk); while (!(bvalid && bready));
    if (bresp != write_resp(addr)) begin
      $error("write %h: response %0d, expected %0d", addr, bresp, write_resp(addr));
      errors++;
    end
    writes++;
  endtask

  task automatic bus_read(logic [15:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    araddr  <= 'x;
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    if (rresp != read_resp(addr)) begin
      $error("read %h: response %0d, expected %0d", addr, rresp, read_resp(addr));
      errors++;
    end
    reads++;
  endtask

  // write through the model
  task automatic model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    reg_info_t r;
    logic [31:0] merged;
    logic enabled;
    int unsigned sq_before;
    int unsigned cq_before;
    r = info(addr);
    merged = (model_value(addr) & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    merged &= r.mask;
    sq_before = sq_db_seen.size();
    cq_before = cq_db_seen.size();
    restart_seen.delete();
    bus_write(addr, data, strb);
    if (restart_seen.size() != ((r.kind == K_SQ_CTRL) ? 1 : 0) ||
        (restart_seen.size() == 1 && restart_seen[0] != r.queue)) begin
      $error("write %h: %0d restart pulses", addr, restart_seen.size());
      errors++;
    end
    case (r.kind)
      K_STORE, K_SQ_STORE, K_CQ_STORE: model[{addr[15:2], 2'b00}] = merged;
      K_SQ_FIXED: begin
        if (model_value(queue_reg(1, r.queue, 4)) % 2 == 0) model[{addr[15:2], 2'b00}] = merged;
      end
      K_CQ_FIXED: begin
        if (model_value(queue_reg(0, r.queue, 4)) % 2 == 0) model[{addr[15:2], 2'b00}] = merged;
      end
      K_ERR_STATUS: begin
        err_valid  = 1'b0;
        err_status = '0;
        err_addr   = '0;
      end
      K_SQ_CTRL: begin
        model[{addr[15:2], 2'b00}] = merged;
        if (merged[0] == 0) model[queue_reg(1, r.queue, 5)] = 0;
      end
      K_CQ_CTRL: begin
        model[{addr[15:2], 2'b00}] = merged;
        if (merged[0] == 0) model[queue_reg(0, r.queue, 5)] = 0;
      end
      K_SQ_TAIL, K_CQ_HEAD: begin
        logic sq;
        sq = (r.kind == K_SQ_TAIL);
        enabled = model_value(queue_reg(sq, r.queue, 4)) % 2 != 0;
        // the pulse leaves one cycle after the write, before B can be seen
        if (enabled) begin
          logic [15:0] value;
          erm_db_t seen;
          value = merged[15:0] & size_mask(model_value(queue_reg(sq, r.queue, 2)));
          model[{addr[15:2], 2'b00}] = 32'(value);
          if ((sq ? sq_db_seen.size() - sq_before : cq_db_seen.size() - cq_before) != 1) begin
            $error("doorbell %h: no single pulse", addr);
            errors++;
          end else begin
            seen = sq ? sq_db_seen[$] : cq_db_seen[$];
            if (seen.index != 5'(r.queue) || seen.value != value) begin
              $error("doorbell %h: index %0d value %h, expected %0d %h", addr, seen.index,
                     seen.value, r.queue, value);
              errors++;
            end
          end
        end else if (sq_db_seen.size() != sq_before || cq_db_seen.size() != cq_before) begin
          $error("doorbell %h: pulse on a disabled ring", addr);
          errors++;
        end
      end
      default: ;
    endcase
    if (r.kind != K_SQ_TAIL && r.kind != K_CQ_HEAD &&
        (sq_db_seen.size() != sq_before || cq_db_seen.size() != cq_before)) begin
      $error("write %h: stray doorbell", addr);
      errors++;
    end
    check_outputs();
  endtask

  task automatic check_read(logic [15:0] addr);
    logic [31:0] value;
    logic [31:0] want;
    reg_info_t r;
    r = info(addr);
    bus_read(addr, value);
    if (r.kind == K_CNT_DATA) begin
      want = counter_value(model_value(A_CNT_SEL) & 32'h3FF, 4'(model_value(A_CNT_SEL) >> 16));
      counter_reads++;
    end else begin
      want = expected(addr);
    end
    if (value !== want) begin
      $error("read %h: %h, expected %h", addr, value, want);
      errors++;
    end
  endtask

  // settings outputs against the model
  function automatic void check_outputs();
    erm_ctl_t want_ctl;
    want_ctl.quiesce = model_value(A_CONTROL) != 0;
    want_ctl.watchdog_limit = model_value(A_WATCHDOG);
    want_ctl.drain_quiet = model_value(A_DRAIN);
    want_ctl.retry_holdoff = 16'(model_value(A_HOLDOFF));
    if (all_ctl !== want_ctl) begin
      $error("regs_all_ctl %p, expected %p", all_ctl, want_ctl);
      errors++;
    end
    for (int unsigned q = 0; q < 16; q++) begin
      erm_sq_cfg_t s;
      erm_cq_cfg_t c;
      logic [4:0] log2_size;
      s.enable = model_value(queue_reg(1, q, 4)) != 0;
      s.weight = 8'(model_value(queue_reg(1, q, 3)));
      log2_size = 5'(model_value(queue_reg(1, q, 2)));
      s.log2_size = log2_size > 16 ? 5'd16 : log2_size;
      s.base = {model_value(queue_reg(1, q, 1)), model_value(queue_reg(1, q, 0))};
      if (sq_cfg[q] !== s) begin
        $error("regs_sq_cfg[%0d] %p, expected %p", q, sq_cfg[q], s);
        errors++;
      end
      c.enable = model_value(queue_reg(0, q, 4)) & 1;
      c.mod_count = 8'(model_value(queue_reg(0, q, 3)));
      c.mod_timer = 16'(model_value(queue_reg(0, q, 3)) >> 16);
      log2_size = 5'(model_value(queue_reg(0, q, 2)));
      c.log2_size = log2_size > 16 ? 5'd16 : log2_size;
      c.base = {model_value(queue_reg(0, q, 1)), model_value(queue_reg(0, q, 0))};
      c.irq_enable = model_value(queue_reg(0, q, 4)) >> 1;
      if (cq_cfg[q] !== c) begin
        $error("regs_cq_cfg[%0d] %p, expected %p", q, cq_cfg[q], c);
        errors++;
      end
    end
  endfunction

  // COMM_CMD write and its outcome
  task automatic comm_command(logic [1:0] op, logic [3:0] strb = 4'hF);
    int unsigned count_before;
    logic refuse;
    logic sends;
    logic [1:0] effective;
    effective = strb[0] ? op : 2'd0;
    count_before = cmd_seen.size();
    refuse = (effective == 2'd1) && !staged_ok();
    sends = (effective == 2'd2) || ((effective == 2'd1) && !refuse);
    bus_write(A_COMM_CMD, {$urandom, op}, strb);
    cmd_error = refuse;
    if (refuse) refusals++;
    // wait for the table to finish, so later status reads see it idle
    while (comm_busy) @(posedge clk);
    @(posedge clk);
    if (cmd_seen.size() != count_before + (sends ? 1 : 0)) begin
      $error("COMM_CMD %0d: %0d commands sent, expected %0d", effective,
             cmd_seen.size() - count_before, sends);
      errors++;
    end else if (sends) begin
      erm_comm_cmd_t c;
      c = cmd_seen[$];
      commands++;
      if (c.op != comm_cmd_op_e'(effective) || c.comm != comm_id_t'(model_value(
              A_COMM_ID
          )) || c.entry.nranks != nranks_t'(model_value(
              A_NRANKS
          )) || c.entry.rank != rank_t'(model_value(
              A_RANK
          )) || c.entry.chunk_code != chunk_code_e'(model_value(
              A_CHUNK
          )) || c.entry.window != 6'(model_value(
              A_WINDOW
          )) || c.entry.hd_threshold != model_value(
              A_HD
          ) || c.entry.quota_blocks != 7'(model_value(
              A_QUOTA
          ))) begin
        $error("COMM_CMD: command %p does not match the staged entry", c);
        errors++;
      end
      for (int unsigned h = 0; h < N_PARTNERS; h++) begin
        if (c.entry.handles[h] != 16'(model_value(
                A_HANDLE + 16'(4 * (h / 2))
            ) >> (16 * (h % 2)))) begin
          $error("COMM_CMD: handle %0d is %h", h, c.entry.handles[h]);
          errors++;
        end
      end
    end
  endtask

  // a valid staged entry, then one field out of range per case
  task automatic staged_entry(int unsigned nranks, int unsigned rank, int unsigned chunk,
                              int unsigned window, int unsigned quota);
    model_write(A_NRANKS, nranks);
    model_write(A_RANK, rank);
    model_write(A_CHUNK, chunk);
    model_write(A_WINDOW, window);
    model_write(A_QUOTA, quota);
  endtask

  task automatic range_checks();
    int unsigned cases[16][5] = '{
        '{4096, 4095, 0, 32, 64},
        '{1, 0, 4, 16, 0},
        '{3, 2, 3, 32, 10},
        '{0, 0, 0, 2, 0},
        '{4097, 0, 0, 2, 0},
        '{8, 8, 0, 2, 0},
        '{8, 9, 0, 2, 0},
        '{8, 1, 5, 2, 0},
        '{8, 1, 7, 2, 0},
        '{8, 1, 0, 1, 0},
        '{8, 1, 0, 33, 0},
        '{8, 1, 0, 0, 0},
        '{8, 1, 4, 17, 0},
        '{8, 1, 1, 32, 0},
        '{8, 1, 0, 2, 65},
        '{8, 1, 0, 2, 127}
    };
    foreach (cases[i]) begin
      staged_entry(cases[i][0], cases[i][1], cases[i][2], cases[i][3], cases[i][4]);
      comm_command(2'd1);
      check_read(A_COMM_STATUS);
    end
    // a refused write leaves ERROR set until the next COMM_CMD of any kind
    staged_entry(0, 0, 0, 2, 0);
    comm_command(2'd1);
    check_read(A_COMM_STATUS);
    model_write(A_COMM_ID, 32'h155);
    check_read(A_COMM_STATUS);
    comm_command(2'd0);
    check_read(A_COMM_STATUS);
    comm_command(2'd1);
    comm_command(2'd2);
    check_read(A_COMM_STATUS);
  endtask

  // a second COMM_CMD is answered only after the first one's done
  task automatic busy_hold();
    comm_ready_pct = 100;
    comm_done_min = 15;
    r_ready_pct = 100;
    b_ready_pct = 100;
    repeat (20) begin
      int unsigned dones;
      model_write(A_COMM_ID, $urandom_range(0, 1023));
      dones = done_count;
      bus_write(A_COMM_CMD, 32'd2);
      check_read(A_COMM_STATUS);
      check_read(A_STATUS);
      bus_write(A_COMM_CMD, 32'd2);
      if (done_count == dones) begin
        $error("second COMM_CMD answered before the first was done");
        errors++;
      end
      cmd_error = 1'b0;
      while (comm_busy) @(posedge clk);
    end
    comm_ready_pct = 50;
    comm_done_min = 0;
    r_ready_pct = 60;
    b_ready_pct = 60;
  endtask

  // a write and a read of one register presented together: the read sees the write
  task automatic same_cycle();
    repeat (20) begin
      logic [31:0] data;
      logic [31:0] value;
      data = $urandom;
      awaddr  <= A_HD;
      awvalid <= 1'b1;
      wdata   <= data;
      wstrb   <= 4'hF;
      wvalid  <= 1'b1;
      araddr  <= A_HD;
      arvalid <= 1'b1;
      fork
        begin
          do @(posedge clk); while (!awready);
          awvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!arready);
          arvalid <= 1'b0;
        end
      join
      fork
        do @(posedge clk); while (!(bvalid && bready));
        begin
          do @(posedge clk); while (!(rvalid && rready));
          value = rdata;
        end
      join
      model[A_HD] = data;
      if (value != data) begin
        $error("read with a write of the same register: %h, expected %h", value, data);
        errors++;
      end
    end
  endtask

  // host memory error record, counts and the error interrupt
  int unsigned irq_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && err_irq) irq_pulses++;
  end

  task automatic error_event(logic [1:0] count, logic write, logic decerr, err_client_e client,
                             logic [3:0] index, logic [63:0] addr);
    @(negedge clk);
    dma_err.count  = count;
    dma_err.write  = write;
    dma_err.decerr = decerr;
    dma_err.client = client;
    dma_err.index  = index;
    dma_err.addr   = addr;
    @(negedge clk);
    dma_err = '0;
    err_count += 32'(count);
    if (!err_valid) begin
      err_valid  = 1'b1;
      err_status = {20'd0, index, 1'b0, 3'(client), count > 1, decerr, write, 1'b1};
      err_addr   = addr;
    end else begin
      err_status[3] = 1'b1;
    end
  endtask

  task automatic check_errors();
    check_read(A_ERR_STATUS);
    check_read(A_ERR_ADDR_LO);
    check_read(A_ERR_ADDR_HI);
    check_read(A_ERR_COUNT);
    check_read(A_DROP_COUNT);
    check_read(A_STATUS);
  endtask

  task automatic host_errors();
    int unsigned irq_before;
    check_errors();
    error_event(2'd1, 1'b0, 1'b0, ERR_CLIENT_LOAD, 4'd0, 64'h0000_0001_0001_0800);
    check_errors();
    error_event(2'd1, 1'b1, 1'b1, ERR_CLIENT_CPL, 4'd9, 64'h0000_0000_0000_2000);
    check_errors();
    model_write(A_ERR_STATUS, 32'd0);
    check_errors();
    error_event(2'd2, 1'b1, 1'b1, ERR_CLIENT_HOSTWR, 4'd0, 64'hFFFF_0000_1234_5680);
    check_errors();
    model_write(A_ERR_STATUS, 32'hFFFF_FFFF);
    error_event(2'd1, 1'b0, 1'b1, ERR_CLIENT_FETCH, 4'd15, 64'h40);
    check_errors();

    // completion drops, one or two a cycle
    repeat (5) begin
      @(negedge clk);
      drop_count = 2'($urandom_range(1, 2));
      drop_total += 32'(drop_count);
      @(negedge clk);
      drop_count = '0;
    end
    check_errors();

    // a ring or queue entering its error state pulses the line only with queue 0's enable
    sq_error <= '0;
    cq_error <= '0;
    repeat (3) @(posedge clk);
    model_write(queue_reg(0, 0, 4), 32'h0);
    irq_before = irq_pulses;
    sq_error <= 16'h0010;
    repeat (4) @(posedge clk);
    if (irq_pulses != irq_before) begin
      $error("error interrupt with queue 0's interrupt enable clear");
      errors++;
    end
    model_write(queue_reg(0, 0, 4), 32'h2);
    irq_before = irq_pulses;
    cq_error <= 16'h0100;
    repeat (4) @(posedge clk);
    sq_error <= 16'h0011;
    cq_error <= 16'h0101;
    repeat (4) @(posedge clk);
    sq_error <= 16'h0001;
    repeat (4) @(posedge clk);
    if (irq_pulses != irq_before + 2) begin
      $error("%0d error interrupts, expected 2", irq_pulses - irq_before);
      errors++;
    end
    check_read(queue_reg(1, 4, 7));
    check_read(queue_reg(0, 8, 7));
    sq_error <= '0;
    cq_error <= '0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // random traffic

  function automatic logic [15:0] random_address();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return mapped[$urandom_range(0, mapped.size()-1)];
    if (pick < 55) return 16'h1000 + 16'($urandom_range(0, 16 * 32 - 1) & ~3);
    if (pick < 70) return 16'h2000 + 16'($urandom_range(0, 16 * 32 - 1) & ~3);
    if (pick < 80) return 16'($urandom_range(0, 255)) & 16'hFFFC;
    return 16'($urandom);
  endfunction

  task automatic random_op();
    logic [15:0] addr;
    reg_info_t r;
    int unsigned pick;
    pick = $urandom_range(0, 99);
    addr = random_address();
    r = info(addr);
    init_done <= $urandom_range(0, 1);
    idle <= $urandom_range(0, 1);
    live_count <= 7'($urandom_range(0, 64));
    free_pages <= npages_t'($urandom_range(0, 256));
    free_blocks <= 7'($urandom_range(0, 64));
    sq_error <= 16'($urandom);
    cq_error <= 16'($urandom);
    @(posedge clk);
    @(posedge clk);
    if (pick >= 90) begin
      // a legal staged entry and its shadow write
      int unsigned chunk;
      int unsigned nranks;
      chunk  = $urandom_range(0, 4);
      nranks = $urandom_range(1, 4096);
      staged_entry(nranks, $urandom_range(0, nranks - 1), chunk, $urandom_range(
                   2, 256 >> chunk > 32 ? 32 : 256 >> chunk), $urandom_range(0, 64));
      model_write(A_COMM_ID, $urandom);
      model_write(A_HANDLE + 16'(4 * $urandom_range(0, 6)), $urandom);
      comm_command(2'd1);
    end else if (pick >= 82) begin
      model_write(A_CNT_SEL, $urandom);
      check_read(A_CNT_DATA);
    end else if (pick < 45) begin
      logic [31:0] data;
      data = $urandom;
      // keep ring sizes small enough to see the tail masks at work
      if (r.kind == K_SQ_FIXED || r.kind == K_CQ_FIXED) begin
        if (addr[4:2] == 3'd2) data = $urandom_range(0, 20);
      end
      if (r.kind == K_COMM_CMD) comm_command(data[1:0], 4'($urandom));
      else model_write(addr, data, 4'($urandom_range(1, 15)));
    end else if (pick < 55) begin
      // write and read in flight together, on different registers
      logic [15:0] other;
      other = random_address();
      if (addr[15:5] == other[15:5] || info(other).kind == K_COMM_CMD || r.kind == K_COMM_CMD)
        return;
      fork
        model_write(other, $urandom);
        check_read(addr);
      join
    end else begin
      check_read(addr);
    end
  endtask

  // ---------------------------------------------------------------------------

  task automatic check_all_registers();
    foreach (mapped[i]) check_read(mapped[i]);
  endtask

  initial begin
    for (int a = 0; a < 256; a += 4) begin
      if (info(16'(a)).kind != K_UNMAPPED) mapped.push_back(16'(a));
    end
    for (int q = 0; q < 16; q++) begin
      for (int s = 0; s < 8; s++) begin
        mapped.push_back(queue_reg(1, q, s));
        mapped.push_back(queue_reg(0, q, s));
      end
    end
    model_reset();

    for (int q = 0; q < 16; q++) begin
      sq_head[q] = 16'($urandom);
      cq_tail[q] = 16'($urandom);
    end
    init_done = 1'b0;
    idle = 1'b1;
    live_count = '0;
    free_pages = '0;
    free_blocks = '0;
    sq_error = '0;
    cq_error = '0;
    drop_count = '0;
    dma_err = '0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    comm_cmd_ready = 1'b0;
    comm_cmd_done = 1'b0;
    cnt_rd_ready = 1'b0;
    cnt_rsp_valid = 1'b0;

    // an access in the first cycle after reset
    repeat (4) @(posedge clk);
    awaddr  <= A_WATCHDOG;
    awvalid <= 1'b1;
    wdata   <= 32'h1234_5678;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= A_ID;
    arvalid <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!awready || !wready || !arready) begin
      $error("first cycle after reset: ready %b%b%b", awready, wready, arready);
      errors++;
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    fork
      do @(posedge clk); while (!(bvalid && bready));
      begin
        do @(posedge clk); while (!(rvalid && rready));
        if (rdata != 32'h4552_4D01) begin
          $error("first read: %h", rdata);
          errors++;
        end
      end
    join
    model[A_WATCHDOG] = 32'h1234_5678;
    check_read(A_WATCHDOG);

    // reset values
    model_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_all_registers();
    check_outputs();

    // bus pressure corners, then random traffic
    b_ready_pct = 100;
    r_ready_pct = 100;
    max_gap = 0;
    repeat (200) random_op();
    b_ready_pct = 10;
    r_ready_pct = 10;
    max_gap = 6;
    repeat (200) random_op();
    b_ready_pct = 60;
    r_ready_pct = 60;
    max_gap = 3;

    range_checks();
    same_cycle();
    busy_hold();
    host_errors();
    repeat (RANDOM_OPS) random_op();
    check_all_registers();

    // reset in the middle of a write and of a read
    fork
      begin
        awaddr  <= A_DRAIN;
        awvalid <= 1'b1;
        @(posedge clk);
        awvalid <= 1'b0;
      end
      begin
        araddr  <= A_CNT_DATA;
        arvalid <= 1'b1;
        @(posedge clk);
        arvalid <= 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (awready || wready || arready || bvalid || rvalid) begin
      $error("bus active in reset");
      errors++;
    end
    rst_n <= 1'b1;
    model_reset();
    @(posedge clk);
    check_all_registers();
    repeat (300) random_op();
    check_all_registers();

    $display(
        "TEST tb_regs %s: %0d writes, %0d reads, %0d commands, %0d refused, %0d counter reads, %0d errors",
        errors == 0 ? "PASS" : "FAIL", writes, reads, commands, refusals, counter_reads, errors);
    $finish;
  end

endmodule
