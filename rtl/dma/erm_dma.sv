// The DMA engine is the one AXI4 master toward host memory. Reads of command fetch, loads and
// host-packet payloads reserve reorder-buffer space before their AR goes out, use one ID per
// burst and are returned to each client in its own request order, realigned to line byte 0.
// Write-backs, received payload and completion entries share the write channels, with bursts
// cut at 4 KiB pages and done events that wait for the write responses. Dead requests, of an
// aborting context or an earlier life of its slot, are skipped without a burst unless they have
// started, and bursts answered with an error are reported to the registers and abort their
// context.
module erm_dma
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 master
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

    // command fetch
    input  logic            sq_dma_fetch_valid,
    output logic            dma_sq_fetch_ready,
    input  erm_fetch_req_t  sq_dma_fetch,
    output logic            dma_sq_beat_valid,
    input  logic            sq_dma_beat_ready,
    output erm_fetch_beat_t dma_sq_beat,

    // loads into scratch
    input  logic          seq_dma_load_valid,
    output logic          dma_seq_load_ready,
    input  erm_load_req_t seq_dma_load,
    output logic          dma_seq_load_done_valid,
    output erm_dma_done_t dma_seq_load_done,
    output logic          dma_scr_wr_valid,
    input  logic          scr_dma_wr_ready,
    output erm_scr_wr_t   dma_scr_wr,
    output inc_t          dma_scr_wr_inc,

    // write-back from scratch
    input  logic          seq_dma_wb_valid,
    output logic          dma_seq_wb_ready,
    input  erm_wb_req_t   seq_dma_wb,
    output logic          dma_seq_wb_done_valid,
    output erm_dma_done_t dma_seq_wb_done,
    output logic          dma_scr_rd_valid,
    input  logic          scr_dma_rd_ready,
    output erm_scr_addr_t dma_scr_rd_addr,
    input  logic          scr_dma_rd_data_valid,
    input  line_t         scr_dma_rd_data,

    // host-sourced packet payload
    input  logic           tx_dma_rd_valid,
    output logic           dma_tx_rd_ready,
    input  erm_txrd_req_t  tx_dma_rd,
    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat,

    // received payload to host
    input  logic             cmb_dma_hostwr_valid,
    output logic             dma_cmb_hostwr_ready,
    input  erm_hostwr_beat_t cmb_dma_hostwr,
    output logic             dma_uxp_hostwr_done_valid,
    output erm_dma_done_t    dma_uxp_hostwr_done,

    // completion bursts
    input  logic            cq_dma_wr_valid,
    output logic            dma_cq_wr_ready,
    input  erm_cplwr_req_t  cq_dma_wr,
    input  logic            cq_dma_beat_valid,
    output logic            dma_cq_beat_ready,
    input  erm_cplwr_beat_t cq_dma_beat,
    output logic            dma_cq_wr_done,
    output logic            dma_cq_wr_err,

    // aborting contexts and the slots' tags, and the errors of host memory
    input  erm_ctx_key_t  [N_CTX-1:0] seq_dma_ctx_keys,
    output erm_abort_t                dma_seq_abort,
    output erm_host_err_t             dma_regs_err,

    // load lines written by scratch, contexts with started work
    input  logic             scr_dma_wr_done,
    output logic [N_CTX-1:0] dma_seq_ctx_busy,
    output logic [N_CTX-1:0] dma_seq_ctx_dead
);

  logic                                         active_q;

  // read path
  logic                                         request_issue_item_valid;
  logic                                         issue_request_item_ready;
  rd_item_t                                     request_issue_item;
  logic         [RD_CLIENTS-1:0]                request_reader_grant;
  rd_walk_t                                     request_reader_walk;
  realign_t                                     request_path_realign;
  ring_id_t                                     request_path_ring;
  load_tag_t                                    request_path_load;
  ctx_id_t                                      request_path_tx_ctx;
  inc_t                                         request_path_tx_inc;
  logic                                         request_path_tx_dead;
  logic                                         request_busy_load_queued;
  logic                                         request_busy_load_dropped;
  logic                                         hostwr_busy_queue_push_valid;
  ctx_id_t                                      hostwr_busy_queue_push_ctx;
  logic                                         hostwr_busy_queue_drop_valid;
  ctx_id_t                                      hostwr_busy_queue_drop_ctx;
  logic                                         path_busy_load_end_valid;
  ctx_id_t                                      path_busy_load_end_ctx;
  logic                                         wb_busy_start_valid;
  ctx_id_t                                      wb_busy_start_ctx;
  logic                                         wb_busy_read_end_valid;
  ctx_id_t                                      wb_busy_read_end_ctx;
  logic                                         wb_busy_retire_end_valid;
  ctx_id_t                                      wb_busy_retire_end_ctx;
  logic                                         hostwr_busy_start_valid;
  ctx_id_t                                      hostwr_busy_start_ctx;
  logic                                         hostwr_busy_end_valid;
  ctx_id_t                                      hostwr_busy_end_ctx;
  logic                                         issue_response_synth_valid;
  logic                                         response_issue_synth_ready;
  synth_burst_t                                 issue_response_synth;
  logic                                         response_reader_fill_err;
  logic                                         response_reader_arrive_err;
  logic         [RD_CLIENTS-1:0]                reader_path_err;
  logic                                         response_err_valid;
  rd_client_e                                   response_err_client;
  ctx_id_t                                      response_err_owner;
  line_addr_t                                   response_err_line;
  logic                                         response_err_decerr;
  logic         [RD_CLIENTS-1:0]                reader_request_space;
  logic         [RD_CLIENTS-1:0]                path_request_space;
  tx_slot_t                                     reader_request_slot;
  // only the host-packet reader's request slot travels with the reads
  /* verilator lint_off UNUSEDSIGNAL */
  tx_slot_t                                     fetch_reader_slot;
  tx_slot_t                                     load_reader_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  qpos_t        [RD_CLIENTS-1:0]                reader_issue_block_tail;
  logic         [RD_CLIENTS-1:0]                issue_reader_block_push;
  rob_block_t                                   issue_reader_block;
  logic         [RD_CLIENTS-1:0]                reader_all_release_valid;
  rob_block_t   [RD_CLIENTS-1:0]                reader_issue_release_block;

  logic                                         response_issue_id_release_valid;
  logic         [   RD_ID_W-1:0]                response_issue_id_release_id;
  logic                                         issue_response_id_write_valid;
  logic         [   RD_ID_W-1:0]                issue_response_id_write_id;
  rd_id_entry_t                                 issue_response_id_write_entry;

  logic                                         response_rob_wr_valid;
  logic                                         response_rob_wr_bank;
  rob_addr_t                                    response_rob_wr_addr;
  line_t                                        response_rob_wr_data;
  logic         [RD_CLIENTS-1:0]                response_reader_fill_valid;
  qpos_t                                        response_reader_fill_qpos;
  logic         [  ROB_SLOT_W:0]                response_reader_fill_level;
  logic                                         response_reader_arrive_valid;
  tx_slot_t                                     response_reader_arrive_slot;

  logic         [RD_CLIENTS-1:0][ROB_BANKS-1:0] reader_rob_req;
  rob_addr_t    [RD_CLIENTS-1:0][ROB_BANKS-1:0] reader_rob_addr;
  logic         [RD_CLIENTS-1:0][ROB_BANKS-1:0] rob_reader_gnt;
  line_t        [ ROB_BANKS-1:0]                rob_reader_data;

  logic         [RD_CLIENTS-1:0]                reader_path_valid;
  logic         [RD_CLIENTS-1:0]                path_reader_ready;
  line_t        [RD_CLIENTS-1:0]                reader_path_data;
  logic         [RD_CLIENTS-1:0]                reader_path_last;

  // write path
  logic         [WR_CLIENTS-1:0]                client_wr_aw_valid;
  wr_burst_t    [WR_CLIENTS-1:0]                client_wr_aw_burst;
  retire_idx_t  [WR_CLIENTS-1:0]                client_wr_aw_idx;
  logic         [WR_CLIENTS-1:0]                wr_client_aw_ready;
  logic         [WR_CLIENTS-1:0]                client_wr_w_valid;
  wr_beat_t     [WR_CLIENTS-1:0]                client_wr_w_beat;
  logic         [WR_CLIENTS-1:0]                wr_client_w_ready;
  logic         [WR_CLIENTS-1:0]                wr_client_b_valid;
  retire_idx_t                                  wr_client_b_idx;
  wr_resp_t                                     wr_client_b_resp;
  ctx_id_t                                      wb_err_ctx;
  ctx_id_t                                      hostwr_err_ctx;
  ctx_id_t                                      cq_err_queue;
  logic                                         wr_err_valid;
  wr_client_e                                   wr_err_client;
  ctx_id_t                                      wr_err_owner;

  // ports take nothing while in reset and open one cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // FP8 widening and narrowing at the client ports
  logic             load_fp8_valid;
  logic             fp8_load_ready;
  erm_scr_wr_t      load_fp8_line;
  inc_t             load_fp8_inc;
  // the HPC build has no widening
  /* verilator lint_off UNUSEDSIGNAL */
  widen_t           load_fp8_widen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             fp8_load_done;
  logic             tx_request_valid;
  logic             tx_request_ready;
  logic             tx_request_space;
  logic             path_fp8_valid;
  logic             fp8_path_ready;
  erm_txrd_beat_t   path_fp8_beat;
  logic             fp8_hostwr_valid;
  logic             hostwr_fp8_ready;
  erm_hostwr_beat_t fp8_hostwr_beat;

  // reservation and AR
  erm_dma_rd_req u_rd_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active_q),
      .sq_dma_fetch_valid(sq_dma_fetch_valid),
      .dma_sq_fetch_ready(dma_sq_fetch_ready),
      .sq_dma_fetch      (sq_dma_fetch),
      .seq_dma_load_valid(seq_dma_load_valid),
      .dma_seq_load_ready(dma_seq_load_ready),
      .seq_dma_load      (seq_dma_load),
      .tx_dma_rd_valid   (tx_request_valid),
      .dma_tx_rd_ready   (tx_request_ready),
      .tx_dma_rd         (tx_dma_rd),
      .ctx_keys          (seq_dma_ctx_keys),
      .tx_dead           (request_path_tx_dead),
      .load_queued       (request_busy_load_queued),
      .load_dropped      (request_busy_load_dropped),
      .item_valid        (request_issue_item_valid),
      .item_ready        (issue_request_item_ready),
      .item              (request_issue_item),
      .grant             (request_reader_grant),
      .grant_walk        (request_reader_walk),
      .grant_realign     (request_path_realign),
      .grant_ring        (request_path_ring),
      .grant_load        (request_path_load),
      .grant_tx_ctx      (request_path_tx_ctx),
      .grant_tx_inc      (request_path_tx_inc),
      .walk_space        (reader_request_space),
      .path_space        (path_request_space),
      .tx_slot           (reader_request_slot),
      .release_valid     (reader_all_release_valid)
  );

  erm_dma_rd_issue u_rd_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid      (request_issue_item_valid),
      .item_ready      (issue_request_item_ready),
      .item            (request_issue_item),
      .ctx_keys        (seq_dma_ctx_keys),
      .block_tail      (reader_issue_block_tail),
      .block_push      (issue_reader_block_push),
      .block_pushed    (issue_reader_block),
      .release_valid   (reader_all_release_valid),
      .release_block   (reader_issue_release_block),
      .id_release_valid(response_issue_id_release_valid),
      .id_release_id   (response_issue_id_release_id),
      .id_write_valid  (issue_response_id_write_valid),
      .id_write_id     (issue_response_id_write_id),
      .id_write_entry  (issue_response_id_write_entry),
      .synth_valid     (issue_response_synth_valid),
      .synth_ready     (response_issue_synth_ready),
      .synth_burst     (issue_response_synth),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready)
  );

  // R and the reorder buffer
  erm_dma_rd_resp u_rd_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .id_write_valid  (issue_response_id_write_valid),
      .id_write_id     (issue_response_id_write_id),
      .id_write_entry  (issue_response_id_write_entry),
      .synth_valid     (issue_response_synth_valid),
      .synth_ready     (response_issue_synth_ready),
      .synth_burst     (issue_response_synth),
      .tx_bank_req     (reader_rob_req[RDC_TX]),
      .rob_wr_valid    (response_rob_wr_valid),
      .rob_wr_bank     (response_rob_wr_bank),
      .rob_wr_addr     (response_rob_wr_addr),
      .rob_wr_data     (response_rob_wr_data),
      .fill_valid      (response_reader_fill_valid),
      .fill_qpos       (response_reader_fill_qpos),
      .fill_level      (response_reader_fill_level),
      .fill_err        (response_reader_fill_err),
      .arrive_valid    (response_reader_arrive_valid),
      .arrive_slot     (response_reader_arrive_slot),
      .arrive_err      (response_reader_arrive_err),
      .id_release_valid(response_issue_id_release_valid),
      .id_release_id   (response_issue_id_release_id),
      .err_valid       (response_err_valid),
      .err_client      (response_err_client),
      .err_owner       (response_err_owner),
      .err_line        (response_err_line),
      .err_decerr      (response_err_decerr)
  );

  erm_dma_rob u_rob (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(response_rob_wr_valid),
      .wr_bank (response_rob_wr_bank),
      .wr_addr (response_rob_wr_addr),
      .wr_data (response_rob_wr_data),
      .rd_req  (reader_rob_req),
      .rd_addr (reader_rob_addr),
      .rd_gnt  (rob_reader_gnt),
      .rd_data (rob_reader_data)
  );

  // one reader per client
  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_FETCH_MAX_BLOCKS),
      .REQ_DEPTH    (4),
      .WINDOW       (2),
      .WHOLE_REQUEST(1'b0)
  ) u_fetch_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (request_reader_grant[RDC_FETCH]),
      .req_walk     (request_reader_walk),
      .req_space    (reader_request_space[RDC_FETCH]),
      .req_slot     (fetch_reader_slot),
      .block_push   (issue_reader_block_push[RDC_FETCH]),
      .block_pushed (issue_reader_block),
      .block_tail   (reader_issue_block_tail[RDC_FETCH]),
      .fill_valid   (response_reader_fill_valid[RDC_FETCH]),
      .fill_qpos    (response_reader_fill_qpos),
      .fill_level   (response_reader_fill_level),
      .fill_err     (response_reader_fill_err),
      .arrive_valid (1'b0),
      .arrive_slot  ('0),
      .arrive_err   (1'b0),
      .bank_req     (reader_rob_req[RDC_FETCH]),
      .bank_addr    (reader_rob_addr[RDC_FETCH]),
      .bank_gnt     (rob_reader_gnt[RDC_FETCH]),
      .bank_rdata   (rob_reader_data),
      .out_valid    (reader_path_valid[RDC_FETCH]),
      .out_ready    (path_reader_ready[RDC_FETCH]),
      .out_data     (reader_path_data[RDC_FETCH]),
      .out_last     (reader_path_last[RDC_FETCH]),
      .out_err      (reader_path_err[RDC_FETCH]),
      .release_valid(reader_all_release_valid[RDC_FETCH]),
      .release_block(reader_issue_release_block[RDC_FETCH])
  );

  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_BLOCKS),
      .REQ_DEPTH    (32),
      .WINDOW       (4),
      .WHOLE_REQUEST(1'b0)
  ) u_load_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (request_reader_grant[RDC_LOAD]),
      .req_walk     (request_reader_walk),
      .req_space    (reader_request_space[RDC_LOAD]),
      .req_slot     (load_reader_slot),
      .block_push   (issue_reader_block_push[RDC_LOAD]),
      .block_pushed (issue_reader_block),
      .block_tail   (reader_issue_block_tail[RDC_LOAD]),
      .fill_valid   (response_reader_fill_valid[RDC_LOAD]),
      .fill_qpos    (response_reader_fill_qpos),
      .fill_level   (response_reader_fill_level),
      .fill_err     (response_reader_fill_err),
      .arrive_valid (1'b0),
      .arrive_slot  ('0),
      .arrive_err   (1'b0),
      .bank_req     (reader_rob_req[RDC_LOAD]),
      .bank_addr    (reader_rob_addr[RDC_LOAD]),
      .bank_gnt     (rob_reader_gnt[RDC_LOAD]),
      .bank_rdata   (rob_reader_data),
      .out_valid    (reader_path_valid[RDC_LOAD]),
      .out_ready    (path_reader_ready[RDC_LOAD]),
      .out_data     (reader_path_data[RDC_LOAD]),
      .out_last     (reader_path_last[RDC_LOAD]),
      .out_err      (reader_path_err[RDC_LOAD]),
      .release_valid(reader_all_release_valid[RDC_LOAD]),
      .release_block(reader_issue_release_block[RDC_LOAD])
  );

  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_BLOCKS),
      .REQ_DEPTH    (TX_SLOTS),
      .WINDOW       (8),
      .WHOLE_REQUEST(1'b1),
      .PRIME        (1'b1)
  ) u_tx_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (request_reader_grant[RDC_TX]),
      .req_walk     (request_reader_walk),
      .req_space    (reader_request_space[RDC_TX]),
      .req_slot     (reader_request_slot),
      .block_push   (issue_reader_block_push[RDC_TX]),
      .block_pushed (issue_reader_block),
      .block_tail   (reader_issue_block_tail[RDC_TX]),
      .fill_valid   (response_reader_fill_valid[RDC_TX]),
      .fill_qpos    (response_reader_fill_qpos),
      .fill_level   (response_reader_fill_level),
      .fill_err     (response_reader_fill_err),
      .arrive_valid (response_reader_arrive_valid),
      .arrive_slot  (response_reader_arrive_slot),
      .arrive_err   (response_reader_arrive_err),
      .bank_req     (reader_rob_req[RDC_TX]),
      .bank_addr    (reader_rob_addr[RDC_TX]),
      .bank_gnt     (rob_reader_gnt[RDC_TX]),
      .bank_rdata   (rob_reader_data),
      .out_valid    (reader_path_valid[RDC_TX]),
      .out_ready    (path_reader_ready[RDC_TX]),
      .out_data     (reader_path_data[RDC_TX]),
      .out_last     (reader_path_last[RDC_TX]),
      .out_err      (reader_path_err[RDC_TX]),
      .release_valid(reader_all_release_valid[RDC_TX]),
      .release_block(reader_issue_release_block[RDC_TX])
  );

  // client returns
  erm_dma_fetch_path u_fetch_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .info_push        (request_reader_grant[RDC_FETCH]),
      .info_ring        (request_path_ring),
      .info_realign     (request_path_realign),
      .info_space       (path_request_space[RDC_FETCH]),
      .raw_valid        (reader_path_valid[RDC_FETCH]),
      .raw_ready        (path_reader_ready[RDC_FETCH]),
      .raw_data         (reader_path_data[RDC_FETCH]),
      .raw_last         (reader_path_last[RDC_FETCH]),
      .raw_err          (reader_path_err[RDC_FETCH]),
      .dma_sq_beat_valid(dma_sq_beat_valid),
      .sq_dma_beat_ready(sq_dma_beat_ready),
      .dma_sq_beat      (dma_sq_beat)
  );

  erm_dma_load_path u_load_path (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .info_push              (request_reader_grant[RDC_LOAD]),
      .info_load              (request_path_load),
      .info_realign           (request_path_realign),
      .info_space             (path_request_space[RDC_LOAD]),
      .raw_valid              (reader_path_valid[RDC_LOAD]),
      .raw_ready              (path_reader_ready[RDC_LOAD]),
      .raw_data               (reader_path_data[RDC_LOAD]),
      .raw_last               (reader_path_last[RDC_LOAD]),
      .raw_err                (reader_path_err[RDC_LOAD]),
      .ctx_keys               (seq_dma_ctx_keys),
      .dma_scr_wr_valid       (load_fp8_valid),
      .scr_dma_wr_ready       (fp8_load_ready),
      .dma_scr_wr             (load_fp8_line),
      .dma_scr_wr_inc         (load_fp8_inc),
      .dma_scr_wr_widen       (load_fp8_widen),
      .scr_dma_wr_done        (fp8_load_done),
      .dma_seq_load_done_valid(dma_seq_load_done_valid),
      .dma_seq_load_done      (dma_seq_load_done),
      .end_valid              (path_busy_load_end_valid),
      .end_ctx                (path_busy_load_end_ctx)
  );

  erm_dma_tx_path u_tx_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .info_push        (request_reader_grant[RDC_TX] || request_path_tx_dead),
      .info_dead        (request_path_tx_dead),
      .info_realign     (request_path_realign),
      .info_ctx         (request_path_tx_ctx),
      .info_inc         (request_path_tx_inc),
      .info_space       (path_request_space[RDC_TX]),
      .ctx_keys         (seq_dma_ctx_keys),
      .raw_valid        (reader_path_valid[RDC_TX]),
      .raw_ready        (path_reader_ready[RDC_TX]),
      .raw_data         (reader_path_data[RDC_TX]),
      .raw_last         (reader_path_last[RDC_TX]),
      .raw_err          (reader_path_err[RDC_TX]),
      .dma_tx_beat_valid(path_fp8_valid),
      .tx_dma_beat_ready(fp8_path_ready),
      .dma_tx_beat      (path_fp8_beat)
  );

  if (ERM_BUILD == ERM_BUILD_AI) begin : g_fp8
    typedef struct packed {
      erm_scr_wr_t wr;
      inc_t        inc;
    } scr_line_t;

    logic             fp8_port_valid;
    logic             port_fp8_ready;
    erm_scr_wr_t      fp8_port_wr;
    inc_t             fp8_port_inc;
    scr_line_t        port_scr_line;

    logic             fp8_port_beat_valid;
    logic             port_fp8_beat_ready;
    erm_txrd_beat_t   fp8_port_beat;
    logic             hostwr_port_ready;
    logic             port_fp8_hostwr_valid;
    logic             fp8_port_hostwr_ready;
    erm_hostwr_beat_t port_fp8_hostwr;

    erm_dma_fp8_load u_fp8_load (
        .clk             (clk),
        .rst_n           (rst_n),
        .load_fp8_valid  (load_fp8_valid),
        .fp8_load_ready  (fp8_load_ready),
        .load_fp8_line   (load_fp8_line),
        .load_fp8_inc    (load_fp8_inc),
        .load_fp8_widen  (load_fp8_widen),
        .fp8_load_done   (fp8_load_done),
        .dma_scr_wr_valid(fp8_port_valid),
        .scr_dma_wr_ready(port_fp8_ready),
        .dma_scr_wr      (fp8_port_wr),
        .dma_scr_wr_inc  (fp8_port_inc),
        .scr_dma_wr_done (scr_dma_wr_done)
    );

    // The widening unit's output valid picks every data bit of the line, so the scratch port
    // is registered here, a cycle after the pick. Lines leave in the order they were counted
    // for their acknowledgements. The payload port after its own widening is registered
    // for the same reason.
    erm_pipe_reg #(
        .data_t(scr_line_t)
    ) u_scr_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fp8_port_valid),
        .in_ready (port_fp8_ready),
        .in_data  ({fp8_port_wr, fp8_port_inc}),
        .out_valid(dma_scr_wr_valid),
        .out_ready(scr_dma_wr_ready),
        .out_data (port_scr_line)
    );

    assign dma_scr_wr = port_scr_line.wr;
    assign dma_scr_wr_inc = port_scr_line.inc;

    erm_dma_fp8_tx u_fp8_tx (
        .clk              (clk),
        .rst_n            (rst_n),
        .request_valid    (tx_request_valid && tx_request_ready),
        .request_dtype    (tx_dma_rd.src_dtype),
        .request_bytes    (tx_dma_rd.bytes),
        .request_space    (tx_request_space),
        .path_fp8_valid   (path_fp8_valid),
        .fp8_path_ready   (fp8_path_ready),
        .path_fp8_beat    (path_fp8_beat),
        .dma_tx_beat_valid(fp8_port_beat_valid),
        .tx_dma_beat_ready(port_fp8_beat_ready),
        .dma_tx_beat      (fp8_port_beat)
    );

    erm_pipe_reg #(
        .data_t(erm_txrd_beat_t)
    ) u_tx_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fp8_port_beat_valid),
        .in_ready (port_fp8_beat_ready),
        .in_data  (fp8_port_beat),
        .out_valid(dma_tx_beat_valid),
        .out_ready(tx_dma_beat_ready),
        .out_data (dma_tx_beat)
    );

    // The narrowing's ready comes from deep in the unit, so received beats enter through a
    // register slice whose ready is a flop.
    erm_pipe_reg #(
        .data_t(erm_hostwr_beat_t)
    ) u_hostwr_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cmb_dma_hostwr_valid && active_q),
        .in_ready (hostwr_port_ready),
        .in_data  (cmb_dma_hostwr),
        .out_valid(port_fp8_hostwr_valid),
        .out_ready(fp8_port_hostwr_ready),
        .out_data (port_fp8_hostwr)
    );

    assign dma_cmb_hostwr_ready = active_q && hostwr_port_ready;

    erm_dma_fp8_hostwr u_fp8_hostwr (
        .clk             (clk),
        .rst_n           (rst_n),
        .cmb_fp8_valid   (port_fp8_hostwr_valid),
        .fp8_cmb_ready   (fp8_port_hostwr_ready),
        .cmb_fp8_beat    (port_fp8_hostwr),
        .fp8_hostwr_valid(fp8_hostwr_valid),
        .hostwr_fp8_ready(hostwr_fp8_ready),
        .fp8_hostwr_beat (fp8_hostwr_beat)
    );
  end else begin : g_fp32
    assign dma_scr_wr_valid = load_fp8_valid;
    assign fp8_load_ready = scr_dma_wr_ready;
    assign dma_scr_wr = load_fp8_line;
    assign dma_scr_wr_inc = load_fp8_inc;
    assign fp8_load_done = scr_dma_wr_done;
    assign tx_request_space = 1'b1;
    assign dma_tx_beat_valid = path_fp8_valid;
    assign fp8_path_ready = tx_dma_beat_ready;
    assign dma_tx_beat = path_fp8_beat;
    assign fp8_hostwr_valid = cmb_dma_hostwr_valid;
    assign dma_cmb_hostwr_ready = hostwr_fp8_ready;
    assign fp8_hostwr_beat = cmb_dma_hostwr;
  end

  // payload requests wait while the widening has no room to note them
  assign tx_request_valid = tx_dma_rd_valid && tx_request_space;
  assign dma_tx_rd_ready  = tx_request_ready && tx_request_space;

  // write clients
  erm_dma_wb u_wb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .active               (active_q),
      .seq_dma_wb_valid     (seq_dma_wb_valid),
      .dma_seq_wb_ready     (dma_seq_wb_ready),
      .seq_dma_wb           (seq_dma_wb),
      .dma_seq_wb_done_valid(dma_seq_wb_done_valid),
      .dma_seq_wb_done      (dma_seq_wb_done),
      .dma_scr_rd_valid     (dma_scr_rd_valid),
      .scr_dma_rd_ready     (scr_dma_rd_ready),
      .dma_scr_rd_addr      (dma_scr_rd_addr),
      .scr_dma_rd_data_valid(scr_dma_rd_data_valid),
      .scr_dma_rd_data      (scr_dma_rd_data),
      .aw_valid             (client_wr_aw_valid[WRC_WB]),
      .aw_burst             (client_wr_aw_burst[WRC_WB]),
      .aw_idx               (client_wr_aw_idx[WRC_WB]),
      .aw_ready             (wr_client_aw_ready[WRC_WB]),
      .w_valid              (client_wr_w_valid[WRC_WB]),
      .w_beat               (client_wr_w_beat[WRC_WB]),
      .w_ready              (wr_client_w_ready[WRC_WB]),
      .b_valid              (wr_client_b_valid[WRC_WB]),
      .b_idx                (wr_client_b_idx),
      .b_err                (wr_client_b_resp.err),
      .b_ctx                (wb_err_ctx),
      .ctx_keys             (seq_dma_ctx_keys),
      .start_valid          (wb_busy_start_valid),
      .start_ctx            (wb_busy_start_ctx),
      .read_end_valid       (wb_busy_read_end_valid),
      .read_end_ctx         (wb_busy_read_end_ctx),
      .retire_end_valid     (wb_busy_retire_end_valid),
      .retire_end_ctx       (wb_busy_retire_end_ctx)
  );

  erm_dma_hostwr u_hostwr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .active                   (active_q),
      .cmb_dma_hostwr_valid     (fp8_hostwr_valid),
      .dma_cmb_hostwr_ready     (hostwr_fp8_ready),
      .cmb_dma_hostwr           (fp8_hostwr_beat),
      .dma_uxp_hostwr_done_valid(dma_uxp_hostwr_done_valid),
      .dma_uxp_hostwr_done      (dma_uxp_hostwr_done),
      .aw_valid                 (client_wr_aw_valid[WRC_HOST]),
      .aw_burst                 (client_wr_aw_burst[WRC_HOST]),
      .aw_idx                   (client_wr_aw_idx[WRC_HOST]),
      .aw_ready                 (wr_client_aw_ready[WRC_HOST]),
      .w_valid                  (client_wr_w_valid[WRC_HOST]),
      .w_beat                   (client_wr_w_beat[WRC_HOST]),
      .w_ready                  (wr_client_w_ready[WRC_HOST]),
      .b_valid                  (wr_client_b_valid[WRC_HOST]),
      .b_idx                    (wr_client_b_idx),
      .b_err                    (wr_client_b_resp.err),
      .b_ctx                    (hostwr_err_ctx),
      .ctx_keys                 (seq_dma_ctx_keys),
      .start_valid              (hostwr_busy_start_valid),
      .start_ctx                (hostwr_busy_start_ctx),
      .end_valid                (hostwr_busy_end_valid),
      .end_ctx                  (hostwr_busy_end_ctx),
      .queue_push_valid         (hostwr_busy_queue_push_valid),
      .queue_push_ctx           (hostwr_busy_queue_push_ctx),
      .queue_drop_valid         (hostwr_busy_queue_drop_valid),
      .queue_drop_ctx           (hostwr_busy_queue_drop_ctx)
  );

  erm_dma_cq u_cq (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active_q),
      .cq_dma_wr_valid  (cq_dma_wr_valid),
      .dma_cq_wr_ready  (dma_cq_wr_ready),
      .cq_dma_wr        (cq_dma_wr),
      .cq_dma_beat_valid(cq_dma_beat_valid),
      .dma_cq_beat_ready(dma_cq_beat_ready),
      .cq_dma_beat      (cq_dma_beat),
      .dma_cq_wr_done   (dma_cq_wr_done),
      .dma_cq_wr_err    (dma_cq_wr_err),
      .aw_valid         (client_wr_aw_valid[WRC_CQ]),
      .aw_burst         (client_wr_aw_burst[WRC_CQ]),
      .aw_idx           (client_wr_aw_idx[WRC_CQ]),
      .aw_ready         (wr_client_aw_ready[WRC_CQ]),
      .w_valid          (client_wr_w_valid[WRC_CQ]),
      .w_beat           (client_wr_w_beat[WRC_CQ]),
      .w_ready          (wr_client_w_ready[WRC_CQ]),
      .b_valid          (wr_client_b_valid[WRC_CQ]),
      .b_idx            (wr_client_b_idx),
      .b_err            (wr_client_b_resp.err),
      .b_owner          (cq_err_queue)
  );

  erm_dma_wr u_wr (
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
      .aw_valid     (client_wr_aw_valid),
      .aw_burst     (client_wr_aw_burst),
      .aw_idx       (client_wr_aw_idx),
      .aw_ready     (wr_client_aw_ready),
      .w_valid      (client_wr_w_valid),
      .w_beat       (client_wr_w_beat),
      .w_ready      (wr_client_w_ready),
      .b_valid      (wr_client_b_valid),
      .b_idx        (wr_client_b_idx),
      .b_resp       (wr_client_b_resp)
  );

  // error reports
  assign wr_err_valid = (wr_client_b_valid != '0) && wr_client_b_resp.err;
  assign wr_err_client = wr_client_b_valid[WRC_HOST] ? WRC_HOST :
      wr_client_b_valid[WRC_CQ] ? WRC_CQ : WRC_WB;
  assign wr_err_owner = wr_client_b_valid[WRC_HOST] ? hostwr_err_ctx :
      wr_client_b_valid[WRC_CQ] ? cq_err_queue : wb_err_ctx;

  erm_dma_err u_err (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (response_err_valid),
      .rd_client    (response_err_client),
      .rd_owner     (response_err_owner),
      .rd_line      (response_err_line),
      .rd_decerr    (response_err_decerr),
      .wr_valid     (wr_err_valid),
      .wr_client    (wr_err_client),
      .wr_owner     (wr_err_owner),
      .wr_line      (wr_client_b_resp.line),
      .wr_decerr    (wr_client_b_resp.decerr),
      .dma_regs_err (dma_regs_err),
      .dma_seq_abort(dma_seq_abort)
  );

  // started work per context
  // a load leaves the intake at its reservation or its drop, both with the intake head's context
  erm_dma_busy u_busy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx_keys               (seq_dma_ctx_keys),
      .load_queue_push_valid  (request_busy_load_queued),
      .load_queue_push_ctx    (seq_dma_load.ctx),
      .load_queue_pop_valid   (request_reader_grant[RDC_LOAD] || request_busy_load_dropped),
      .load_queue_pop_ctx     (request_path_load.ctx),
      .load_start_valid       (request_reader_grant[RDC_LOAD]),
      .load_start_ctx         (request_path_load.ctx),
      .load_end_valid         (path_busy_load_end_valid),
      .load_end_ctx           (path_busy_load_end_ctx),
      .wb_start_valid         (wb_busy_start_valid),
      .wb_start_ctx           (wb_busy_start_ctx),
      .wb_read_end_valid      (wb_busy_read_end_valid),
      .wb_read_end_ctx        (wb_busy_read_end_ctx),
      .wb_retire_end_valid    (wb_busy_retire_end_valid),
      .wb_retire_end_ctx      (wb_busy_retire_end_ctx),
      .hostwr_queue_push_valid(hostwr_busy_queue_push_valid),
      .hostwr_queue_push_ctx  (hostwr_busy_queue_push_ctx),
      .hostwr_queue_drop_valid(hostwr_busy_queue_drop_valid),
      .hostwr_queue_drop_ctx  (hostwr_busy_queue_drop_ctx),
      .hostwr_start_valid     (hostwr_busy_start_valid),
      .hostwr_start_ctx       (hostwr_busy_start_ctx),
      .hostwr_end_valid       (hostwr_busy_end_valid),
      .hostwr_end_ctx         (hostwr_busy_end_ctx),
      .dma_seq_ctx_busy       (dma_seq_ctx_busy),
      .dma_seq_ctx_dead       (dma_seq_ctx_dead)
  );

endmodule
