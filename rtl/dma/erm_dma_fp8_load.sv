// FP8 widening of load lines on their way to scratch. A line of an FP8 load goes through the
// widening unit and becomes up to four FP32 lines at consecutive scratch lines, and any other
// line passes straight through once the unit is empty, so lines keep their order. Scratch
// acknowledges every line it writes, and we hand the load path one acknowledgement per
// source line, at the write of its last quarter.
module erm_dma_fp8_load
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        load_fp8_valid,
    output logic        fp8_load_ready,
    input  erm_scr_wr_t load_fp8_line,
    input  inc_t        load_fp8_inc,
    input  widen_t      load_fp8_widen,
    output logic        fp8_load_done,

    output logic        dma_scr_wr_valid,
    input  logic        scr_dma_wr_ready,
    output erm_scr_wr_t dma_scr_wr,
    output inc_t        dma_scr_wr_inc,
    input  logic        scr_dma_wr_done
);

  localparam int unsigned ACK_DEPTH = 8;

  // Quarters keep their source line's tag, so scratch still drops those of a dead context.
  typedef struct packed {
    erm_scr_addr_t addr;
    inc_t          inc;
  } widen_tag_t;

  logic             widen_in;
  logic             widen_in_valid;
  logic             widen_in_ready;
  logic             widen_out_valid;
  logic             widen_out_ready;
  line_t            widen_out_line;
  logic       [1:0] widen_out_quarter;
  logic             widen_out_last;
  widen_tag_t       widen_in_tag;
  widen_tag_t       widen_out_tag;
  logic             unit_empty;
  logic             pass_valid;
  logic             ack_space;
  logic             ack_push;
  logic             ack_valid;
  logic             ack_closes;

  assign widen_in = is_fp8(load_fp8_widen.dtype);

  // widening unit
  assign widen_in_tag.addr = load_fp8_line.addr;
  assign widen_in_tag.inc = load_fp8_inc;
  assign widen_in_valid = load_fp8_valid && widen_in;

  erm_fp8_widen #(
      .tag_t(widen_tag_t)
  ) u_widen (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rd_widen_valid       (widen_in_valid),
      .rd_widen_ready       (widen_in_ready),
      .rd_widen_line        (load_fp8_line.data),
      .rd_widen_dtype       (load_fp8_widen.dtype),
      .rd_widen_last_quarter(load_fp8_widen.last_quarter),
      .rd_widen_tag         (widen_in_tag),
      .widen_rd_valid       (widen_out_valid),
      .widen_rd_ready       (widen_out_ready),
      .widen_rd_line        (widen_out_line),
      .widen_rd_quarter     (widen_out_quarter),
      .widen_rd_last        (widen_out_last),
      .widen_rd_tag         (widen_out_tag),
      .widen_rd_empty       (unit_empty)
  );

  // scratch port, unit output first
  assign pass_valid = load_fp8_valid && !widen_in && unit_empty;
  assign widen_out_ready = scr_dma_wr_ready && ack_space;
  assign dma_scr_wr_valid = (widen_out_valid || pass_valid) && ack_space;
  assign dma_scr_wr.addr.ctx = widen_out_valid ? widen_out_tag.addr.ctx : load_fp8_line.addr.ctx;
  assign dma_scr_wr.addr.vline = widen_out_valid ?
      (widen_out_tag.addr.vline + vline_t'(widen_out_quarter)) : load_fp8_line.addr.vline;
  assign dma_scr_wr_inc = widen_out_valid ? widen_out_tag.inc : load_fp8_inc;
  assign dma_scr_wr.data = widen_out_valid ? widen_out_line : load_fp8_line.data;
  assign fp8_load_ready = widen_in ? widen_in_ready : (unit_empty && scr_dma_wr_ready && ack_space);

  // acknowledgements, one per source line
  assign ack_push = dma_scr_wr_valid && scr_dma_wr_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  erm_fifo #(
      .data_t(logic),
      .DEPTH (ACK_DEPTH)
  ) u_ack (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ack_push),
      .push_ready(ack_space),
      .push_data (!widen_out_valid || widen_out_last),
      .pop_valid (ack_valid),
      .pop_ready (scr_dma_wr_done),
      .pop_data  (ack_closes),
      .fill_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fp8_load_done = scr_dma_wr_done && ack_valid && ack_closes;

endmodule
