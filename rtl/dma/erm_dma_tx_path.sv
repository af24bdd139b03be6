// Host-packet return, realigned to line byte 0 with the last beat flagged. The reader holds a
// packet back until its window is primed, so beats follow back to back.
module erm_dma_tx_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     info_push,
    input  realign_t info_realign,
    output logic     info_space,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,

    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat
);

  logic           queue_valid;

  logic           queue_ready;

  realign_t       queue_head;

  logic           info_valid;
  logic           info_ready;
  realign_t       info;
  logic           beat_valid;
  logic           beat_ready;
  line_t          beat_data;
  logic           beat_last;
  erm_txrd_beat_t beat;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(realign_t),
      .DEPTH (32)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_space),
      .push_data (info_realign),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_head),
      .fill_count()
  );

  // the settings come from a register, off the rotator's select path
  erm_pipe_reg #(
      .data_t(realign_t)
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
      .param      (info),
      .in_valid   (raw_valid),
      .in_ready   (raw_ready),
      .in_data    (raw_data),
      .in_last    (raw_last),
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out_data   (beat_data),
      .out_last   (beat_last)
  );

  assign beat.data = beat_data;
  assign beat.last = beat_last;

  erm_pipe_reg #(
      .data_t(erm_txrd_beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(dma_tx_beat_valid),
      .out_ready(tx_dma_beat_ready),
      .out_data (dma_tx_beat)
  );

endmodule
