// Register file and AXI4-Lite slave of the engine.
//
// The write channel captures AW and W in holding registers in any order and
// executes the write once both are there and the previous B has been taken.
// Reads are decoded one cycle after AR and answered from a registered mux, or
// from the counter unit for CNT_DATA. Ring and queue registers live in
// erm_regs_queues, which also raises the doorbell pulses. Unmapped addresses
// answer DECERR and writes to read-only registers SLVERR, with no effect.
module erm_regs
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // settings
    output erm_ctl_t                  regs_all_ctl,
    output erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    output erm_db_t                   regs_sq_db,
    output logic        [N_RINGS-1:0] regs_sq_restart,
    input  ring_idx_t   [N_RINGS-1:0] sq_regs_head,
    input  logic        [N_RINGS-1:0] sq_regs_error,
    output erm_cq_cfg_t [   N_CQ-1:0] regs_cq_cfg,
    output erm_db_t                   regs_cq_db,
    input  ring_idx_t   [   N_CQ-1:0] cq_regs_tail,
    input  logic        [   N_CQ-1:0] cq_regs_error,
    input  logic        [        1:0] cq_regs_drop_count,

    // host memory errors and their interrupt on queue 0's line
    input  erm_host_err_t dma_regs_err,
    output logic          regs_top_err_irq,

    // communicator register commands
    output logic          regs_comm_cmd_valid,
    input  logic          comm_regs_cmd_ready,
    output erm_comm_cmd_t regs_comm_cmd,
    input  logic          comm_regs_cmd_done,

    // counter window
    output logic                 regs_cnt_rd_valid,
    input  logic                 cnt_regs_rd_ready,
    output comm_id_t             regs_cnt_rd_comm,
    output cnt_idx_e             regs_cnt_rd_idx,
    input  logic                 cnt_regs_rd_rsp_valid,
    input  logic     [CNT_W-1:0] cnt_regs_rd_rsp_data,

    // status
    input logic                  all_regs_init_done,
    input logic                  seq_regs_idle,
    input logic    [    CTX_W:0] seq_regs_live_count,
    input npages_t               scr_regs_free_pages,
    input logic    [QUOTA_W-1:0] uxp_regs_free_blocks
);

  typedef logic [AXIL_DATA_W-1:0] word_t;
  typedef logic [AXIL_ADDR_W-1:0] reg_addr_t;

  // global register offsets
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_BUILD = 16'h0004;
  localparam reg_addr_t REG_STATUS = 16'h0008;
  localparam reg_addr_t REG_CONTROL = 16'h000C;
  localparam reg_addr_t REG_WATCHDOG_LIMIT = 16'h0010;
  localparam reg_addr_t REG_DRAIN_QUIET = 16'h0014;
  localparam reg_addr_t REG_RETRY_HOLDOFF = 16'h0018;
  localparam reg_addr_t REG_COMM_ID = 16'h0020;
  localparam reg_addr_t REG_COMM_CMD = 16'h0024;
  localparam reg_addr_t REG_COMM_STATUS = 16'h0028;
  localparam reg_addr_t REG_STAGE_NRANKS = 16'h0030;
  localparam reg_addr_t REG_STAGE_RANK = 16'h0034;
  localparam reg_addr_t REG_STAGE_CHUNK = 16'h0038;
  localparam reg_addr_t REG_STAGE_WINDOW = 16'h003C;
  localparam reg_addr_t REG_STAGE_HD_THRESH = 16'h0040;
  localparam reg_addr_t REG_STAGE_QUOTA = 16'h0044;
  localparam reg_addr_t REG_STAGE_HANDLE = 16'h0048;
  localparam reg_addr_t REG_CNT_SEL = 16'h0080;
  localparam reg_addr_t REG_CNT_DATA = 16'h0084;
  localparam reg_addr_t REG_FREE_COUNT = 16'h0090;
  localparam reg_addr_t REG_HOST_ERR_STATUS = 16'h00A0;
  localparam reg_addr_t REG_HOST_ERR_ADDR_LO = 16'h00A4;
  localparam reg_addr_t REG_HOST_ERR_ADDR_HI = 16'h00A8;
  localparam reg_addr_t REG_HOST_ERR_COUNT = 16'h00AC;
  localparam reg_addr_t REG_CPL_DROP_COUNT = 16'h00B0;

  localparam int unsigned HANDLE_REGS = (N_PARTNERS + 1) / 2;
  localparam word_t ID_VALUE = 32'h4552_4D01;
  localparam word_t WATCHDOG_LIMIT_RESET = 32'h0010_0000;
  localparam word_t DRAIN_QUIET_RESET = 32'd4096;
  localparam logic [15:0] RETRY_HOLDOFF_RESET = 16'd64;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // staged entry limits
  localparam nranks_t STAGE_NRANKS_MAX = nranks_t'(MAX_RANKS);
  localparam logic [2:0] STAGE_CHUNK_MAX = 3'(CHUNK_16K);
  localparam logic [WINDOW_W-1:0] STAGE_WINDOW_MIN = 6'd2;
  localparam logic [WINDOW_W-1:0] STAGE_WINDOW_MAX = 6'd32;
  localparam logic [QUOTA_W-1:0] STAGE_QUOTA_MAX = 7'd64;
  localparam int unsigned WINDOW_KIB_W = WINDOW_W + 4;
  localparam logic [WINDOW_KIB_W-1:0] STAGE_WINDOW_KIB_MAX = 10'd256;

  function automatic word_t merge_bytes(word_t old_value, word_t new_value, logic [3:0] strobe);
    word_t merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // global map, by word index below 0x100
  function automatic logic global_mapped(logic [7:2] word);
    return (word <= REG_RETRY_HOLDOFF[7:2]) ||
        ((word >= REG_COMM_ID[7:2]) && (word <= REG_COMM_STATUS[7:2])) ||
        ((word >= REG_STAGE_NRANKS[7:2]) && (word < 6'(REG_STAGE_HANDLE[7:2] + HANDLE_REGS))) ||
        (word == REG_CNT_SEL[7:2]) || (word == REG_CNT_DATA[7:2]) ||
        (word == REG_FREE_COUNT[7:2]) ||
        ((word >= REG_HOST_ERR_STATUS[7:2]) && (word <= REG_CPL_DROP_COUNT[7:2]));
  endfunction

  function automatic logic global_readonly(logic [7:2] word);
    return (word == REG_ID[7:2]) || (word == REG_BUILD[7:2]) || (word == REG_STATUS[7:2]) ||
        (word == REG_COMM_STATUS[7:2]) || (word == REG_CNT_DATA[7:2]) ||
        (word == REG_FREE_COUNT[7:2]) ||
        ((word >= REG_HOST_ERR_ADDR_LO[7:2]) && (word <= REG_CPL_DROP_COUNT[7:2]));
  endfunction

  // write channel
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:2] aw_addr_q;
  logic w_held_q;
  word_t w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic [1:0] wr_resp;
  logic wr_stall;
  logic wr_fire;

  // read channel
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:2] ar_addr_q;
  logic r_valid_q;
  word_t r_data_q;
  logic cnt_req_q;
  logic cnt_wait_q;
  comm_id_t cnt_comm_q;
  cnt_idx_e cnt_idx_q;
  logic rd_decode;
  logic rd_is_cnt;
  logic rd_mapped;
  logic [1:0] r_resp_q;
  word_t rd_word;
  word_t queue_rd_word;
  logic queue_wr_mapped;
  logic queue_wr_readonly;
  logic queue_rd_mapped;

  // host memory errors, free counts and the error interrupt
  logic err_valid_q;
  logic err_write_q;
  logic err_decerr_q;
  logic err_more_q;
  err_client_e err_client_q;
  logic [3:0] err_index_q;
  addr_t err_addr_q;
  word_t err_count_q;
  word_t drop_count_q;
  logic err_clear;
  npages_t free_pages_q;
  logic [QUOTA_W-1:0] free_blocks_q;
  logic [N_RINGS-1:0] sq_error_q;
  logic [N_CQ-1:0] cq_error_q;
  logic err_irq_q;

  // global registers
  logic quiesce_q;
  word_t watchdog_limit_q;
  word_t drain_quiet_q;
  logic [15:0] retry_holdoff_q;
  comm_id_t comm_id_q;
  nranks_t stage_nranks_q;
  rank_t stage_rank_q;
  logic [2:0] stage_chunk_q;
  logic [WINDOW_W-1:0] stage_window_q;
  logic [31:0] stage_hd_thresh_q;
  logic [QUOTA_W-1:0] stage_quota_q;
  handle_t [N_PARTNERS-1:0] stage_handle_q;
  comm_id_t cnt_sel_comm_q;
  logic [CNT_IDX_W-1:0] cnt_sel_idx_q;

  // register commands
  logic cmd_valid_q;
  logic cmd_wait_q;
  comm_cmd_op_e cmd_op_q;
  logic cmd_error_q;
  logic cmd_busy;
  logic [1:0] cmd_write_op;
  logic stage_ok;
  logic [WINDOW_KIB_W-1:0] stage_window_kib;

  // write decode
  logic wr_global;
  logic wr_queue;
  logic wr_comm_cmd;
  logic wr_stage;
  word_t wr_merged;
  word_t wr_handle_old;

  assign wr_global = (aw_addr_q[AXIL_ADDR_W-1:8] == '0);
  assign wr_comm_cmd = (aw_addr_q[7:2] == REG_COMM_CMD[7:2]) && wr_global;
  assign wr_stage = wr_global && (aw_addr_q[7:2] >= REG_COMM_ID[7:2]) &&
      (aw_addr_q[7:2] < REG_CNT_SEL[7:2]) && !wr_comm_cmd;
  assign wr_queue = !wr_global;

  // only mapped, writable registers take a write
  always_comb begin
    if (wr_global) begin
      wr_resp = !global_mapped(aw_addr_q[7:2]) ? RESP_DECERR :
          global_readonly(aw_addr_q[7:2]) ? RESP_SLVERR : RESP_OKAY;
    end else begin
      wr_resp = !queue_wr_mapped ? RESP_DECERR : queue_wr_readonly ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // COMM_CMD waits for the previous command, staging writes for the handshake
  assign cmd_busy = cmd_valid_q || cmd_wait_q;
  assign wr_stall = (wr_comm_cmd && cmd_busy) || (wr_stage && cmd_valid_q);
  assign wr_fire  = aw_held_q && w_held_q && !b_valid_q && !wr_stall;

  // byte offsets within a word are ignored
  logic [1:0] unused_addr_bits;
  assign unused_addr_bits = s_axil_awaddr[1:0] ^ s_axil_araddr[1:0];

  // AXI write handshakes
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
      end else if (wr_fire) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end else if (wr_fire) begin
        w_held_q <= 1'b0;
      end
      if (wr_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_resp_q <= RESP_OKAY;
    end else if (wr_fire) begin
      b_resp_q <= wr_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // staged entry check
  assign stage_window_kib = WINDOW_KIB_W'(stage_window_q) << stage_chunk_q;
  assign stage_ok = (stage_nranks_q != '0) && (stage_nranks_q <= STAGE_NRANKS_MAX) &&
      (nranks_t'(stage_rank_q) < stage_nranks_q) && (stage_chunk_q <= STAGE_CHUNK_MAX) &&
      (stage_window_q >= STAGE_WINDOW_MIN) && (stage_window_q <= STAGE_WINDOW_MAX) &&
      (stage_window_kib <= STAGE_WINDOW_KIB_MAX) && (stage_quota_q <= STAGE_QUOTA_MAX);

  assign cmd_write_op = w_strb_q[0] ? w_data_q[1:0] : 2'd0;

  // register commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_wait_q  <= 1'b0;
      cmd_op_q    <= COMM_CMD_NONE;
      cmd_error_q <= 1'b0;
    end else begin
      if (wr_fire && wr_comm_cmd) begin
        cmd_error_q <= (cmd_write_op == 2'(COMM_CMD_SHADOW)) && !stage_ok;
        if (((cmd_write_op == 2'(COMM_CMD_SHADOW)) && stage_ok) ||
            (cmd_write_op == 2'(COMM_CMD_DESTROY))) begin
          cmd_valid_q <= 1'b1;
          cmd_op_q    <= comm_cmd_op_e'(cmd_write_op);
        end
      end else if (cmd_valid_q && comm_regs_cmd_ready) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_valid_q && comm_regs_cmd_ready && !comm_regs_cmd_done) begin
        cmd_wait_q <= 1'b1;
      end else if (comm_regs_cmd_done) begin
        cmd_wait_q <= 1'b0;
      end
    end
  end

  assign regs_comm_cmd_valid = cmd_valid_q;
  assign regs_comm_cmd.op = cmd_op_q;
  assign regs_comm_cmd.comm = comm_id_q;
  assign regs_comm_cmd.entry.handles = stage_handle_q;
  assign regs_comm_cmd.entry.quota_blocks = stage_quota_q;
  assign regs_comm_cmd.entry.hd_threshold = stage_hd_thresh_q;
  assign regs_comm_cmd.entry.window = stage_window_q;
  assign regs_comm_cmd.entry.chunk_code = chunk_code_e'(stage_chunk_q);
  assign regs_comm_cmd.entry.rank = stage_rank_q;
  assign regs_comm_cmd.entry.nranks = stage_nranks_q;

  // global register writes
  always_comb begin
    wr_handle_old = '0;
    for (int unsigned i = 0; i < HANDLE_REGS; i++) begin
      if (aw_addr_q[7:2] == 6'(REG_STAGE_HANDLE[7:2] + i)) begin
        wr_handle_old[15:0] = stage_handle_q[2*i];
        if (2 * i + 1 < N_PARTNERS) begin
          wr_handle_old[31:16] = stage_handle_q[2*i+1];
        end
      end
    end
  end

  always_comb begin
    unique case (aw_addr_q[7:2])
      REG_CONTROL[7:2]: wr_merged = merge_bytes(word_t'(quiesce_q), w_data_q, w_strb_q);
      REG_WATCHDOG_LIMIT[7:2]: wr_merged = merge_bytes(watchdog_limit_q, w_data_q, w_strb_q);
      REG_DRAIN_QUIET[7:2]: wr_merged = merge_bytes(drain_quiet_q, w_data_q, w_strb_q);
      REG_RETRY_HOLDOFF[7:2]: wr_merged = merge_bytes(word_t'(retry_holdoff_q), w_data_q, w_strb_q);
      REG_COMM_ID[7:2]: wr_merged = merge_bytes(word_t'(comm_id_q), w_data_q, w_strb_q);
      REG_STAGE_NRANKS[7:2]: wr_merged = merge_bytes(word_t'(stage_nranks_q), w_data_q, w_strb_q);
      REG_STAGE_RANK[7:2]: wr_merged = merge_bytes(word_t'(stage_rank_q), w_data_q, w_strb_q);
      REG_STAGE_CHUNK[7:2]: wr_merged = merge_bytes(word_t'(stage_chunk_q), w_data_q, w_strb_q);
      REG_STAGE_WINDOW[7:2]: wr_merged = merge_bytes(word_t'(stage_window_q), w_data_q, w_strb_q);
      REG_STAGE_HD_THRESH[7:2]: wr_merged = merge_bytes(stage_hd_thresh_q, w_data_q, w_strb_q);
      REG_STAGE_QUOTA[7:2]: wr_merged = merge_bytes(word_t'(stage_quota_q), w_data_q, w_strb_q);
      REG_CNT_SEL[7:2]: begin
        wr_merged = merge_bytes({12'd0, cnt_sel_idx_q, 6'd0, cnt_sel_comm_q}, w_data_q, w_strb_q);
      end
      default: wr_merged = merge_bytes(wr_handle_old, w_data_q, w_strb_q);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q         <= 1'b0;
      watchdog_limit_q  <= WATCHDOG_LIMIT_RESET;
      drain_quiet_q     <= DRAIN_QUIET_RESET;
      retry_holdoff_q   <= RETRY_HOLDOFF_RESET;
      comm_id_q         <= '0;
      stage_nranks_q    <= '0;
      stage_rank_q      <= '0;
      stage_chunk_q     <= '0;
      stage_window_q    <= '0;
      stage_hd_thresh_q <= '0;
      stage_quota_q     <= '0;
      stage_handle_q    <= '0;
      cnt_sel_comm_q    <= '0;
      cnt_sel_idx_q     <= '0;
    end else if (wr_fire && wr_global) begin
      unique case (aw_addr_q[7:2])
        REG_CONTROL[7:2]:         quiesce_q <= wr_merged[0];
        REG_WATCHDOG_LIMIT[7:2]:  watchdog_limit_q <= wr_merged;
        REG_DRAIN_QUIET[7:2]:     drain_quiet_q <= wr_merged;
        REG_RETRY_HOLDOFF[7:2]:   retry_holdoff_q <= wr_merged[15:0];
        REG_COMM_ID[7:2]:         comm_id_q <= wr_merged[COMM_W-1:0];
        REG_STAGE_NRANKS[7:2]:    stage_nranks_q <= wr_merged[NRANKS_W-1:0];
        REG_STAGE_RANK[7:2]:      stage_rank_q <= wr_merged[RANK_W-1:0];
        REG_STAGE_CHUNK[7:2]:     stage_chunk_q <= wr_merged[2:0];
        REG_STAGE_WINDOW[7:2]:    stage_window_q <= wr_merged[WINDOW_W-1:0];
        REG_STAGE_HD_THRESH[7:2]: stage_hd_thresh_q <= wr_merged;
        REG_STAGE_QUOTA[7:2]:     stage_quota_q <= wr_merged[QUOTA_W-1:0];
        REG_CNT_SEL[7:2]: begin
          cnt_sel_comm_q <= wr_merged[COMM_W-1:0];
          cnt_sel_idx_q  <= wr_merged[19:16];
        end
        default: begin
          for (int unsigned i = 0; i < HANDLE_REGS; i++) begin
            if (aw_addr_q[7:2] == 6'(REG_STAGE_HANDLE[7:2] + i)) begin
              stage_handle_q[2*i] <= wr_merged[15:0];
              if (2 * i + 1 < N_PARTNERS) begin
                stage_handle_q[2*i+1] <= wr_merged[31:16];
              end
            end
          end
        end
      endcase
    end
  end

  assign regs_all_ctl.quiesce = quiesce_q;
  assign regs_all_ctl.watchdog_limit = watchdog_limit_q;
  assign regs_all_ctl.drain_quiet = drain_quiet_q;
  assign regs_all_ctl.retry_holdoff = retry_holdoff_q;

  // rings and queues
  erm_regs_queues u_queues (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr_fire && wr_queue),
      .wr_addr        (aw_addr_q),
      .wr_data        (w_data_q),
      .wr_strb        (w_strb_q),
      .wr_mapped      (queue_wr_mapped),
      .wr_readonly    (queue_wr_readonly),
      .rd_addr        (ar_addr_q),
      .rd_data        (queue_rd_word),
      .rd_mapped      (queue_rd_mapped),
      .regs_sq_cfg    (regs_sq_cfg),
      .regs_sq_db     (regs_sq_db),
      .regs_sq_restart(regs_sq_restart),
      .sq_regs_head   (sq_regs_head),
      .sq_regs_error  (sq_regs_error),
      .regs_cq_cfg    (regs_cq_cfg),
      .regs_cq_db     (regs_cq_db),
      .cq_regs_tail   (cq_regs_tail),
      .cq_regs_error  (cq_regs_error)
  );

  // first host memory error, held until software writes HOST_ERR_STATUS
  assign err_clear = wr_fire && wr_global && (aw_addr_q[7:2] == REG_HOST_ERR_STATUS[7:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      err_write_q  <= 1'b0;
      err_decerr_q <= 1'b0;
      err_more_q   <= 1'b0;
      err_client_q <= ERR_CLIENT_FETCH;
      err_index_q  <= '0;
      err_addr_q   <= '0;
      err_count_q  <= '0;
      drop_count_q <= '0;
    end else begin
      if (dma_regs_err.count != '0) begin
        err_count_q <= err_count_q + word_t'(dma_regs_err.count);
      end
      if (cq_regs_drop_count != '0) begin
        drop_count_q <= drop_count_q + word_t'(cq_regs_drop_count);
      end
      if ((dma_regs_err.count != '0) && (!err_valid_q || err_clear)) begin
        err_valid_q  <= 1'b1;
        err_write_q  <= dma_regs_err.write;
        err_decerr_q <= dma_regs_err.decerr;
        err_more_q   <= (dma_regs_err.count > 2'd1);
        err_client_q <= dma_regs_err.client;
        err_index_q  <= dma_regs_err.index;
        err_addr_q   <= dma_regs_err.addr;
      end else if (dma_regs_err.count != '0) begin
        err_more_q <= 1'b1;
      end else if (err_clear) begin
        err_valid_q  <= 1'b0;
        err_write_q  <= 1'b0;
        err_decerr_q <= 1'b0;
        err_more_q   <= 1'b0;
        err_client_q <= ERR_CLIENT_FETCH;
        err_index_q  <= '0;
        err_addr_q   <= '0;
      end
    end
  end

  // free counts and the error interrupt, registered off the other units' paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pages_q  <= '0;
      free_blocks_q <= '0;
      sq_error_q    <= '0;
      cq_error_q    <= '0;
      err_irq_q     <= 1'b0;
    end else begin
      free_pages_q <= scr_regs_free_pages;
      free_blocks_q <= uxp_regs_free_blocks;
      sq_error_q <= sq_regs_error;
      cq_error_q <= cq_regs_error;
      err_irq_q     <= regs_cq_cfg[0].irq_enable &&
          (((sq_regs_error & ~sq_error_q) != '0) || ((cq_regs_error & ~cq_error_q) != '0));
    end
  end

  assign regs_top_err_irq = err_irq_q;

  // read decode
  always_comb begin
    rd_word = '0;
    if (ar_addr_q[AXIL_ADDR_W-1:8] != '0) begin
      rd_word = queue_rd_word;
    end else begin
      unique case (ar_addr_q[7:2])
        REG_ID[7:2]: rd_word = ID_VALUE;
        REG_BUILD[7:2]: rd_word = word_t'(ERM_BUILD == ERM_BUILD_AI);
        REG_STATUS[7:2]: begin
          rd_word[0] = all_regs_init_done;
          rd_word[1] = seq_regs_idle;
          rd_word[2] = quiesce_q && seq_regs_idle;
          rd_word[3] = cmd_busy;
          rd_word[4] = err_valid_q;
          rd_word[8+:CTX_W+1] = seq_regs_live_count;
        end
        REG_CONTROL[7:2]: rd_word = word_t'(quiesce_q);
        REG_WATCHDOG_LIMIT[7:2]: rd_word = watchdog_limit_q;
        REG_DRAIN_QUIET[7:2]: rd_word = drain_quiet_q;
        REG_RETRY_HOLDOFF[7:2]: rd_word = word_t'(retry_holdoff_q);
        REG_COMM_ID[7:2]: rd_word = word_t'(comm_id_q);
        REG_COMM_STATUS[7:2]: rd_word = {30'd0, cmd_error_q, cmd_busy};
        REG_STAGE_NRANKS[7:2]: rd_word = word_t'(stage_nranks_q);
        REG_STAGE_RANK[7:2]: rd_word = word_t'(stage_rank_q);
        REG_STAGE_CHUNK[7:2]: rd_word = word_t'(stage_chunk_q);
        REG_STAGE_WINDOW[7:2]: rd_word = word_t'(stage_window_q);
        REG_STAGE_HD_THRESH[7:2]: rd_word = stage_hd_thresh_q;
        REG_STAGE_QUOTA[7:2]: rd_word = word_t'(stage_quota_q);
        REG_CNT_SEL[7:2]: rd_word = {12'd0, cnt_sel_idx_q, 6'd0, cnt_sel_comm_q};
        REG_FREE_COUNT[7:2]: begin
          rd_word[NPAGES_W-1:0] = free_pages_q;
          rd_word[16+:QUOTA_W]  = free_blocks_q;
        end
        REG_HOST_ERR_STATUS[7:2]: begin
          rd_word[0]    = err_valid_q;
          rd_word[1]    = err_write_q;
          rd_word[2]    = err_decerr_q;
          rd_word[3]    = err_more_q;
          rd_word[6:4]  = err_client_q;
          rd_word[11:8] = err_index_q;
        end
        REG_HOST_ERR_ADDR_LO[7:2]: rd_word = err_addr_q[31:0];
        REG_HOST_ERR_ADDR_HI[7:2]: rd_word = err_addr_q[63:32];
        REG_HOST_ERR_COUNT[7:2]: rd_word = err_count_q;
        REG_CPL_DROP_COUNT[7:2]: rd_word = drop_count_q;
        default: begin
          for (int unsigned i = 0; i < HANDLE_REGS; i++) begin
            if (ar_addr_q[7:2] == 6'(REG_STAGE_HANDLE[7:2] + i)) begin
              rd_word[15:0] = stage_handle_q[2*i];
              if (2 * i + 1 < N_PARTNERS) begin
                rd_word[31:16] = stage_handle_q[2*i+1];
              end
            end
          end
        end
      endcase
    end
  end

  // A read is decoded in the cycle after AR, or after a complete write to the
  // same register, so that a write and a read arriving together see the write.
  assign rd_decode = ar_held_q && !cnt_req_q && !cnt_wait_q && !r_valid_q &&
      !(aw_held_q && w_held_q && (aw_addr_q == ar_addr_q));
  assign rd_is_cnt = (ar_addr_q[AXIL_ADDR_W-1:2] == REG_CNT_DATA[AXIL_ADDR_W-1:2]);
  assign rd_mapped = (ar_addr_q[AXIL_ADDR_W-1:8] == '0) ? global_mapped(
      ar_addr_q[7:2]
  ) : queue_rd_mapped;

  assign s_axil_arready = rst_n && !ar_held_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q  <= 1'b0;
      r_resp_q   <= RESP_OKAY;
      cnt_req_q  <= 1'b0;
      cnt_wait_q <= 1'b0;
      r_valid_q  <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
      end else if (r_valid_q && s_axil_rready) begin
        ar_held_q <= 1'b0;
      end
      if (rd_decode) begin
        r_resp_q <= rd_mapped ? RESP_OKAY : RESP_DECERR;
      end
      if (rd_decode && rd_is_cnt) begin
        cnt_req_q <= 1'b1;
      end else if (cnt_regs_rd_ready) begin
        cnt_req_q <= 1'b0;
      end
      if (cnt_req_q && cnt_regs_rd_ready) begin
        cnt_wait_q <= 1'b1;
      end else if (cnt_regs_rd_rsp_valid) begin
        cnt_wait_q <= 1'b0;
      end
      if ((rd_decode && !rd_is_cnt) || (cnt_wait_q && cnt_regs_rd_rsp_valid)) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (rd_decode) begin
      r_data_q   <= rd_word;
      cnt_comm_q <= cnt_sel_comm_q;
      cnt_idx_q  <= cnt_idx_e'(cnt_sel_idx_q);
    end else if (cnt_wait_q && cnt_regs_rd_rsp_valid) begin
      r_data_q <= cnt_regs_rd_rsp_data;
    end
  end

  assign regs_cnt_rd_valid = cnt_req_q;
  assign regs_cnt_rd_comm  = cnt_comm_q;
  assign regs_cnt_rd_idx   = cnt_idx_q;

endmodule
