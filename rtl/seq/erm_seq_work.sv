// Work queues of the pair scheduler: posts, early sends, loads and write-backs
//
// Each queue head hands one item per cycle to the issue pipeline. Early
// step-0 sends wait in a queue of their own, so a send that waits for room on
// the match pipeline's host path never holds back a later step whose data is
// ready. Loads, write-backs and early sends of an aborting context are counted
// done as soon as it aborts, wherever they sit, and skipped when they reach the
// head. Posts of an aborting context are dropped at the head. While the
// post queue is empty, a post that the scheduler forms in stage 1 goes to the
// issue pipeline in the same cycle instead of the queue.
module erm_seq_work
  import erm_pkg::*;
  import erm_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [N_CTX-1:0] ctx_abort,

    // from the scheduler
    input  logic       post_early,
    input  logic       post_push,
    input  pair_item_t post_item,
    input  logic       early_push,
    input  pair_item_t early_item,
    input  logic       load_push,
    input  load_item_t load_item,
    input  logic       wb_push,
    input  wb_item_t   wb_item,
    input  logic       start_pending,
    input  logic       start_queued,
    output logic       load_room,

    // retired and dropped work
    output logic                post_retire_valid,
    output ctx_id_t             post_retire_ctx,
    output logic                early_retire_valid,
    output ctx_id_t             early_retire_ctx,
    output logic                early_drop_valid,
    output ctx_id_t             early_drop_ctx,
    output logic    [ PAGE_W:0] early_drop_count,
    output logic                load_drop_valid,
    output ctx_id_t             load_drop_ctx,
    output logic    [ PAGE_W:0] load_drop_count,
    output logic                wb_drop_valid,
    output ctx_id_t             wb_drop_ctx,
    output logic    [ PAGE_W:0] wb_drop_count,
    output logic    [N_CTX-1:0] work_dead,

    // to the issue pipeline
    output logic       post_valid,
    output logic       post_live,
    output pair_item_t post,
    input  logic       post_ready,
    output logic       early_valid,
    output pair_item_t early,
    input  logic       early_ready,
    output logic       load_valid,
    output load_item_t load,
    input  logic       load_ready,
    output logic       wb_valid,
    output wb_item_t   wb,
    input  logic       wb_ready
);

  localparam int unsigned LOAD_DEPTH = 4;
  localparam int unsigned WORK_DEPTH = N_PAGES;

  // Every chunk in flight holds at least one page and has at most one post and
  // one early send queued. Dead posts keep their context's pages until they
  // leave, because the pages go back only once the context's queues are quiet.
  localparam int unsigned POST_DEPTH = N_PAGES;
  localparam int unsigned EARLY_DEPTH = N_PAGES;
  localparam int unsigned POST_ITEM_W = $bits(pair_item_t);
  localparam int unsigned WB_ITEM_W = $bits(wb_item_t);

  typedef logic [PAGE_W:0] drop_t;

  logic                                  post_q_push;
  logic                                  post_q_valid;
  logic                                  post_q_ready;
  logic       [         POST_ITEM_W-1:0] post_q_raw;
  pair_item_t                            post_q_item;
  logic                                  post_q_empty;
  logic                                  post_drop;
  logic                                  direct_ok;
  logic                                  direct_take;
  logic                                  head_take;

  logic                                  early_q_valid;
  logic                                  early_q_ready;
  logic       [         POST_ITEM_W-1:0] early_q_raw;
  pair_item_t                            early_q_item;
  logic                                  early_dead;
  logic                                  early_hold;

  logic                                  load_q_valid;
  logic                                  load_q_ready;
  load_item_t                            load_q_item;
  logic                                  load_dead;
  logic                                  load_hold;
  logic       [$clog2(LOAD_DEPTH+1)-1:0] load_fill;

  logic                                  wb_q_valid;
  logic                                  wb_q_ready;
  logic       [           WB_ITEM_W-1:0] wb_q_raw;
  wb_item_t                              wb_q_item;
  logic                                  wb_dead;
  logic                                  wb_hold;

  logic       [               N_CTX-1:0] load_dead_any;
  logic       [               N_CTX-1:0] early_dead_any;
  logic       [               N_CTX-1:0] wb_dead_any;

  // Queue room is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  post_q_full;
  logic                                  early_q_full;
  logic                                  early_q_empty;
  logic                                  wb_q_full;
  logic                                  wb_q_empty;
  logic                                  load_q_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Posts
  // ---------------------------------------------------------------------------

  assign post_q_push = post_push && !direct_take;

  erm_seq_queue #(
      .WIDTH(POST_ITEM_W),
      .DEPTH(POST_DEPTH)
  ) u_post_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(post_q_push),
      .push_data (post_item),
      .pop_valid (post_q_valid),
      .pop_ready (post_q_ready),
      .pop_data  (post_q_raw),
      .full      (post_q_full),
      .empty     (post_q_empty)
  );

  assign post_q_item = pair_item_t'(post_q_raw);

  // The direct request goes up before stage 1 knows whether it posts, so a
  // grant may find nothing to take.
  assign post_drop = post_q_valid && ctx_abort[post_q_item.ctx];
  assign direct_ok = post_q_empty && post_early;
  assign post_valid = (post_q_valid && !post_drop) || direct_ok;
  assign post_live = post_q_valid || post_push;
  assign post = post_q_valid ? post_q_item : post_item;
  assign direct_take = direct_ok && post_ready && post_push;
  assign head_take = post_q_valid && !post_drop && post_ready;
  assign post_q_ready = post_drop || head_take;

  assign post_retire_valid = (post_q_valid && post_q_ready) || direct_take;
  assign post_retire_ctx = post_q_valid ? post_q_item.ctx : post_item.ctx;

  // ---------------------------------------------------------------------------
  // Early step-0 sends
  // ---------------------------------------------------------------------------

  erm_seq_queue #(
      .WIDTH(POST_ITEM_W),
      .DEPTH(EARLY_DEPTH)
  ) u_early_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(early_push),
      .push_data (early_item),
      .pop_valid (early_q_valid),
      .pop_ready (early_q_ready),
      .pop_data  (early_q_raw),
      .full      (early_q_full),
      .empty     (early_q_empty)
  );

  assign early_q_item = pair_item_t'(early_q_raw);

  // Early sends wait for the host path's room, which can take as long as other
  // contexts' slow reads, so an aborting context's early sends are counted off
  // at once wherever they sit, as loads are, and skipped at the head.
  assign early_dead = early_q_valid && early_dead_any[early_q_item.ctx];
  assign early_hold = early_q_valid && !early_dead && ctx_abort[early_q_item.ctx];
  assign early_valid = early_q_valid && !early_dead && !early_hold;
  assign early = early_q_item;
  assign early_q_ready = early_dead || (early_valid && early_ready);

  assign early_retire_valid = early_valid && early_ready;
  assign early_retire_ctx = early_q_item.ctx;

  erm_seq_drop_count u_early_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_abort  (ctx_abort),
      .push_valid (early_push),
      .push_ctx   (early_item.ctx),
      .push_amount(drop_t'(1)),
      .issue_valid(early_valid && early_ready),
      .issue_ctx  (early_q_item.ctx),
      .skip_valid (early_dead),
      .skip_ctx   (early_q_item.ctx),
      .skip_amount(drop_t'(1)),
      .dead_any   (early_dead_any),
      .drop_valid (early_drop_valid),
      .drop_ctx   (early_drop_ctx),
      .drop_count (early_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------

  // A granted start pushes its load two cycles later, so room is kept for the
  // one waiting to start and the one in the scheduler's second stage.
  assign load_room = (32'(load_fill) + 32'(start_pending) + 32'(start_queued)) < (LOAD_DEPTH - 1);

  erm_fifo #(
      .data_t(load_item_t),
      .DEPTH (LOAD_DEPTH)
  ) u_load_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(load_push),
      .push_ready(load_q_room),
      .push_data (load_item),
      .pop_valid (load_q_valid),
      .pop_ready (load_q_ready),
      .pop_data  (load_q_item),
      .fill_count(load_fill)
  );

  // Loads of an aborting context already in the queue stay there but are
  // counted done at once and skipped at the head. A head item of an aborting
  // context that is not yet counted waits for its sweep, which takes at most
  // one cycle per aborting context.
  assign load_dead = load_q_valid && load_dead_any[load_q_item.ctx];
  assign load_hold = load_q_valid && !load_dead && ctx_abort[load_q_item.ctx];
  assign load_q_ready = load_dead || load_ready;
  assign load_valid = load_q_valid && !load_dead && !load_hold;
  assign load = load_q_item;

  erm_seq_drop_count u_load_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_abort  (ctx_abort),
      .push_valid (load_push),
      .push_ctx   (load_item.ctx),
      .push_amount(drop_t'(1)),
      .issue_valid(load_ready),
      .issue_ctx  (load_q_item.ctx),
      .skip_valid (load_dead),
      .skip_ctx   (load_q_item.ctx),
      .skip_amount(drop_t'(1)),
      .dead_any   (load_dead_any),
      .drop_valid (load_drop_valid),
      .drop_ctx   (load_drop_ctx),
      .drop_count (load_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Write-backs
  // ---------------------------------------------------------------------------

  erm_seq_queue #(
      .WIDTH(WB_ITEM_W),
      .DEPTH(WORK_DEPTH)
  ) u_wb_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wb_push),
      .push_data (wb_item),
      .pop_valid (wb_q_valid),
      .pop_ready (wb_q_ready),
      .pop_data  (wb_q_raw),
      .full      (wb_q_full),
      .empty     (wb_q_empty)
  );

  assign wb_q_item = wb_item_t'(wb_q_raw);

  // dead and waiting items as for the loads
  assign wb_dead = wb_q_valid && wb_dead_any[wb_q_item.ctx];
  assign wb_hold = wb_q_valid && !wb_dead && ctx_abort[wb_q_item.ctx];
  assign wb_q_ready = wb_dead || wb_ready;
  assign wb_valid = wb_q_valid && !wb_dead && !wb_hold;
  assign wb = wb_q_item;

  erm_seq_drop_count u_wb_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_abort  (ctx_abort),
      .push_valid (wb_push),
      .push_ctx   (wb_item.ctx),
      .push_amount(drop_t'(1)),
      .issue_valid(wb_ready),
      .issue_ctx  (wb_q_item.ctx),
      .skip_valid (wb_dead),
      .skip_ctx   (wb_q_item.ctx),
      .skip_amount(drop_t'(1)),
      .dead_any   (wb_dead_any),
      .drop_valid (wb_drop_valid),
      .drop_ctx   (wb_drop_ctx),
      .drop_count (wb_drop_count)
  );

  assign work_dead = load_dead_any | wb_dead_any | early_dead_any;

endmodule
