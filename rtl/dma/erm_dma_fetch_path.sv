// Command fetch return, realigned to line byte 0 with the last beat flagged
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
      .out_last   (beat.last)
  );

  assign beat.ring = info.ring;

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
