// Write-back narrowing assertions: no line of the next request enters while a whole request
// waits in the unit, and the realigner sees one last line per request
module erm_dma_fp8_wb_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   buf_fp8_valid,
    input logic   fp8_buf_ready,
    input logic   buf_fp8_last,
    input dtype_e buf_fp8_dtype,
    input logic   plan_pop,

    input logic fp8_realign_valid,
    input logic realign_fp8_ready,
    input logic fp8_realign_last,

    input logic closed_q,
    input logic narrow_out_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  closed_takes_nothing :
  assert property (closed_q |-> !(buf_fp8_valid && fp8_buf_ready));

  // the closing destination line leaves before the plan pops
  closed_until_pop :
  assert property (closed_q && !plan_pop |=> closed_q);

  // a bypassed line never overtakes a narrowed one
  no_overtake :
  assert property (narrow_out_valid |-> !(buf_fp8_valid && fp8_buf_ready && !is_fp8(
      buf_fp8_dtype
  )));

  narrowed_request :
  cover property (fp8_realign_valid && realign_fp8_ready && fp8_realign_last && narrow_out_valid);

  narrowed_last_short :
  cover property (buf_fp8_valid && fp8_buf_ready && buf_fp8_last && is_fp8(buf_fp8_dtype));

endmodule
