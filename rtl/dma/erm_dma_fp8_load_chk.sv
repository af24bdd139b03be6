// Load widening assertions: acknowledgements match the lines written, and lines keep their
// order around the widening unit
module erm_dma_fp8_load_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        load_fp8_valid,
    input logic        fp8_load_ready,
    input erm_scr_wr_t load_fp8_line,
    input widen_t      load_fp8_widen,

    input logic dma_scr_wr_valid,
    input logic scr_dma_wr_ready,
    input logic scr_dma_wr_done,

    input logic       widen_in,
    input logic       widen_out_valid,
    input logic [1:0] widen_out_quarter,
    input logic       ack_valid,
    input logic       unit_empty
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // scratch acknowledges only lines we wrote
  ack_of_written_line :
  assert property (scr_dma_wr_done |-> ack_valid);

  // a line of another format waits for the unit to drain
  pass_after_unit :
  assert property (load_fp8_valid && fp8_load_ready && !widen_in |-> unit_empty && !widen_out_valid);

  // an offered line stays until it is taken
  line_held :
  assert property (load_fp8_valid && !fp8_load_ready |=> load_fp8_valid && $stable(
      load_fp8_line
  ) && $stable(
      load_fp8_widen
  ));

  // FP8 load lines start on a multiple of four scratch lines, so quarters never carry
  fp8_line_aligned :
  assert property (load_fp8_valid && widen_in |-> load_fp8_line.addr.vline[1:0] == 2'd0);

  wrote_quarter :
  cover property (dma_scr_wr_valid && scr_dma_wr_ready && widen_out_valid &&
                  widen_out_quarter == 2'd3);

endmodule
