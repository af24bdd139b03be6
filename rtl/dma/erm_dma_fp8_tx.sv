// FP8 widening of host payloads for the packet builder. Payloads return in request order, so
// we note the format and the last quarter of every payload request as it is taken, and widen
// the beats of FP8 payloads into FP32 beats. Other payloads pass straight through once the
// widening unit is empty. A payload offered whole keeps streaming without a bubble, because
// the unit takes the next source beat in the cycle that the last quarter of the one before
// leaves.
module erm_dma_fp8_tx
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // payload requests as the DMA engine takes them
    input  logic       request_valid,
    input  dtype_e     request_dtype,
    input  pkt_bytes_t request_bytes,
    output logic       request_space,

    input  logic           path_fp8_valid,
    output logic           fp8_path_ready,
    input  erm_txrd_beat_t path_fp8_beat,

    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat
);

  localparam int unsigned INFO_DEPTH = TX_SLOTS + 8;

  typedef struct packed {
    logic err;
    logic last;
  } beat_tag_t;

  logic      info_valid;
  widen_t    info;
  logic      widen_in;
  logic      widen_in_valid;
  logic      widen_in_ready;
  logic      widen_out_valid;
  logic      widen_out_ready;
  line_t     widen_out_line;
  logic      widen_out_last;
  beat_tag_t widen_out_tag;
  logic      unit_empty;
  logic      pass_valid;
  logic      beat_fire;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(widen_t),
      .DEPTH (INFO_DEPTH)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_valid),
      .push_ready(request_space),
      .push_data (widen_of(request_dtype, request_bytes)),
      .pop_valid (info_valid),
      .pop_ready (beat_fire && path_fp8_beat.last),
      .pop_data  (info),
      .fill_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign widen_in = info_valid && is_fp8(info.dtype);

  // widening unit
  assign widen_in_valid = path_fp8_valid && widen_in;

  /* verilator lint_off PINCONNECTEMPTY */
  erm_fp8_widen #(
      .tag_t(beat_tag_t)
  ) u_widen (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rd_widen_valid       (widen_in_valid),
      .rd_widen_ready       (widen_in_ready),
      .rd_widen_line        (path_fp8_beat.data),
      .rd_widen_dtype       (info.dtype),
      .rd_widen_last_quarter(path_fp8_beat.last ? info.last_quarter : 2'd3),
      .rd_widen_tag         ('{err: path_fp8_beat.err, last: path_fp8_beat.last}),
      .widen_rd_valid       (widen_out_valid),
      .widen_rd_ready       (widen_out_ready),
      .widen_rd_line        (widen_out_line),
      .widen_rd_quarter     (),
      .widen_rd_last        (widen_out_last),
      .widen_rd_tag         (widen_out_tag),
      .widen_rd_empty       (unit_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // beats to the packet builder, unit output first
  assign pass_valid = path_fp8_valid && info_valid && !widen_in && unit_empty;
  assign widen_out_ready = tx_dma_beat_ready;
  assign dma_tx_beat_valid = widen_out_valid || pass_valid;
  assign dma_tx_beat.err = widen_out_valid ? widen_out_tag.err : path_fp8_beat.err;
  assign dma_tx_beat.last = widen_out_valid ? (widen_out_tag.last && widen_out_last) :
      path_fp8_beat.last;
  assign dma_tx_beat.data = widen_out_valid ? widen_out_line : path_fp8_beat.data;
  assign fp8_path_ready = info_valid &&
      (widen_in ? widen_in_ready : (unit_empty && tx_dma_beat_ready));
  assign beat_fire = path_fp8_valid && fp8_path_ready;

endmodule
