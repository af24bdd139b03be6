// Erromango allreduce engine top: units and their connections only
module erm_top
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host memory
    output logic  [ AXI_ID_W-1:0] m_axi_awid,
    output addr_t                 m_axi_awaddr,
    output logic  [AXI_LEN_W-1:0] m_axi_awlen,
    output logic  [          2:0] m_axi_awsize,
    output logic  [          1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output line_t                 m_axi_wdata,
    output keep_t                 m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic  [ AXI_ID_W-1:0] m_axi_bid,
    input  logic  [          1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic  [ AXI_ID_W-1:0] m_axi_arid,
    output addr_t                 m_axi_araddr,
    output logic  [AXI_LEN_W-1:0] m_axi_arlen,
    output logic  [          2:0] m_axi_arsize,
    output logic  [          1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic  [ AXI_ID_W-1:0] m_axi_rid,
    input  line_t                 m_axi_rdata,
    input  logic  [          1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // registers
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

    output logic [N_CQ-1:0] irq,

    // transport
    output line_t   m_axis_tx_tdata,
    output keep_t   m_axis_tx_tkeep,
    output logic    m_axis_tx_tlast,
    output handle_t m_axis_tx_tuser,
    output logic    m_axis_tx_tvalid,
    input  logic    m_axis_tx_tready,
    input  line_t   s_axis_rx_tdata,
    input  keep_t   s_axis_rx_tkeep,
    input  logic    s_axis_rx_tlast,
    input  handle_t s_axis_rx_tuser,
    input  logic    s_axis_rx_tvalid,
    output logic    s_axis_rx_tready
);

  logic core_rst_n;

  // registers and settings
  erm_ctl_t regs_all_ctl;
  erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg;
  erm_db_t regs_sq_db;
  ring_idx_t [N_RINGS-1:0] sq_regs_head;
  erm_cq_cfg_t [N_CQ-1:0] regs_cq_cfg;
  erm_db_t regs_cq_db;
  ring_idx_t [N_CQ-1:0] cq_regs_tail;
  logic regs_comm_cmd_valid;
  logic comm_regs_cmd_ready;
  erm_comm_cmd_t regs_comm_cmd;
  logic comm_regs_cmd_done;
  logic regs_cnt_rd_valid;
  logic cnt_regs_rd_ready;
  comm_id_t regs_cnt_rd_comm;
  cnt_idx_e regs_cnt_rd_idx;
  logic cnt_regs_rd_rsp_valid;
  logic [CNT_W-1:0] cnt_regs_rd_rsp_data;
  logic all_init_done;
  logic scr_all_init_done;
  logic uxp_all_init_done;
  logic cnt_all_init_done;
  logic cnt_rx_hold;
  logic seq_regs_idle;
  logic [CTX_W:0] seq_regs_live_count;

  // counters
  erm_cnt_evt_t rx_cnt_evt;
  erm_cnt_evt_t uxp_cnt_evt;
  erm_cnt_evt_t seq_cnt_evt;
  logic comm_cnt_clear_valid;
  comm_id_t comm_cnt_clear_comm;

  // watchdog
  logic seq_wd_start_valid;
  ctx_id_t seq_wd_start_ctx;
  logic seq_wd_stop_valid;
  ctx_id_t seq_wd_stop_ctx;
  logic seq_wd_progress_valid;
  ctx_id_t seq_wd_progress_ctx;
  logic wd_seq_expire_valid;
  ctx_id_t wd_seq_expire_ctx;
  logic seq_wd_expire_ready;

  // command fetch and admission
  logic sq_dma_fetch_valid;
  logic dma_sq_fetch_ready;
  erm_fetch_req_t sq_dma_fetch;
  logic dma_sq_beat_valid;
  logic sq_dma_beat_ready;
  erm_fetch_beat_t dma_sq_beat;
  logic sq_seq_cmd_valid;
  logic seq_sq_cmd_ready;
  erm_cmd_t sq_seq_cmd;
  ring_id_t sq_seq_ring;
  ring_idx_t sq_seq_head;
  logic seq_sq_result_valid;
  ring_id_t seq_sq_result_ring;
  logic seq_sq_result_taken;
  npages_t seq_sq_result_pages;
  npages_t seq_sq_free_pages;
  logic seq_sq_ctx_avail;

  // communicator table
  logic seq_comm_rd_valid;
  logic comm_seq_rd_ready;
  comm_id_t seq_comm_rd_comm;
  logic comm_seq_rsp_valid;
  erm_comm_rsp_t comm_seq_rsp;
  logic seq_comm_admit_valid;
  comm_id_t seq_comm_admit_comm;
  logic seq_comm_commit_valid;
  logic comm_seq_commit_ready;
  erm_commit_req_t seq_comm_commit;
  logic comm_seq_commit_done;
  commit_res_e comm_seq_commit_res;
  logic seq_comm_release_valid;
  comm_id_t seq_comm_release_comm;
  gen_t seq_comm_release_gen;
  logic uxp_comm_user_valid;
  logic uxp_comm_user_inc;
  comm_id_t uxp_comm_user_comm;
  gen_t uxp_comm_user_gen;
  logic comm_all_destroy_valid;
  comm_id_t comm_all_destroy_comm;
  logic comm_uxp_commit_valid;
  comm_id_t comm_uxp_commit_comm;
  gen_t comm_uxp_commit_gen;
  logic comm_uxp_retired_valid;
  comm_id_t comm_uxp_retired_comm;
  gen_t comm_uxp_retired_gen;
  logic comm_uxp_retired_gone;
  logic rx_comm_rd_valid;
  comm_id_t rx_comm_rd_comm;
  erm_comm_rx_t comm_rx_rsp;

  // scratch
  logic seq_scr_alloc_valid;
  logic scr_seq_alloc_ready;
  erm_page_req_t seq_scr_alloc;
  logic scr_seq_alloc_done;
  npages_t scr_seq_alloc_pages;
  logic seq_scr_free_valid;
  logic scr_seq_free_ready;
  erm_page_req_t seq_scr_free;
  logic scr_seq_free_done;
  npages_t scr_seq_free_pages;
  logic cmb_scr_rd_valid;
  logic scr_cmb_rd_ready;
  erm_scr_addr_t cmb_scr_rd_addr;
  logic scr_cmb_rd_data_valid;
  line_t scr_cmb_rd_data;
  logic dma_scr_rd_valid;
  logic scr_dma_rd_ready;
  erm_scr_addr_t dma_scr_rd_addr;
  logic scr_dma_rd_data_valid;
  line_t scr_dma_rd_data;
  logic tx_scr_rd_valid;
  logic scr_tx_rd_ready;
  erm_scr_addr_t tx_scr_rd_addr;
  logic scr_tx_rd_data_valid;
  line_t scr_tx_rd_data;
  logic cmb_scr_wr_valid;
  erm_scr_wr_t cmb_scr_wr;
  logic dma_scr_wr_valid;
  logic scr_dma_wr_ready;
  logic scr_dma_wr_done;
  logic [N_CTX-1:0] dma_seq_ctx_busy;
  logic [N_CTX-1:0] tx_uxp_ctx_busy;
  erm_scr_wr_t dma_scr_wr;
  inc_t dma_scr_wr_inc;
  logic [N_CTX-1:0] dma_seq_ctx_dead;
  logic [N_CTX-1:0] tx_seq_ctx_dead;

  // loads and write-backs
  logic seq_dma_load_valid;
  logic dma_seq_load_ready;
  erm_load_req_t seq_dma_load;
  logic dma_seq_load_done_valid;
  erm_dma_done_t dma_seq_load_done;
  logic seq_dma_wb_valid;
  logic dma_seq_wb_ready;
  erm_wb_req_t seq_dma_wb;
  logic dma_seq_wb_done_valid;
  erm_dma_done_t dma_seq_wb_done;

  // match pipeline
  logic seq_uxp_post_valid;
  logic uxp_seq_post_ready;
  erm_post_t seq_uxp_post;
  logic seq_uxp_post_early;
  logic uxp_seq_early_room;
  logic seq_uxp_snap_valid;
  erm_early_snap_t seq_uxp_snap;
  logic uxp_seq_pair_done_valid;
  erm_dma_done_t uxp_seq_pair_done;
  logic seq_uxp_kill_valid;
  ctx_id_t seq_uxp_kill_ctx;
  logic uxp_seq_killed_valid;
  ctx_id_t uxp_seq_killed_ctx;
  erm_abort_t uxp_seq_abort;
  logic rx_uxp_beat_valid;
  logic uxp_rx_beat_ready;
  erm_rx_beat_t rx_uxp_beat;

  // combine path
  logic uxp_cmb_beat_valid;
  logic cmb_uxp_beat_ready;
  erm_cmb_beat_t uxp_cmb_beat;
  logic cmb_uxp_done_valid;
  erm_dma_done_t cmb_uxp_done;
  logic cmb_uxp_drained_valid;
  ctx_id_t cmb_uxp_drained_ctx;
  logic uxp_scr_hint_valid;
  erm_scr_addr_t uxp_scr_hint_addr;
  logic cmb_alu_valid;
  erm_alu_ctl_t cmb_alu_ctl;
  line_t cmb_alu_left;
  line_t cmb_alu_right;
  erm_alu_tag_t cmb_alu_tag;
  logic alu_cmb_valid;
  line_t alu_cmb_result;
  erm_alu_tag_t alu_cmb_tag;
  logic cmb_dma_hostwr_valid;
  logic dma_cmb_hostwr_ready;
  erm_hostwr_beat_t cmb_dma_hostwr;
  logic dma_uxp_hostwr_done_valid;
  erm_dma_done_t dma_uxp_hostwr_done;

  // packets
  logic uxp_tx_host_send_valid;
  logic tx_uxp_host_send_ready;
  erm_send_t uxp_tx_host_send;
  logic uxp_tx_local_send_valid;
  logic tx_uxp_local_send_ready;
  erm_send_t uxp_tx_local_send;
  send_ahead_t uxp_tx_local_ahead;
  logic tx_uxp_host_start;
  logic [N_CTX-1:0] uxp_tx_ctx_queued;
  logic tx_uxp_send_done_valid;
  erm_dma_done_t tx_uxp_send_done;
  logic uxp_tx_ctl_valid;
  logic tx_uxp_ctl_ready;
  erm_ctl_pkt_t uxp_tx_ctl;
  logic rx_tx_ctl_valid;
  logic tx_rx_ctl_ready;
  erm_ctl_pkt_t rx_tx_ctl;
  logic seq_tx_ctl_valid;
  logic tx_seq_ctl_ready;
  erm_ctl_pkt_t seq_tx_ctl;
  logic tx_dma_rd_valid;
  logic dma_tx_rd_ready;
  erm_txrd_req_t tx_dma_rd;
  logic dma_tx_beat_valid;
  logic tx_dma_beat_ready;
  erm_txrd_beat_t dma_tx_beat;
  erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys;
  erm_peer_abort_t rx_seq_abort;

  // completions
  logic seq_cq_cpl_valid;
  erm_cpl_req_t seq_cq_cpl;
  logic [N_CQ-1:0] cq_seq_ready;
  logic cq_dma_wr_valid;
  logic dma_cq_wr_ready;
  erm_cplwr_req_t cq_dma_wr;
  logic cq_dma_beat_valid;
  logic dma_cq_beat_ready;
  erm_cplwr_beat_t cq_dma_beat;
  logic dma_cq_wr_done;
  logic dma_cq_wr_err;

  // host memory errors, aborting contexts and free counts
  logic [N_RINGS-1:0] regs_sq_restart;
  logic [N_RINGS-1:0] sq_regs_error;
  logic [N_CQ-1:0] cq_regs_error;
  logic [1:0] cq_regs_drop_count;
  erm_host_err_t dma_regs_err;
  erm_abort_t dma_seq_abort;
  logic regs_top_err_irq;
  logic [N_CQ-1:0] cq_top_irq;
  logic [QUOTA_W-1:0] uxp_regs_free_blocks;

  assign all_init_done = scr_all_init_done && uxp_all_init_done && cnt_all_init_done;

  erm_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  erm_regs u_regs (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .regs_all_ctl         (regs_all_ctl),
      .regs_sq_cfg          (regs_sq_cfg),
      .regs_sq_db           (regs_sq_db),
      .regs_sq_restart      (regs_sq_restart),
      .sq_regs_head         (sq_regs_head),
      .sq_regs_error        (sq_regs_error),
      .regs_cq_cfg          (regs_cq_cfg),
      .regs_cq_db           (regs_cq_db),
      .cq_regs_tail         (cq_regs_tail),
      .cq_regs_error        (cq_regs_error),
      .cq_regs_drop_count   (cq_regs_drop_count),
      .dma_regs_err         (dma_regs_err),
      .regs_top_err_irq     (regs_top_err_irq),
      .regs_comm_cmd_valid  (regs_comm_cmd_valid),
      .comm_regs_cmd_ready  (comm_regs_cmd_ready),
      .regs_comm_cmd        (regs_comm_cmd),
      .comm_regs_cmd_done   (comm_regs_cmd_done),
      .regs_cnt_rd_valid    (regs_cnt_rd_valid),
      .cnt_regs_rd_ready    (cnt_regs_rd_ready),
      .regs_cnt_rd_comm     (regs_cnt_rd_comm),
      .regs_cnt_rd_idx      (regs_cnt_rd_idx),
      .cnt_regs_rd_rsp_valid(cnt_regs_rd_rsp_valid),
      .cnt_regs_rd_rsp_data (cnt_regs_rd_rsp_data),
      .all_regs_init_done   (all_init_done),
      .seq_regs_idle        (seq_regs_idle),
      .seq_regs_live_count  (seq_regs_live_count),
      .scr_regs_free_pages  (scr_seq_free_pages),
      .uxp_regs_free_blocks (uxp_regs_free_blocks)
  );

  erm_counters u_counters (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rx_cnt_evt           (rx_cnt_evt),
      .uxp_cnt_evt          (uxp_cnt_evt),
      .seq_cnt_evt          (seq_cnt_evt),
      .comm_cnt_clear_valid (comm_cnt_clear_valid),
      .comm_cnt_clear_comm  (comm_cnt_clear_comm),
      .regs_cnt_rd_valid    (regs_cnt_rd_valid),
      .cnt_regs_rd_ready    (cnt_regs_rd_ready),
      .regs_cnt_rd_comm     (regs_cnt_rd_comm),
      .regs_cnt_rd_idx      (regs_cnt_rd_idx),
      .cnt_regs_rd_rsp_valid(cnt_regs_rd_rsp_valid),
      .cnt_regs_rd_rsp_data (cnt_regs_rd_rsp_data),
      .cnt_all_init_done    (cnt_all_init_done),
      .cnt_rx_hold          (cnt_rx_hold)
  );

  erm_watchdog u_watchdog (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .regs_all_ctl         (regs_all_ctl),
      .seq_wd_start_valid   (seq_wd_start_valid),
      .seq_wd_start_ctx     (seq_wd_start_ctx),
      .seq_wd_stop_valid    (seq_wd_stop_valid),
      .seq_wd_stop_ctx      (seq_wd_stop_ctx),
      .seq_wd_progress_valid(seq_wd_progress_valid),
      .seq_wd_progress_ctx  (seq_wd_progress_ctx),
      .wd_seq_expire_valid  (wd_seq_expire_valid),
      .wd_seq_expire_ctx    (wd_seq_expire_ctx),
      .seq_wd_expire_ready  (seq_wd_expire_ready)
  );

  erm_sq_fetch u_sq_fetch (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .regs_all_ctl       (regs_all_ctl),
      .regs_sq_cfg        (regs_sq_cfg),
      .regs_sq_db         (regs_sq_db),
      .regs_sq_restart    (regs_sq_restart),
      .sq_regs_head       (sq_regs_head),
      .sq_regs_error      (sq_regs_error),
      .all_sq_init_done   (all_init_done),
      .sq_dma_fetch_valid (sq_dma_fetch_valid),
      .dma_sq_fetch_ready (dma_sq_fetch_ready),
      .sq_dma_fetch       (sq_dma_fetch),
      .dma_sq_beat_valid  (dma_sq_beat_valid),
      .sq_dma_beat_ready  (sq_dma_beat_ready),
      .dma_sq_beat        (dma_sq_beat),
      .sq_seq_cmd_valid   (sq_seq_cmd_valid),
      .seq_sq_cmd_ready   (seq_sq_cmd_ready),
      .sq_seq_cmd         (sq_seq_cmd),
      .sq_seq_ring        (sq_seq_ring),
      .sq_seq_head        (sq_seq_head),
      .seq_sq_result_valid(seq_sq_result_valid),
      .seq_sq_result_ring (seq_sq_result_ring),
      .seq_sq_result_taken(seq_sq_result_taken),
      .seq_sq_result_pages(seq_sq_result_pages),
      .seq_sq_free_pages  (seq_sq_free_pages),
      .seq_sq_ctx_avail   (seq_sq_ctx_avail)
  );

  erm_cq_writer u_cq_writer (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs_cq_cfg       (regs_cq_cfg),
      .regs_cq_db        (regs_cq_db),
      .cq_regs_tail      (cq_regs_tail),
      .cq_regs_error     (cq_regs_error),
      .cq_regs_drop_count(cq_regs_drop_count),
      .seq_cq_cpl_valid  (seq_cq_cpl_valid),
      .seq_cq_cpl        (seq_cq_cpl),
      .cq_seq_ready      (cq_seq_ready),
      .cq_dma_wr_valid   (cq_dma_wr_valid),
      .dma_cq_wr_ready   (dma_cq_wr_ready),
      .cq_dma_wr         (cq_dma_wr),
      .cq_dma_beat_valid (cq_dma_beat_valid),
      .dma_cq_beat_ready (dma_cq_beat_ready),
      .cq_dma_beat       (cq_dma_beat),
      .dma_cq_wr_done    (dma_cq_wr_done),
      .dma_cq_wr_err     (dma_cq_wr_err),
      .irq               (cq_top_irq)
  );

  // ring and queue errors pulse queue 0's line
  assign irq = cq_top_irq | N_CQ'(regs_top_err_irq);

  erm_comm_table u_comm_table (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .regs_all_ctl          (regs_all_ctl),
      .regs_comm_cmd_valid   (regs_comm_cmd_valid),
      .comm_regs_cmd_ready   (comm_regs_cmd_ready),
      .regs_comm_cmd         (regs_comm_cmd),
      .comm_regs_cmd_done    (comm_regs_cmd_done),
      .comm_cnt_clear_valid  (comm_cnt_clear_valid),
      .comm_cnt_clear_comm   (comm_cnt_clear_comm),
      .seq_comm_rd_valid     (seq_comm_rd_valid),
      .comm_seq_rd_ready     (comm_seq_rd_ready),
      .seq_comm_rd_comm      (seq_comm_rd_comm),
      .comm_seq_rsp_valid    (comm_seq_rsp_valid),
      .comm_seq_rsp          (comm_seq_rsp),
      .seq_comm_admit_valid  (seq_comm_admit_valid),
      .seq_comm_admit_comm   (seq_comm_admit_comm),
      .seq_comm_commit_valid (seq_comm_commit_valid),
      .comm_seq_commit_ready (comm_seq_commit_ready),
      .seq_comm_commit       (seq_comm_commit),
      .comm_seq_commit_done  (comm_seq_commit_done),
      .comm_seq_commit_res   (comm_seq_commit_res),
      .seq_comm_release_valid(seq_comm_release_valid),
      .seq_comm_release_comm (seq_comm_release_comm),
      .seq_comm_release_gen  (seq_comm_release_gen),
      .uxp_comm_user_valid   (uxp_comm_user_valid),
      .uxp_comm_user_inc     (uxp_comm_user_inc),
      .uxp_comm_user_comm    (uxp_comm_user_comm),
      .uxp_comm_user_gen     (uxp_comm_user_gen),
      .comm_all_destroy_valid(comm_all_destroy_valid),
      .comm_all_destroy_comm (comm_all_destroy_comm),
      .comm_uxp_commit_valid (comm_uxp_commit_valid),
      .comm_uxp_commit_comm  (comm_uxp_commit_comm),
      .comm_uxp_commit_gen   (comm_uxp_commit_gen),
      .comm_uxp_retired_valid(comm_uxp_retired_valid),
      .comm_uxp_retired_comm (comm_uxp_retired_comm),
      .comm_uxp_retired_gen  (comm_uxp_retired_gen),
      .comm_uxp_retired_gone (comm_uxp_retired_gone),
      .rx_comm_rd_valid      (rx_comm_rd_valid),
      .rx_comm_rd_comm       (rx_comm_rd_comm),
      .comm_rx_rsp           (comm_rx_rsp)
  );

  erm_coll_seq u_coll_seq (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .regs_all_ctl           (regs_all_ctl),
      .sq_seq_cmd_valid       (sq_seq_cmd_valid),
      .seq_sq_cmd_ready       (seq_sq_cmd_ready),
      .sq_seq_cmd             (sq_seq_cmd),
      .sq_seq_ring            (sq_seq_ring),
      .sq_seq_head            (sq_seq_head),
      .seq_sq_result_valid    (seq_sq_result_valid),
      .seq_sq_result_ring     (seq_sq_result_ring),
      .seq_sq_result_taken    (seq_sq_result_taken),
      .seq_sq_result_pages    (seq_sq_result_pages),
      .seq_sq_free_pages      (seq_sq_free_pages),
      .seq_sq_ctx_avail       (seq_sq_ctx_avail),
      .seq_comm_rd_valid      (seq_comm_rd_valid),
      .comm_seq_rd_ready      (comm_seq_rd_ready),
      .seq_comm_rd_comm       (seq_comm_rd_comm),
      .comm_seq_rsp_valid     (comm_seq_rsp_valid),
      .comm_seq_rsp           (comm_seq_rsp),
      .seq_comm_admit_valid   (seq_comm_admit_valid),
      .seq_comm_admit_comm    (seq_comm_admit_comm),
      .seq_comm_commit_valid  (seq_comm_commit_valid),
      .comm_seq_commit_ready  (comm_seq_commit_ready),
      .seq_comm_commit        (seq_comm_commit),
      .comm_seq_commit_done   (comm_seq_commit_done),
      .comm_seq_commit_res    (comm_seq_commit_res),
      .seq_comm_release_valid (seq_comm_release_valid),
      .seq_comm_release_comm  (seq_comm_release_comm),
      .seq_comm_release_gen   (seq_comm_release_gen),
      .comm_all_destroy_valid (comm_all_destroy_valid),
      .comm_all_destroy_comm  (comm_all_destroy_comm),
      .seq_scr_alloc_valid    (seq_scr_alloc_valid),
      .scr_seq_alloc_ready    (scr_seq_alloc_ready),
      .seq_scr_alloc          (seq_scr_alloc),
      .scr_seq_alloc_done     (scr_seq_alloc_done),
      .scr_seq_alloc_pages    (scr_seq_alloc_pages),
      .seq_scr_free_valid     (seq_scr_free_valid),
      .scr_seq_free_ready     (scr_seq_free_ready),
      .seq_scr_free           (seq_scr_free),
      .scr_seq_free_done      (scr_seq_free_done),
      .scr_seq_free_pages     (scr_seq_free_pages),
      .seq_dma_load_valid     (seq_dma_load_valid),
      .dma_seq_load_ready     (dma_seq_load_ready),
      .seq_dma_load           (seq_dma_load),
      .dma_seq_load_done_valid(dma_seq_load_done_valid),
      .dma_seq_load_done      (dma_seq_load_done),
      .seq_dma_wb_valid       (seq_dma_wb_valid),
      .dma_seq_wb_ready       (dma_seq_wb_ready),
      .seq_dma_wb             (seq_dma_wb),
      .dma_seq_wb_done_valid  (dma_seq_wb_done_valid),
      .dma_seq_wb_done        (dma_seq_wb_done),
      .seq_uxp_post_valid     (seq_uxp_post_valid),
      .uxp_seq_post_ready     (uxp_seq_post_ready),
      .seq_uxp_post           (seq_uxp_post),
      .seq_uxp_post_early     (seq_uxp_post_early),
      .uxp_seq_early_room     (uxp_seq_early_room),
      .seq_uxp_snap_valid     (seq_uxp_snap_valid),
      .seq_uxp_snap           (seq_uxp_snap),
      .uxp_seq_pair_done_valid(uxp_seq_pair_done_valid),
      .uxp_seq_pair_done      (uxp_seq_pair_done),
      .seq_uxp_kill_valid     (seq_uxp_kill_valid),
      .seq_uxp_kill_ctx       (seq_uxp_kill_ctx),
      .uxp_seq_killed_valid   (uxp_seq_killed_valid),
      .uxp_seq_killed_ctx     (uxp_seq_killed_ctx),
      .uxp_seq_abort          (uxp_seq_abort),
      .dma_seq_abort          (dma_seq_abort),
      .seq_tx_ctl_valid       (seq_tx_ctl_valid),
      .tx_seq_ctl_ready       (tx_seq_ctl_ready),
      .seq_tx_ctl             (seq_tx_ctl),
      .seq_rx_ctx_keys        (seq_rx_ctx_keys),
      .rx_seq_abort           (rx_seq_abort),
      .seq_cq_cpl_valid       (seq_cq_cpl_valid),
      .seq_cq_cpl             (seq_cq_cpl),
      .cq_seq_ready           (cq_seq_ready),
      .seq_wd_start_valid     (seq_wd_start_valid),
      .seq_wd_start_ctx       (seq_wd_start_ctx),
      .seq_wd_stop_valid      (seq_wd_stop_valid),
      .seq_wd_stop_ctx        (seq_wd_stop_ctx),
      .seq_wd_progress_valid  (seq_wd_progress_valid),
      .seq_wd_progress_ctx    (seq_wd_progress_ctx),
      .wd_seq_expire_valid    (wd_seq_expire_valid),
      .wd_seq_expire_ctx      (wd_seq_expire_ctx),
      .seq_wd_expire_ready    (seq_wd_expire_ready),
      .seq_cnt_evt            (seq_cnt_evt),
      .seq_regs_idle          (seq_regs_idle),
      .seq_regs_live_count    (seq_regs_live_count),
      .dma_seq_ctx_busy       (dma_seq_ctx_busy),
      .dma_seq_ctx_dead       (dma_seq_ctx_dead),
      .tx_seq_ctx_dead        (tx_seq_ctx_dead)
  );

  erm_uxp u_uxp (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .regs_all_ctl             (regs_all_ctl),
      .seq_uxp_post_valid       (seq_uxp_post_valid),
      .uxp_seq_post_ready       (uxp_seq_post_ready),
      .seq_uxp_post             (seq_uxp_post),
      .seq_uxp_post_early       (seq_uxp_post_early),
      .uxp_seq_early_room       (uxp_seq_early_room),
      .seq_uxp_snap_valid       (seq_uxp_snap_valid),
      .seq_uxp_snap             (seq_uxp_snap),
      .uxp_seq_pair_done_valid  (uxp_seq_pair_done_valid),
      .uxp_seq_pair_done        (uxp_seq_pair_done),
      .seq_uxp_kill_valid       (seq_uxp_kill_valid),
      .seq_uxp_kill_ctx         (seq_uxp_kill_ctx),
      .uxp_seq_killed_valid     (uxp_seq_killed_valid),
      .uxp_seq_killed_ctx       (uxp_seq_killed_ctx),
      .uxp_seq_abort            (uxp_seq_abort),
      .rx_uxp_beat_valid        (rx_uxp_beat_valid),
      .uxp_rx_beat_ready        (uxp_rx_beat_ready),
      .rx_uxp_beat              (rx_uxp_beat),
      .uxp_cmb_beat_valid       (uxp_cmb_beat_valid),
      .cmb_uxp_beat_ready       (cmb_uxp_beat_ready),
      .uxp_cmb_beat             (uxp_cmb_beat),
      .cmb_uxp_done_valid       (cmb_uxp_done_valid),
      .cmb_uxp_done             (cmb_uxp_done),
      .cmb_uxp_drained_valid    (cmb_uxp_drained_valid),
      .cmb_uxp_drained_ctx      (cmb_uxp_drained_ctx),
      .dma_uxp_hostwr_done_valid(dma_uxp_hostwr_done_valid),
      .dma_uxp_hostwr_done      (dma_uxp_hostwr_done),
      .uxp_scr_hint_valid       (uxp_scr_hint_valid),
      .uxp_scr_hint_addr        (uxp_scr_hint_addr),
      .uxp_tx_host_send_valid   (uxp_tx_host_send_valid),
      .tx_uxp_host_send_ready   (tx_uxp_host_send_ready),
      .uxp_tx_host_send         (uxp_tx_host_send),
      .uxp_tx_local_send_valid  (uxp_tx_local_send_valid),
      .tx_uxp_local_send_ready  (tx_uxp_local_send_ready),
      .uxp_tx_local_send        (uxp_tx_local_send),
      .uxp_tx_local_ahead       (uxp_tx_local_ahead),
      .tx_uxp_host_start        (tx_uxp_host_start),
      .uxp_tx_ctx_queued        (uxp_tx_ctx_queued),
      .tx_uxp_send_done_valid   (tx_uxp_send_done_valid),
      .tx_uxp_send_done         (tx_uxp_send_done),
      .uxp_tx_ctl_valid         (uxp_tx_ctl_valid),
      .tx_uxp_ctl_ready         (tx_uxp_ctl_ready),
      .uxp_tx_ctl               (uxp_tx_ctl),
      .comm_all_destroy_valid   (comm_all_destroy_valid),
      .comm_all_destroy_comm    (comm_all_destroy_comm),
      .comm_uxp_commit_valid    (comm_uxp_commit_valid),
      .comm_uxp_commit_comm     (comm_uxp_commit_comm),
      .comm_uxp_commit_gen      (comm_uxp_commit_gen),
      .comm_uxp_retired_valid   (comm_uxp_retired_valid),
      .comm_uxp_retired_comm    (comm_uxp_retired_comm),
      .comm_uxp_retired_gen     (comm_uxp_retired_gen),
      .comm_uxp_retired_gone    (comm_uxp_retired_gone),
      .seq_uxp_ctx_keys         (seq_rx_ctx_keys),
      .uxp_comm_user_valid      (uxp_comm_user_valid),
      .uxp_comm_user_inc        (uxp_comm_user_inc),
      .uxp_comm_user_comm       (uxp_comm_user_comm),
      .uxp_comm_user_gen        (uxp_comm_user_gen),
      .uxp_cnt_evt              (uxp_cnt_evt),
      .uxp_all_init_done        (uxp_all_init_done),
      .uxp_regs_free_blocks     (uxp_regs_free_blocks),
      .tx_uxp_ctx_busy          (tx_uxp_ctx_busy)
  );

  erm_combine u_combine (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .uxp_cmb_beat_valid   (uxp_cmb_beat_valid),
      .cmb_uxp_beat_ready   (cmb_uxp_beat_ready),
      .uxp_cmb_beat         (uxp_cmb_beat),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data),
      .cmb_alu_valid        (cmb_alu_valid),
      .cmb_alu_ctl          (cmb_alu_ctl),
      .cmb_alu_left         (cmb_alu_left),
      .cmb_alu_right        (cmb_alu_right),
      .cmb_alu_tag          (cmb_alu_tag),
      .alu_cmb_valid        (alu_cmb_valid),
      .alu_cmb_result       (alu_cmb_result),
      .alu_cmb_tag          (alu_cmb_tag),
      .cmb_scr_wr_valid     (cmb_scr_wr_valid),
      .cmb_scr_wr           (cmb_scr_wr),
      .cmb_dma_hostwr_valid (cmb_dma_hostwr_valid),
      .dma_cmb_hostwr_ready (dma_cmb_hostwr_ready),
      .cmb_dma_hostwr       (cmb_dma_hostwr),
      .cmb_uxp_done_valid   (cmb_uxp_done_valid),
      .cmb_uxp_done         (cmb_uxp_done),
      .cmb_uxp_drained_valid(cmb_uxp_drained_valid),
      .cmb_uxp_drained_ctx  (cmb_uxp_drained_ctx)
  );

  erm_alu u_alu (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cmb_alu_valid (cmb_alu_valid),
      .cmb_alu_ctl   (cmb_alu_ctl),
      .cmb_alu_left  (cmb_alu_left),
      .cmb_alu_right (cmb_alu_right),
      .cmb_alu_tag   (cmb_alu_tag),
      .alu_cmb_valid (alu_cmb_valid),
      .alu_cmb_result(alu_cmb_result),
      .alu_cmb_tag   (alu_cmb_tag)
  );

  erm_scratch u_scratch (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data),
      .uxp_scr_hint_valid   (uxp_scr_hint_valid),
      .uxp_scr_hint_addr    (uxp_scr_hint_addr),
      .dma_scr_rd_valid     (dma_scr_rd_valid),
      .scr_dma_rd_ready     (scr_dma_rd_ready),
      .dma_scr_rd_addr      (dma_scr_rd_addr),
      .scr_dma_rd_data_valid(scr_dma_rd_data_valid),
      .scr_dma_rd_data      (scr_dma_rd_data),
      .tx_scr_rd_valid      (tx_scr_rd_valid),
      .scr_tx_rd_ready      (scr_tx_rd_ready),
      .tx_scr_rd_addr       (tx_scr_rd_addr),
      .scr_tx_rd_data_valid (scr_tx_rd_data_valid),
      .scr_tx_rd_data       (scr_tx_rd_data),
      .cmb_scr_wr_valid     (cmb_scr_wr_valid),
      .cmb_scr_wr           (cmb_scr_wr),
      .dma_scr_wr_valid     (dma_scr_wr_valid),
      .scr_dma_wr_ready     (scr_dma_wr_ready),
      .scr_dma_wr_done      (scr_dma_wr_done),
      .dma_scr_wr           (dma_scr_wr),
      .dma_scr_wr_inc       (dma_scr_wr_inc),
      .seq_scr_ctx_keys     (seq_rx_ctx_keys),
      .seq_scr_alloc_valid  (seq_scr_alloc_valid),
      .scr_seq_alloc_ready  (scr_seq_alloc_ready),
      .seq_scr_alloc        (seq_scr_alloc),
      .scr_seq_alloc_done   (scr_seq_alloc_done),
      .scr_seq_alloc_pages  (scr_seq_alloc_pages),
      .seq_scr_free_valid   (seq_scr_free_valid),
      .scr_seq_free_ready   (scr_seq_free_ready),
      .seq_scr_free         (seq_scr_free),
      .scr_seq_free_done    (scr_seq_free_done),
      .scr_seq_free_pages   (scr_seq_free_pages),
      .scr_all_init_done    (scr_all_init_done)
  );

  erm_dma u_dma (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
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
      .dma_scr_wr_inc           (dma_scr_wr_inc),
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
      .seq_dma_ctx_keys         (seq_rx_ctx_keys),
      .dma_seq_abort            (dma_seq_abort),
      .dma_regs_err             (dma_regs_err),
      .scr_dma_wr_done          (scr_dma_wr_done),
      .dma_seq_ctx_busy         (dma_seq_ctx_busy),
      .dma_seq_ctx_dead         (dma_seq_ctx_dead)
  );

  erm_pkt_tx u_pkt_tx (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .uxp_tx_host_send_valid (uxp_tx_host_send_valid),
      .tx_uxp_host_send_ready (tx_uxp_host_send_ready),
      .uxp_tx_host_send       (uxp_tx_host_send),
      .uxp_tx_local_send_valid(uxp_tx_local_send_valid),
      .tx_uxp_local_send_ready(tx_uxp_local_send_ready),
      .uxp_tx_local_send      (uxp_tx_local_send),
      .uxp_tx_local_ahead     (uxp_tx_local_ahead),
      .tx_uxp_host_start      (tx_uxp_host_start),
      .uxp_tx_ctx_queued      (uxp_tx_ctx_queued),
      .tx_uxp_send_done_valid (tx_uxp_send_done_valid),
      .tx_uxp_send_done       (tx_uxp_send_done),
      .uxp_tx_ctl_valid       (uxp_tx_ctl_valid),
      .tx_uxp_ctl_ready       (tx_uxp_ctl_ready),
      .uxp_tx_ctl             (uxp_tx_ctl),
      .rx_tx_ctl_valid        (rx_tx_ctl_valid),
      .tx_rx_ctl_ready        (tx_rx_ctl_ready),
      .rx_tx_ctl              (rx_tx_ctl),
      .seq_tx_ctl_valid       (seq_tx_ctl_valid),
      .tx_seq_ctl_ready       (tx_seq_ctl_ready),
      .seq_tx_ctl             (seq_tx_ctl),
      .tx_scr_rd_valid        (tx_scr_rd_valid),
      .scr_tx_rd_ready        (scr_tx_rd_ready),
      .tx_scr_rd_addr         (tx_scr_rd_addr),
      .scr_tx_rd_data_valid   (scr_tx_rd_data_valid),
      .scr_tx_rd_data         (scr_tx_rd_data),
      .tx_dma_rd_valid        (tx_dma_rd_valid),
      .dma_tx_rd_ready        (dma_tx_rd_ready),
      .tx_dma_rd              (tx_dma_rd),
      .dma_tx_beat_valid      (dma_tx_beat_valid),
      .tx_dma_beat_ready      (tx_dma_beat_ready),
      .dma_tx_beat            (dma_tx_beat),
      .m_axis_tx_tdata        (m_axis_tx_tdata),
      .m_axis_tx_tkeep        (m_axis_tx_tkeep),
      .m_axis_tx_tlast        (m_axis_tx_tlast),
      .m_axis_tx_tuser        (m_axis_tx_tuser),
      .m_axis_tx_tvalid       (m_axis_tx_tvalid),
      .m_axis_tx_tready       (m_axis_tx_tready),
      .tx_uxp_ctx_busy        (tx_uxp_ctx_busy),
      .tx_seq_ctx_dead        (tx_seq_ctx_dead),
      .seq_tx_ctx_keys        (seq_rx_ctx_keys)
  );

  erm_pkt_rx u_pkt_rx (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_all_ctl     (regs_all_ctl),
      .all_rx_init_done (all_init_done),
      .s_axis_rx_tdata  (s_axis_rx_tdata),
      .s_axis_rx_tkeep  (s_axis_rx_tkeep),
      .s_axis_rx_tlast  (s_axis_rx_tlast),
      .s_axis_rx_tuser  (s_axis_rx_tuser),
      .s_axis_rx_tvalid (s_axis_rx_tvalid),
      .s_axis_rx_tready (s_axis_rx_tready),
      .rx_comm_rd_valid (rx_comm_rd_valid),
      .rx_comm_rd_comm  (rx_comm_rd_comm),
      .comm_rx_rsp      (comm_rx_rsp),
      .seq_rx_ctx_keys  (seq_rx_ctx_keys),
      .rx_uxp_beat_valid(rx_uxp_beat_valid),
      .uxp_rx_beat_ready(uxp_rx_beat_ready),
      .rx_uxp_beat      (rx_uxp_beat),
      .rx_tx_ctl_valid  (rx_tx_ctl_valid),
      .tx_rx_ctl_ready  (tx_rx_ctl_ready),
      .rx_tx_ctl        (rx_tx_ctl),
      .rx_seq_abort     (rx_seq_abort),
      .rx_cnt_evt       (rx_cnt_evt),
      .cnt_rx_hold      (cnt_rx_hold)
  );

endmodule
