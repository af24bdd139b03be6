// Command fetch return, realigned to line byte 0 with the last beat flagged. A beat is flagged
// as failed from the first line of its request that holds failed data on.
module erm_dma_fetch_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     info_push,
    input  ring_id_t info_ring,
    input  realign_t info_realign,
    output logic     info_space,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,
    input  logic  raw_err,

    output logic            dma_sq_beat_valid,
    input  logic            sq_dma_beat_ready,
    output erm_fetch_beat_t dma_sq_beat
);

  typedef struct packed {
    ring_id_t ring;
    realign_t realign;
  } info_t;

  logic            info_valid;
  logic            info_ready;
  info_t           info;
  logic            beat_valid;
  logic            beat_ready;
  erm_fetch_beat_t beat;
  logic            out_cur;
  logic            err_q;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(info_t),
      .DEPTH (4)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_space),
      .push_data ({info_ring, info_realign}),
      .pop_valid (info_valid),
      .pop_ready (info_ready),
      .pop_data  (info),
      .fill_count()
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
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out_data   (beat.data),
      .out_last   (beat.last),
      .out_cur    (out_cur)
  );

  assign beat.ring = info.ring;
  assign beat.err  = err_q || (out_cur && raw_err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (beat_valid && beat_ready && beat.last) begin
      err_q <= 1'b0;
    end else if (raw_valid && raw_ready && raw_err) begin
      err_q <= 1'b1;
    end
  end

  erm_pipe_reg #(
      .data_t(erm_fetch_beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(dma_sq_beat_valid),
      .out_ready(sq_dma_beat_ready),
      .out_data (dma_sq_beat)
  );

endmodule
