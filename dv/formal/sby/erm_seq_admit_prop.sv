// Proof harness for admission: the rules the context table proof assumes of it
module erm_seq_admit_prop
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sq_seq_cmd_valid,
    input erm_cmd_t sq_seq_cmd,
    input ring_id_t sq_seq_ring,
    input ring_idx_t sq_seq_head,
    input logic comm_seq_rd_ready,
    input logic comm_seq_rsp_valid,
    input erm_comm_rsp_t comm_seq_rsp,
    input logic comm_seq_commit_ready,
    input logic comm_seq_commit_done,
    input commit_res_e comm_seq_commit_res,
    input logic comm_all_destroy_valid,
    input comm_id_t comm_all_destroy_comm,
    input logic scr_seq_alloc_ready,
    input npages_t scr_seq_free_pages,
    input logic free_ctx_valid,
    input ctx_id_t free_ctx,
    input logic [N_CQ-1:0] imm_busy,
    input logic early_hit,
    input logic [N_CTX-1:0] ctx_abort
);

  // only the admission strobe is checked here
  // verilator lint_off UNUSEDSIGNAL
  logic seq_sq_cmd_ready;
  logic seq_sq_result_valid;
  ring_id_t seq_sq_result_ring;
  logic seq_sq_result_taken;
  npages_t seq_sq_result_pages;
  logic seq_comm_rd_valid;
  comm_id_t seq_comm_rd_comm;
  logic seq_comm_admit_valid;
  comm_id_t seq_comm_admit_comm;
  logic seq_comm_commit_valid;
  erm_commit_req_t seq_comm_commit;
  logic seq_scr_alloc_valid;
  erm_page_req_t seq_scr_alloc;
  comm_id_t early_comm;
  gen_t early_gen;
  seq_t early_seq;
  logic admit_valid;
  ctx_id_t admit_ctx;
  comm_id_t admit_comm;
  gen_t admit_gen;
  seq_t admit_seq;
  cq_id_t admit_cq;
  npages_t admit_pages;
  logic admit_copy;
  logic admit_fold_odd;
  logic admit_fold_even;
  logic admit_barrier;
  logic admit_halving;
  logic admit_tail;
  logic admit_tail_wide;
  logic [3:0] admit_steps;
  logic [2:0] admit_block_log;
  logic [PAIR_W:0] admit_buffers;
  logic [PAIR_W:0] admit_hd_window;
  chunk_t admit_last_chunk;
  pkt_bytes_t admit_last_bytes;
  logic [7:0] admit_buf_lines;
  handle_t [N_PARTNERS-1:0] admit_handles;
  rank_t admit_rank;
  rank_t admit_survivor;
  logic admit_early_sends;
  logic admit_give_upper;
  chunk_t admit_hd_chunks;
  chunk_code_e admit_chunk_code;
  logic admit_early_abort;
  dtype_e admit_dtype;
  redop_e admit_op;
  logic admit_ftz;
  addr_t admit_src_addr;
  addr_t admit_dst_addr;
  logic [63:0] admit_user_tag;
  ring_id_t admit_ring;
  ring_idx_t admit_sq_head;
  logic alloc_accept_valid;
  ctx_id_t alloc_accept_ctx;
  logic alloc_skip_valid;
  logic seq_wd_start_valid;
  ctx_id_t seq_wd_start_ctx;
  logic imm_valid;
  cq_id_t imm_cq;
  erm_cpl_t imm_entry;
  // verilator lint_on UNUSEDSIGNAL

  erm_seq_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .sq_seq_cmd_valid(sq_seq_cmd_valid),
      .seq_sq_cmd_ready(seq_sq_cmd_ready),
      .sq_seq_cmd(sq_seq_cmd),
      .sq_seq_ring(sq_seq_ring),
      .sq_seq_head(sq_seq_head),
      .seq_sq_result_valid(seq_sq_result_valid),
      .seq_sq_result_ring(seq_sq_result_ring),
      .seq_sq_result_taken(seq_sq_result_taken),
      .seq_sq_result_pages(seq_sq_result_pages),
      .seq_comm_rd_valid(seq_comm_rd_valid),
      .comm_seq_rd_ready(comm_seq_rd_ready),
      .seq_comm_rd_comm(seq_comm_rd_comm),
      .comm_seq_rsp_valid(comm_seq_rsp_valid),
      .comm_seq_rsp(comm_seq_rsp),
      .seq_comm_admit_valid(seq_comm_admit_valid),
      .seq_comm_admit_comm(seq_comm_admit_comm),
      .seq_comm_commit_valid(seq_comm_commit_valid),
      .comm_seq_commit_ready(comm_seq_commit_ready),
      .seq_comm_commit(seq_comm_commit),
      .comm_seq_commit_done(comm_seq_commit_done),
      .comm_seq_commit_res(comm_seq_commit_res),
      .comm_all_destroy_valid(comm_all_destroy_valid),
      .comm_all_destroy_comm(comm_all_destroy_comm),
      .seq_scr_alloc_valid(seq_scr_alloc_valid),
      .scr_seq_alloc_ready(scr_seq_alloc_ready),
      .seq_scr_alloc(seq_scr_alloc),
      .scr_seq_free_pages(scr_seq_free_pages),
      .ctx_abort(ctx_abort),
      .free_ctx_valid(free_ctx_valid),
      .free_ctx(free_ctx),
      .imm_busy(imm_busy),
      .early_comm(early_comm),
      .early_gen(early_gen),
      .early_seq(early_seq),
      .early_hit(early_hit),
      .admit_valid(admit_valid),
      .admit_ctx(admit_ctx),
      .admit_comm(admit_comm),
      .admit_gen(admit_gen),
      .admit_seq(admit_seq),
      .admit_cq(admit_cq),
      .admit_pages(admit_pages),
      .admit_copy(admit_copy),
      .admit_fold_odd(admit_fold_odd),
      .admit_fold_even(admit_fold_even),
      .admit_barrier(admit_barrier),
      .admit_halving(admit_halving),
      .admit_tail(admit_tail),
      .admit_tail_wide(admit_tail_wide),
      .admit_steps(admit_steps),
      .admit_block_log(admit_block_log),
      .admit_buffers(admit_buffers),
      .admit_hd_window(admit_hd_window),
      .admit_last_chunk(admit_last_chunk),
      .admit_last_bytes(admit_last_bytes),
      .admit_buf_lines(admit_buf_lines),
      .admit_handles(admit_handles),
      .admit_rank(admit_rank),
      .admit_survivor(admit_survivor),
      .admit_early_sends(admit_early_sends),
      .admit_give_upper(admit_give_upper),
      .admit_hd_chunks(admit_hd_chunks),
      .admit_chunk_code(admit_chunk_code),
      .admit_early_abort(admit_early_abort),
      .admit_dtype(admit_dtype),
      .admit_op(admit_op),
      .admit_ftz(admit_ftz),
      .admit_src_addr(admit_src_addr),
      .admit_dst_addr(admit_dst_addr),
      .admit_user_tag(admit_user_tag),
      .admit_ring(admit_ring),
      .admit_sq_head(admit_sq_head),
      .alloc_accept_valid(alloc_accept_valid),
      .alloc_accept_ctx(alloc_accept_ctx),
      .alloc_skip_valid(alloc_skip_valid),
      .seq_wd_start_valid(seq_wd_start_valid),
      .seq_wd_start_ctx(seq_wd_start_ctx),
      .imm_valid(imm_valid),
      .imm_cq(imm_cq),
      .imm_entry(imm_entry)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  logic admit_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_last_q <= 1'b0;
    end else begin
      admit_last_q <= admit_valid;
    end
  end

  // An allocation request for every admission, taken or withdrawn once, before the next
  // admission. It is withdrawn only once the context shows the abort.
  logic alloc_wanted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_wanted_q <= 1'b0;
    end else if (admit_valid || alloc_accept_valid || alloc_skip_valid) begin
      alloc_wanted_q <= admit_valid;
    end
  end

  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_accept_valid || alloc_wanted_q);

  a_skip_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_skip_valid || (alloc_wanted_q && !alloc_accept_valid && !seq_scr_alloc_valid));

  a_admit_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !admit_valid || !alloc_wanted_q);

  // The context table's free context is a cycle old, so it relies on this.
  a_admit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(admit_valid && admit_last_q));

  a_alloc_after_admit :
  assert property (@(posedge clk) disable iff (!rst_n) !(admit_valid && seq_scr_alloc_valid));

  logic [1:0] admit_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_count_q <= '0;
    end else if (admit_valid && admit_count_q != 2'd3) begin
      admit_count_q <= admit_count_q + 1'b1;
    end
  end

  // reachability
  c_two_admissions :
  cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_count_q == 2'd2);

endmodule
