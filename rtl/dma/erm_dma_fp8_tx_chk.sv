// Payload widening assertions: every beat has its noted request, and a widened payload
// streams without a bubble while the packet builder takes it
module erm_dma_fp8_tx_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           path_fp8_valid,
    input logic           fp8_path_ready,
    input erm_txrd_beat_t path_fp8_beat,

    input logic           dma_tx_beat_valid,
    input logic           tx_dma_beat_ready,
    input erm_txrd_beat_t dma_tx_beat,

    input logic info_valid,
    input logic widen_in,
    input logic widen_out_valid,
    input logic unit_empty
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  beat_has_request :
  assert property (path_fp8_valid |-> info_valid);

  pass_after_unit :
  assert property (path_fp8_valid && fp8_path_ready && !widen_in |-> unit_empty &&
                   !widen_out_valid);

  // the source beats of a payload come every cycle, so the FP32 beats do too
  widened_no_bubble :
  assert property (widen_out_valid && tx_dma_beat_ready && !dma_tx_beat.last |=> dma_tx_beat_valid);

  beat_held :
  assert property (dma_tx_beat_valid && !tx_dma_beat_ready |=> dma_tx_beat_valid && $stable(
      dma_tx_beat
  ));

  widened_payload :
  cover property (widen_out_valid && tx_dma_beat_ready && dma_tx_beat.last);

  source_beat_taken :
  cover property (path_fp8_valid && fp8_path_ready && path_fp8_beat.last && widen_in);

endmodule
