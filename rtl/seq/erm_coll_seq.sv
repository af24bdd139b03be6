// Collective sequencer: admission, 64 contexts, the pair schedule, completion and abort
//
// Admission checks and sizes each ring command and sets up a context. The
// scheduler runs every chunk through loads, fold, recursive-doubling or
// halving-doubling steps and write-back, one event per cycle, and the issue
// pipeline turns its work into posts, early sends, loads and write-backs.
// The context table ends each collective with the kill on abort, the pages
// back and the completion, and an aborted one sends its abort packets from
// the kill on.
module erm_coll_seq
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // the settings are used by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctl_t regs_all_ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // admission offer from the rings
    input  logic      sq_seq_cmd_valid,
    output logic      seq_sq_cmd_ready,
    input  erm_cmd_t  sq_seq_cmd,
    input  ring_id_t  sq_seq_ring,
    input  ring_idx_t sq_seq_head,
    output logic      seq_sq_result_valid,
    output ring_id_t  seq_sq_result_ring,
    output logic      seq_sq_result_taken,
    output npages_t   seq_sq_result_pages,
    output npages_t   seq_sq_free_pages,
    output logic      seq_sq_ctx_avail,

    // communicator table
    output logic            seq_comm_rd_valid,
    input  logic            comm_seq_rd_ready,
    output comm_id_t        seq_comm_rd_comm,
    input  logic            comm_seq_rsp_valid,
    input  erm_comm_rsp_t   comm_seq_rsp,
    output logic            seq_comm_admit_valid,
    output comm_id_t        seq_comm_admit_comm,
    output logic            seq_comm_commit_valid,
    input  logic            comm_seq_commit_ready,
    output erm_commit_req_t seq_comm_commit,
    input  logic            comm_seq_commit_done,
    input  commit_res_e     comm_seq_commit_res,
    output logic            seq_comm_release_valid,
    output comm_id_t        seq_comm_release_comm,
    output gen_t            seq_comm_release_gen,
    input  logic            comm_all_destroy_valid,
    input  comm_id_t        comm_all_destroy_comm,

    // scratch pages
    output logic          seq_scr_alloc_valid,
    input  logic          scr_seq_alloc_ready,
    output erm_page_req_t seq_scr_alloc,
    input  logic          scr_seq_alloc_done,
    input  npages_t       scr_seq_alloc_pages,
    output logic          seq_scr_free_valid,
    input  logic          scr_seq_free_ready,
    output erm_page_req_t seq_scr_free,
    input  logic          scr_seq_free_done,
    input  npages_t       scr_seq_free_pages,

    // loads and write-backs
    output logic          seq_dma_load_valid,
    input  logic          dma_seq_load_ready,
    output erm_load_req_t seq_dma_load,
    input  logic          dma_seq_load_done_valid,
    input  erm_dma_done_t dma_seq_load_done,
    output logic          seq_dma_wb_valid,
    input  logic          dma_seq_wb_ready,
    output erm_wb_req_t   seq_dma_wb,
    input  logic          dma_seq_wb_done_valid,
    input  erm_dma_done_t dma_seq_wb_done,

    // match pipeline
    output logic            seq_uxp_post_valid,
    input  logic            uxp_seq_post_ready,
    output erm_post_t       seq_uxp_post,
    output logic            seq_uxp_post_early,
    input  logic            uxp_seq_early_room,
    output logic            seq_uxp_snap_valid,
    output erm_early_snap_t seq_uxp_snap,
    input  logic            uxp_seq_pair_done_valid,
    input  erm_dma_done_t   uxp_seq_pair_done,
    output logic            seq_uxp_kill_valid,
    output ctx_id_t         seq_uxp_kill_ctx,
    input  logic            uxp_seq_killed_valid,
    input  ctx_id_t         uxp_seq_killed_ctx,
    input  erm_abort_t      uxp_seq_abort,
    input  erm_abort_t      dma_seq_abort,

    // abort packets to partners
    output logic         seq_tx_ctl_valid,
    input  logic         tx_seq_ctl_ready,
    output erm_ctl_pkt_t seq_tx_ctl,

    // receive steering keys and abort packets
    output erm_ctx_key_t    [N_CTX-1:0] seq_rx_ctx_keys,
    input  erm_peer_abort_t             rx_seq_abort,

    // completions
    output logic                    seq_cq_cpl_valid,
    output erm_cpl_req_t            seq_cq_cpl,
    input  logic         [N_CQ-1:0] cq_seq_ready,

    // watchdog
    output logic    seq_wd_start_valid,
    output ctx_id_t seq_wd_start_ctx,
    output logic    seq_wd_stop_valid,
    output ctx_id_t seq_wd_stop_ctx,
    output logic    seq_wd_progress_valid,
    output ctx_id_t seq_wd_progress_ctx,
    input  logic    wd_seq_expire_valid,
    input  ctx_id_t wd_seq_expire_ctx,
    output logic    seq_wd_expire_ready,

    // counters and status
    output erm_cnt_evt_t           seq_cnt_evt,
    output logic                   seq_regs_idle,
    output logic         [CTX_W:0] seq_regs_live_count,

    // contexts with started DMA work, slots with dead work in the DMA engine or the packet builder
    input logic [N_CTX-1:0] dma_seq_ctx_busy,
    input logic [N_CTX-1:0] dma_seq_ctx_dead,
    input logic [N_CTX-1:0] tx_seq_ctx_dead
);

  // context set-up
  logic                          admit_valid;
  ctx_id_t                       admit_ctx;
  comm_id_t                      admit_comm;
  gen_t                          admit_gen;
  seq_t                          admit_seq;
  cq_id_t                        admit_cq;
  npages_t                       admit_pages;
  logic                          admit_copy;
  logic                          admit_fold_odd;
  logic                          admit_fold_even;
  logic                          admit_barrier;
  logic                          admit_halving;
  logic                          admit_tail;
  logic                          admit_tail_wide;
  logic         [           3:0] admit_steps;
  logic         [           2:0] admit_block_log;
  count_t                        admit_buffers;
  count_t                        admit_hd_window;
  chunk_t                        admit_last_chunk;
  pkt_bytes_t                    admit_last_bytes;
  logic         [           7:0] admit_buf_lines;
  handle_t      [N_PARTNERS-1:0] admit_handles;
  rank_t                         admit_rank;
  rank_t                         admit_survivor;
  logic                          admit_early_sends;
  logic                          admit_give_upper;
  logic         [     CHUNK_W:0] admit_hd_chunks;
  chunk_code_e                   admit_chunk_code;
  logic                          admit_early_abort;
  dtype_e                        admit_dtype;
  redop_e                        admit_op;
  logic                          admit_ftz;
  logic                          admit_narrow;
  addr_t                         admit_src_addr;
  addr_t                         admit_dst_addr;
  logic         [          63:0] admit_user_tag;
  ring_id_t                      admit_ring;
  ring_idx_t                     admit_sq_head;
  logic                          alloc_accept_valid;
  ctx_id_t                       alloc_accept_ctx;
  logic                          alloc_skip_valid;
  logic                          free_ctx_valid;
  ctx_id_t                       free_ctx;

  // early aborts
  comm_id_t                      early_comm;
  gen_t                          early_gen;
  seq_t                          early_seq;
  logic                          early_hit;
  logic                          early_drop;

  // context control
  logic         [     N_CTX-1:0] ctx_run;
  logic         [     N_CTX-1:0] ctx_abort;
  logic         [     N_CTX-1:0] ctx_done;
  logic         [     N_CTX-1:0] ctx_quiet;
  logic         [     N_CTX-1:0] post_hold;
  erm_ctx_key_t [     N_CTX-1:0] ctx_keys;
  logic         [     N_CTX-1:0] ctx_abortable;
  logic         [     N_CTX-1:0] ctx_fold;
  logic         [     N_CTX-1:0] ctx_doubling;
  logic         [           3:0] ctx_steps          [N_CTX];
  status_e                       ctx_reason         [N_CTX];
  logic         [     N_CTX-1:0] abort_req;
  status_e                       abort_reason       [N_CTX];
  logic         [     N_CTX-1:0] kill_want;
  logic         [     N_CTX-1:0] notify_want;
  logic                          notify_done_valid;
  ctx_id_t                       notify_done_ctx;
  erm_cnt_evt_t                  late_abort;

  // scheduler and its work
  ctx_cfg_t                      ctx_cfg            [N_CTX];
  inc_t                          ctx_inc            [N_CTX];
  logic                          load_room;
  logic                          start_valid;
  logic                          start_take;
  ctx_id_t                       start_ctx;
  chunk_t                        start_chunk;
  buf_t                          start_base;
  logic                          start_hd;
  logic                          start_pending;
  logic                          free_valid;
  ctx_id_t                       free_ctx_id;
  logic         [   N_PAIRS-1:0] free_buf_mask;
  pair_id_t                      free_slot;
  logic                          add_valid;
  ctx_id_t                       add_ctx;
  logic         [           2:0] add_amount;
  logic                          done_valid;
  ctx_id_t                       done_ctx;
  logic                          post_retire_valid;
  ctx_id_t                       post_retire_ctx;
  logic                          early_retire_valid;
  ctx_id_t                       early_retire_ctx;
  logic                          early_drop_valid;
  ctx_id_t                       early_drop_ctx;
  logic         [      PAGE_W:0] early_drop_count;
  logic                          load_drop_valid;
  ctx_id_t                       load_drop_ctx;
  logic         [      PAGE_W:0] load_drop_count;
  logic                          wb_drop_valid;
  ctx_id_t                       wb_drop_ctx;
  logic         [      PAGE_W:0] wb_drop_count;
  logic         [     N_CTX-1:0] work_dead;
  logic         [     N_CTX-1:0] ctx_dead;
  logic                          post_early;
  logic                          post_push;
  pair_item_t                    post_item;
  logic                          early_push;
  pair_item_t                    early_item;
  logic                          load_push;
  load_item_t                    load_item;
  logic                          wb_push;
  wb_item_t                      wb_item;
  logic                          post_valid;
  logic                          post_live;
  pair_item_t                    post;
  logic                          post_ready;
  logic                          early_valid;
  pair_item_t                    early;
  logic                          early_ready;
  logic                          load_valid;
  logic                          load_ready;
  load_item_t                    load;
  logic                          wb_valid;
  logic                          wb_ready;
  wb_item_t                      wb;

  // abort packets and completions
  logic                          ctl_valid;
  logic                          ctl_ready;
  ctx_id_t                       ctl_ctx;
  logic         [           3:0] ctl_slot;
  status_e                       ctl_reason;
  logic                          cpl_valid;
  logic                          cpl_ready;
  ctx_id_t                       cpl_ctx;
  status_e                       cpl_status;
  logic                          cpl_out_valid;
  logic         [      N_CQ-1:0] cpl_out_cq_hot;
  ctx_id_t                       cpl_out_ctx;
  erm_cpl_req_t                  cpl_out;
  logic                          cpl_done_valid;
  logic                          cpl_bounce_valid;
  ctx_id_t                       cpl_done_ctx;
  logic                          imm_valid;
  cq_id_t                        imm_cq;
  erm_cpl_t                      imm_entry;
  logic         [      N_CQ-1:0] imm_busy;

  assign seq_sq_free_pages = scr_seq_free_pages;
  assign seq_sq_ctx_avail  = free_ctx_valid;
  assign seq_rx_ctx_keys   = ctx_keys;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_inc[c] = ctx_keys[c].inc;
    end
  end

  erm_seq_admit u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sq_seq_cmd_valid      (sq_seq_cmd_valid),
      .seq_sq_cmd_ready      (seq_sq_cmd_ready),
      .sq_seq_cmd            (sq_seq_cmd),
      .sq_seq_ring           (sq_seq_ring),
      .sq_seq_head           (sq_seq_head),
      .seq_sq_result_valid   (seq_sq_result_valid),
      .seq_sq_result_ring    (seq_sq_result_ring),
      .seq_sq_result_taken   (seq_sq_result_taken),
      .seq_sq_result_pages   (seq_sq_result_pages),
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
      .comm_all_destroy_valid(comm_all_destroy_valid),
      .comm_all_destroy_comm (comm_all_destroy_comm),
      .seq_scr_alloc_valid   (seq_scr_alloc_valid),
      .scr_seq_alloc_ready   (scr_seq_alloc_ready),
      .seq_scr_alloc         (seq_scr_alloc),
      .scr_seq_free_pages    (scr_seq_free_pages),
      .ctx_abort             (ctx_abort),
      .free_ctx_valid        (free_ctx_valid),
      .free_ctx              (free_ctx),
      .imm_busy              (imm_busy),
      .early_comm            (early_comm),
      .early_gen             (early_gen),
      .early_seq             (early_seq),
      .early_hit             (early_hit),
      .admit_valid           (admit_valid),
      .admit_ctx             (admit_ctx),
      .admit_comm            (admit_comm),
      .admit_gen             (admit_gen),
      .admit_seq             (admit_seq),
      .admit_cq              (admit_cq),
      .admit_pages           (admit_pages),
      .admit_copy            (admit_copy),
      .admit_fold_odd        (admit_fold_odd),
      .admit_fold_even       (admit_fold_even),
      .admit_barrier         (admit_barrier),
      .admit_halving         (admit_halving),
      .admit_tail            (admit_tail),
      .admit_tail_wide       (admit_tail_wide),
      .admit_steps           (admit_steps),
      .admit_block_log       (admit_block_log),
      .admit_buffers         (admit_buffers),
      .admit_hd_window       (admit_hd_window),
      .admit_last_chunk      (admit_last_chunk),
      .admit_last_bytes      (admit_last_bytes),
      .admit_buf_lines       (admit_buf_lines),
      .admit_handles         (admit_handles),
      .admit_rank            (admit_rank),
      .admit_survivor        (admit_survivor),
      .admit_early_sends     (admit_early_sends),
      .admit_give_upper      (admit_give_upper),
      .admit_hd_chunks       (admit_hd_chunks),
      .admit_chunk_code      (admit_chunk_code),
      .admit_early_abort     (admit_early_abort),
      .admit_dtype           (admit_dtype),
      .admit_op              (admit_op),
      .admit_ftz             (admit_ftz),
      .admit_narrow          (admit_narrow),
      .admit_src_addr        (admit_src_addr),
      .admit_dst_addr        (admit_dst_addr),
      .admit_user_tag        (admit_user_tag),
      .admit_ring            (admit_ring),
      .admit_sq_head         (admit_sq_head),
      .alloc_accept_valid    (alloc_accept_valid),
      .alloc_accept_ctx      (alloc_accept_ctx),
      .alloc_skip_valid      (alloc_skip_valid),
      .seq_wd_start_valid    (seq_wd_start_valid),
      .seq_wd_start_ctx      (seq_wd_start_ctx),
      .imm_valid             (imm_valid),
      .imm_cq                (imm_cq),
      .imm_entry             (imm_entry)
  );

  // commit seen by the early-abort table
  logic early_commit_valid;
  comm_id_t early_commit_comm_q;
  gen_t early_commit_gen_q;

  assign early_commit_valid = comm_seq_commit_done && (comm_seq_commit_res == COMMIT_OK);

  always_ff @(posedge clk) begin
    if (seq_comm_commit_valid && comm_seq_commit_ready) begin
      early_commit_comm_q <= seq_comm_commit.comm;
      early_commit_gen_q  <= seq_comm_commit.new_gen;
    end
  end

  erm_seq_early u_early (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_seq_abort (rx_seq_abort),
      .destroy_valid(comm_all_destroy_valid),
      .destroy_comm (comm_all_destroy_comm),
      .commit_valid (early_commit_valid),
      .commit_comm  (early_commit_comm_q),
      .commit_gen   (early_commit_gen_q),
      .lookup_comm  (early_comm),
      .lookup_gen   (early_gen),
      .lookup_seq   (early_seq),
      .lookup_hit   (early_hit),
      .take_valid   (admit_valid && early_hit),
      .drop_valid   (early_drop)
  );

  // dead work of a slot in any unit
  assign ctx_dead = dma_seq_ctx_dead | tx_seq_ctx_dead | work_dead;

  erm_seq_ctx u_ctx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admit_valid           (admit_valid),
      .admit_ctx             (admit_ctx),
      .admit_comm            (admit_comm),
      .admit_gen             (admit_gen),
      .admit_seq             (admit_seq),
      .admit_cq              (admit_cq),
      .admit_pages           (admit_pages),
      .admit_fold            (admit_fold_odd || admit_fold_even),
      .admit_doubling        (!admit_copy && !admit_fold_odd),
      .admit_steps           (admit_steps),
      .admit_early_abort     (admit_early_abort),
      .alloc_accept_valid    (alloc_accept_valid),
      .alloc_accept_ctx      (alloc_accept_ctx),
      .alloc_skip_valid      (alloc_skip_valid),
      .scr_seq_alloc_done    (scr_seq_alloc_done),
      .scr_seq_alloc_pages   (scr_seq_alloc_pages),
      .free_ctx_valid        (free_ctx_valid),
      .free_ctx              (free_ctx),
      .ctx_run               (ctx_run),
      .ctx_abort             (ctx_abort),
      .ctx_done              (ctx_done),
      .ctx_quiet             (ctx_quiet),
      .post_hold             (post_hold),
      .dma_seq_ctx_busy      (dma_seq_ctx_busy),
      .ctx_dead              (ctx_dead),
      .abort_req             (abort_req),
      .abort_reason          (abort_reason),
      .ctx_keys              (ctx_keys),
      .ctx_abortable         (ctx_abortable),
      .ctx_fold              (ctx_fold),
      .ctx_doubling          (ctx_doubling),
      .ctx_steps             (ctx_steps),
      .ctx_reason            (ctx_reason),
      .kill_want             (kill_want),
      .seq_uxp_kill_valid    (seq_uxp_kill_valid),
      .seq_uxp_kill_ctx      (seq_uxp_kill_ctx),
      .uxp_seq_killed_valid  (uxp_seq_killed_valid),
      .uxp_seq_killed_ctx    (uxp_seq_killed_ctx),
      .notify_want           (notify_want),
      .notify_done_valid     (notify_done_valid),
      .notify_done_ctx       (notify_done_ctx),
      .seq_scr_free_valid    (seq_scr_free_valid),
      .scr_seq_free_ready    (scr_seq_free_ready),
      .seq_scr_free          (seq_scr_free),
      .scr_seq_free_done     (scr_seq_free_done),
      .cq_seq_ready          (cq_seq_ready),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_ctx               (cpl_ctx),
      .cpl_status            (cpl_status),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_bounce_valid      (cpl_bounce_valid),
      .cpl_done_ctx          (cpl_done_ctx),
      .seq_comm_release_valid(seq_comm_release_valid),
      .seq_comm_release_comm (seq_comm_release_comm),
      .seq_comm_release_gen  (seq_comm_release_gen),
      .seq_wd_stop_valid     (seq_wd_stop_valid),
      .seq_wd_stop_ctx       (seq_wd_stop_ctx),
      .seq_regs_idle         (seq_regs_idle),
      .seq_regs_live_count   (seq_regs_live_count)
  );

  erm_seq_abort u_abort (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_keys              (ctx_keys),
      .ctx_abortable         (ctx_abortable),
      .ctx_fold              (ctx_fold),
      .ctx_doubling          (ctx_doubling),
      .ctx_steps             (ctx_steps),
      .ctx_reason            (ctx_reason),
      .comm_all_destroy_valid(comm_all_destroy_valid),
      .comm_all_destroy_comm (comm_all_destroy_comm),
      .wd_seq_expire_valid   (wd_seq_expire_valid),
      .wd_seq_expire_ctx     (wd_seq_expire_ctx),
      .seq_wd_expire_ready   (seq_wd_expire_ready),
      .rx_seq_abort          (rx_seq_abort),
      .uxp_seq_abort         (uxp_seq_abort),
      .dma_seq_abort         (dma_seq_abort),
      .abort_req             (abort_req),
      .abort_reason          (abort_reason),
      .late_abort            (late_abort),
      .kill_want             (kill_want),
      .seq_uxp_kill_valid    (seq_uxp_kill_valid),
      .seq_uxp_kill_ctx      (seq_uxp_kill_ctx),
      .notify_want           (notify_want),
      .notify_done_valid     (notify_done_valid),
      .notify_done_ctx       (notify_done_ctx),
      .ctl_valid             (ctl_valid),
      .ctl_ready             (ctl_ready),
      .ctl_ctx               (ctl_ctx),
      .ctl_slot              (ctl_slot),
      .ctl_reason            (ctl_reason)
  );

  erm_seq_start u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .admit_valid       (admit_valid),
      .admit_ctx         (admit_ctx),
      .admit_copy        (admit_copy),
      .admit_fold_odd    (admit_fold_odd),
      .admit_fold_even   (admit_fold_even),
      .admit_barrier     (admit_barrier),
      .admit_halving     (admit_halving),
      .admit_tail        (admit_tail),
      .admit_tail_wide   (admit_tail_wide),
      .admit_steps       (admit_steps),
      .admit_block_log   (admit_block_log),
      .admit_buffers     (admit_buffers),
      .admit_hd_window   (admit_hd_window),
      .admit_last_chunk  (admit_last_chunk),
      .admit_survivor    (admit_survivor),
      .admit_early_sends (admit_early_sends),
      .ctx_run           (ctx_run),
      .ctx_abort         (ctx_abort),
      .ctx_done          (ctx_done),
      .ctx_quiet         (ctx_quiet),
      .ctx_cfg           (ctx_cfg),
      .load_room         (load_room),
      .start_valid       (start_valid),
      .start_take        (start_take),
      .start_ctx         (start_ctx),
      .start_chunk       (start_chunk),
      .start_base        (start_base),
      .start_hd          (start_hd),
      .free_valid        (free_valid),
      .free_ctx          (free_ctx_id),
      .free_buf_mask     (free_buf_mask),
      .free_slot         (free_slot),
      .add_valid         (add_valid),
      .add_ctx           (add_ctx),
      .add_amount        (add_amount),
      .done_valid        (done_valid),
      .done_ctx          (done_ctx),
      .post_retire_valid (post_retire_valid),
      .post_retire_ctx   (post_retire_ctx),
      .early_retire_valid(early_retire_valid),
      .early_retire_ctx  (early_retire_ctx),
      .early_drop_valid  (early_drop_valid),
      .early_drop_ctx    (early_drop_ctx),
      .early_drop_count  (early_drop_count),
      .load_issue_valid  (load_ready),
      .load_issue_ctx    (load.ctx),
      .wb_issue_valid    (wb_ready),
      .wb_issue_ctx      (wb.ctx),
      .load_drop_valid   (load_drop_valid),
      .load_drop_ctx     (load_drop_ctx),
      .load_drop_count   (load_drop_count),
      .wb_drop_valid     (wb_drop_valid),
      .wb_drop_ctx       (wb_drop_ctx),
      .wb_drop_count     (wb_drop_count)
  );

  erm_seq_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx_abort              (ctx_abort),
      .ctx_cfg                (ctx_cfg),
      .ctx_inc                (ctx_inc),
      .start_valid            (start_valid),
      .start_take             (start_take),
      .start_ctx              (start_ctx),
      .start_chunk            (start_chunk),
      .start_base             (start_base),
      .start_hd               (start_hd),
      .start_pending          (start_pending),
      .dma_seq_load_done_valid(dma_seq_load_done_valid),
      .dma_seq_load_done      (dma_seq_load_done),
      .dma_seq_wb_done_valid  (dma_seq_wb_done_valid),
      .dma_seq_wb_done        (dma_seq_wb_done),
      .uxp_seq_pair_done_valid(uxp_seq_pair_done_valid),
      .uxp_seq_pair_done      (uxp_seq_pair_done),
      .progress_valid         (seq_wd_progress_valid),
      .progress_ctx           (seq_wd_progress_ctx),
      .free_valid             (free_valid),
      .free_ctx               (free_ctx_id),
      .free_buf_mask          (free_buf_mask),
      .free_slot              (free_slot),
      .post_early             (post_early),
      .post_push              (post_push),
      .post_item              (post_item),
      .early_push             (early_push),
      .early_item             (early_item),
      .load_push              (load_push),
      .load_item              (load_item),
      .wb_push                (wb_push),
      .wb_item                (wb_item),
      .add_valid              (add_valid),
      .add_ctx                (add_ctx),
      .add_amount             (add_amount),
      .done_valid             (done_valid),
      .done_ctx               (done_ctx)
  );

  erm_seq_work u_work (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_abort         (ctx_abort),
      .post_early        (post_early),
      .post_push         (post_push),
      .post_item         (post_item),
      .early_push        (early_push),
      .early_item        (early_item),
      .load_push         (load_push),
      .load_item         (load_item),
      .wb_push           (wb_push),
      .wb_item           (wb_item),
      .start_pending     (start_pending),
      .start_queued      (start_valid),
      .load_room         (load_room),
      .post_retire_valid (post_retire_valid),
      .post_retire_ctx   (post_retire_ctx),
      .early_retire_valid(early_retire_valid),
      .early_retire_ctx  (early_retire_ctx),
      .early_drop_valid  (early_drop_valid),
      .early_drop_ctx    (early_drop_ctx),
      .early_drop_count  (early_drop_count),
      .load_drop_valid   (load_drop_valid),
      .load_drop_ctx     (load_drop_ctx),
      .load_drop_count   (load_drop_count),
      .wb_drop_valid     (wb_drop_valid),
      .wb_drop_ctx       (wb_drop_ctx),
      .wb_drop_count     (wb_drop_count),
      .work_dead         (work_dead),
      .post_valid        (post_valid),
      .post_live         (post_live),
      .post              (post),
      .post_ready        (post_ready),
      .early_valid       (early_valid),
      .early             (early),
      .early_ready       (early_ready),
      .load_valid        (load_valid),
      .load              (load),
      .load_ready        (load_ready),
      .wb_valid          (wb_valid),
      .wb                (wb),
      .wb_ready          (wb_ready)
  );

  erm_seq_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .snap_valid        (admit_valid),
      .snap_ctx          (admit_ctx),
      .snap_handles      (admit_handles),
      .snap_rank         (admit_rank),
      .snap_dtype        (admit_dtype),
      .snap_op           (admit_op),
      .snap_ftz          (admit_ftz),
      .snap_narrow       (admit_narrow),
      .snap_src_addr     (admit_src_addr),
      .snap_dst_addr     (admit_dst_addr),
      .snap_chunk_code   (admit_chunk_code),
      .snap_last_chunk   (admit_last_chunk),
      .snap_last_bytes   (admit_last_bytes),
      .snap_buf_lines    (admit_buf_lines),
      .snap_user_tag     (admit_user_tag),
      .snap_ring         (admit_ring),
      .snap_sq_head      (admit_sq_head),
      .snap_cq           (admit_cq),
      .ctx_keys          (ctx_keys),
      .post_valid        (post_valid),
      .post_live         (post_live),
      .post              (post),
      .post_ready        (post_ready),
      .early_valid       (early_valid),
      .early             (early),
      .early_ready       (early_ready),
      .load_valid        (load_valid),
      .load              (load),
      .load_ready        (load_ready),
      .wb_valid          (wb_valid),
      .wb                (wb),
      .wb_ready          (wb_ready),
      .ctl_valid         (ctl_valid),
      .ctl_ready         (ctl_ready),
      .ctl_ctx           (ctl_ctx),
      .ctl_slot          (ctl_slot),
      .ctl_reason        (ctl_reason),
      .cpl_valid         (cpl_valid),
      .cpl_ready         (cpl_ready),
      .cpl_ctx           (cpl_ctx),
      .cpl_status        (cpl_status),
      .seq_uxp_post_valid(seq_uxp_post_valid),
      .uxp_seq_post_ready(uxp_seq_post_ready),
      .seq_uxp_post      (seq_uxp_post),
      .seq_uxp_post_early(seq_uxp_post_early),
      .uxp_seq_early_room(uxp_seq_early_room),
      .post_hold         (post_hold),
      .seq_dma_load_valid(seq_dma_load_valid),
      .dma_seq_load_ready(dma_seq_load_ready),
      .seq_dma_load      (seq_dma_load),
      .seq_dma_wb_valid  (seq_dma_wb_valid),
      .dma_seq_wb_ready  (dma_seq_wb_ready),
      .seq_dma_wb        (seq_dma_wb),
      .seq_tx_ctl_valid  (seq_tx_ctl_valid),
      .tx_seq_ctl_ready  (tx_seq_ctl_ready),
      .seq_tx_ctl        (seq_tx_ctl),
      .cpl_out_valid     (cpl_out_valid),
      .cpl_out_cq_hot    (cpl_out_cq_hot),
      .cpl_out_ctx       (cpl_out_ctx),
      .cpl_out           (cpl_out)
  );

  erm_seq_cpl u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .imm_valid       (imm_valid),
      .imm_cq          (imm_cq),
      .imm_entry       (imm_entry),
      .imm_busy        (imm_busy),
      .cpl_out_valid   (cpl_out_valid),
      .cpl_out_cq_hot  (cpl_out_cq_hot),
      .cpl_out_ctx     (cpl_out_ctx),
      .cpl_out         (cpl_out),
      .ctx_keys        (ctx_keys),
      .cpl_done_valid  (cpl_done_valid),
      .cpl_bounce_valid(cpl_bounce_valid),
      .cpl_ctx         (cpl_done_ctx),
      .early_drop_valid(early_drop),
      .late_abort      (late_abort),
      .seq_cq_cpl_valid(seq_cq_cpl_valid),
      .seq_cq_cpl      (seq_cq_cpl),
      .cq_seq_ready    (cq_seq_ready),
      .seq_cnt_evt     (seq_cnt_evt)
  );

  // early-send copy for the match pipeline, written at admission
  assign seq_uxp_snap_valid = admit_valid;
  assign seq_uxp_snap = '{
          ctx: admit_ctx,
          early_sends: admit_early_sends,
          give_upper: admit_give_upper,
          hd_chunks: admit_hd_chunks,
          chunk_code: admit_chunk_code,
          src_addr: admit_src_addr,
          dtype: admit_dtype,
          op: admit_op,
          ftz: admit_ftz,
          narrow: admit_narrow,
          src_rank: admit_rank
      };

endmodule
