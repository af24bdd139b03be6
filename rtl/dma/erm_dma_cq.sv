// Completion bursts: an AW per burst from the completion writer, its beats passed through to
// W in order, and a done pulse per burst in request order once its write response is back,
// flagged when that response was an error
module erm_dma_cq
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    input  logic            cq_dma_wr_valid,
    output logic            dma_cq_wr_ready,
    input  erm_cplwr_req_t  cq_dma_wr,
    input  logic            cq_dma_beat_valid,
    output logic            dma_cq_beat_ready,
    input  erm_cplwr_beat_t cq_dma_beat,
    output logic            dma_cq_wr_done,
    output logic            dma_cq_wr_err,

    output logic        aw_valid,
    output wr_burst_t   aw_burst,
    output retire_idx_t aw_idx,
    input  logic        aw_ready,

    output logic     w_valid,
    output wr_beat_t w_beat,
    input  logic     w_ready,

    input  logic        b_valid,
    input  retire_idx_t b_idx,
    input  logic        b_err,
    output ctx_id_t     b_owner
);

  logic           req_ready;
  logic           req_valid;
  erm_cplwr_req_t req;
  logic           retire_space;
  logic           retire_valid;
  logic           retire_err;
  retire_tag_t    push_tag;
  logic           done_q;
  logic           err_q;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(erm_cplwr_req_t),
      .DEPTH (2)
  ) u_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_dma_wr_valid && active),
      .push_ready(req_ready),
      .push_data (cq_dma_wr),
      .pop_valid (req_valid),
      .pop_ready (aw_valid && aw_ready),
      .pop_data  (req),
      .fill_count()
  );

  assign dma_cq_wr_ready = active && req_ready;

  // one AW per burst
  assign aw_valid = req_valid && retire_space;
  assign aw_burst.line = req.addr[ADDR_W-1:BYTE_OFF_W];
  assign aw_burst.len = req.len;
  assign aw_burst.narrow = 1'b0;

  // The writer hands a burst over with its first beat already buffered and streams the rest,
  // so the beats go straight to the hub.
  assign w_valid = cq_dma_beat_valid;
  assign w_beat.last = cq_dma_beat.last;
  assign w_beat.strb = cq_dma_beat.strb;
  assign w_beat.data = cq_dma_beat.data;
  assign dma_cq_beat_ready = w_ready;

  // the queue rides in the context field of the tag, for the error record
  always_comb begin
    push_tag = '0;
    push_tag.done.ctx = ctx_id_t'(req.cq);
  end

  erm_dma_retire u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (aw_valid && aw_ready),
      .push_tag    (push_tag),
      .push_done   (1'b0),
      .space       (retire_space),
      .push_idx    (aw_idx),
      .mark_valid  (b_valid),
      .mark_idx    (b_idx),
      .mark_err    (b_err),
      .mark_ctx    (b_owner),
      .retire_hold (1'b0),
      .retire_valid(retire_valid),
      .retire_tag  (),
      .retire_err  (retire_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      done_q <= retire_valid;
      err_q  <= retire_valid && retire_err;
    end
  end

  assign dma_cq_wr_done = done_q;
  assign dma_cq_wr_err  = err_q;

endmodule
