// Load return, writing realigned lines to consecutive scratch lines with a done event after
// the last one. The last line of a load with failed data waits until its context shows as
// aborting, so the sequencer never sees that done before the abort. Lines of an aborting
// context are thrown away once the output register is empty, and the last one still gives
// the done event.
module erm_dma_load_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      info_push,
    input  load_tag_t info_load,
    input  realign_t  info_realign,
    output logic      info_space,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,
    input  logic  raw_err,

    input logic [N_CTX-1:0] ctx_abort,

    output logic        dma_scr_wr_valid,
    input  logic        scr_dma_wr_ready,
    output erm_scr_wr_t dma_scr_wr,

    output logic          dma_seq_load_done_valid,
    output erm_dma_done_t dma_seq_load_done
);

  typedef struct packed {
    load_tag_t load;
    realign_t  realign;
  } info_t;

  typedef struct packed {
    logic          last;
    erm_dma_done_t done;
    erm_scr_wr_t   wr;
  } out_t;

  logic queue_valid;

  logic queue_ready;

  info_t queue_head;

  logic info_valid;
  logic info_ready;
  info_t info;
  logic line_valid;
  logic line_ready;
  line_t line_data;
  logic line_last;
  vline_t line_index_q;
  out_t out_in;
  out_t out_q;
  logic done_valid_q;
  erm_dma_done_t done_q;
  logic line_cur;
  logic line_err;
  logic line_hold;
  logic line_discard;
  logic out_ready;
  logic err_q;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(info_t),
      .DEPTH (32)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_space),
      .push_data ({info_load, info_realign}),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_head),
      .fill_count()
  );

  // the settings come from a register, off the rotator's select path
  erm_pipe_reg #(
      .data_t(info_t)
  ) u_info_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .in_data  (queue_head),
      .out_valid(info_valid),
      .out_ready(info_ready),
      .out_data (info)
  );

  erm_dma_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .param_valid(info_valid),
      .param_ready(info_ready),
      .param      (info.realign),
      .in_valid   (raw_valid),
      .in_ready   (raw_ready),
      .in_data    (raw_data),
      .in_last    (raw_last),
      .out_valid  (line_valid),
      .out_ready  (line_ready),
      .out_data   (line_data),
      .out_last   (line_last),
      .out_cur    (line_cur)
  );

  // failed data of the request so far
  assign line_err = err_q || (line_cur && raw_err);
  assign line_hold = line_valid && line_last && line_err && !ctx_abort[info.load.ctx];
  assign line_discard = ctx_abort[info.load.ctx] && !dma_scr_wr_valid;
  assign line_ready = line_discard || (out_ready && !line_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (line_valid && line_ready && line_last) begin
      err_q <= 1'b0;
    end else if (raw_valid && raw_ready && raw_err) begin
      err_q <= 1'b1;
    end
  end

  // scratch line
  assign out_in.last = line_last;
  assign out_in.done.ctx = info.load.ctx;
  assign out_in.done.pair = info.load.pair;
  assign out_in.wr.addr.ctx = info.load.ctx;
  assign out_in.wr.addr.vline = info.load.vline + line_index_q;
  assign out_in.wr.data = line_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_index_q <= '0;
    end else if (line_valid && line_ready) begin
      line_index_q <= line_last ? '0 : line_index_q + 1'b1;
    end
  end

  erm_pipe_reg #(
      .data_t(out_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_valid && !line_hold && !line_discard),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(dma_scr_wr_valid),
      .out_ready(scr_dma_wr_ready),
      .out_data (out_q)
  );

  assign dma_scr_wr = out_q.wr;

  // done after the last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= (dma_scr_wr_valid && scr_dma_wr_ready && out_q.last) ||
          (line_valid && line_discard && line_last);
    end
  end

  always_ff @(posedge clk) begin
    if (dma_scr_wr_valid && scr_dma_wr_ready && out_q.last) begin
      done_q <= out_q.done;
    end else if (line_valid && line_discard && line_last) begin
      done_q <= out_in.done;
    end
  end

  assign dma_seq_load_done_valid = done_valid_q;
  assign dma_seq_load_done = done_q;

endmodule
