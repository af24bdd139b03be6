// Host-write narrowing assertions: the beats of a narrowed pair come with their quarters in
// order, a line cut short is closed, and every destination line leaves with enables inside
// its quarters
module erm_dma_fp8_hostwr_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             cmb_fp8_valid,
    input logic             fp8_cmb_ready,
    input erm_hostwr_beat_t cmb_fp8_beat,

    input logic             fp8_hostwr_valid,
    input logic             hostwr_fp8_ready,
    input erm_hostwr_beat_t fp8_hostwr_beat,

    input logic       narrow_in,
    input logic       narrow_in_valid,
    input logic       narrow_in_ready,
    input logic       narrow_out_valid,
    input logic [2:0] flight_q
);

  localparam int unsigned CLOSE_CYCLES = 4;

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic                      taken;
  logic                      closed;
  logic                      line_open;
  logic                      blocked;
  quarter_t                  next_q;
  logic     [CLOSE_CYCLES:0] blocked_q;

  assign taken  = cmb_fp8_valid && fp8_cmb_ready && narrow_in;
  assign closed = narrow_in_valid && narrow_in_ready && !taken;

  // expected quarter of the next narrowed beat, 0 when no line is open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (taken) begin
      next_q <= cmb_fp8_beat.last ? '0 : cmb_fp8_beat.quarter + 1'b1;
    end else if (closed) begin
      next_q <= '0;
    end
  end

  assign line_open = next_q != '0;

  quarter_in_order :
  assert property (taken |-> cmb_fp8_beat.quarter == next_q);

  // A beat that does not continue the open line finds it cut short by a kill. The line must
  // close while the host-write unit takes beats, or that beat waits behind it for good.
  assign blocked = line_open && cmb_fp8_valid && hostwr_fp8_ready &&
      (!narrow_in || (cmb_fp8_beat.quarter == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
    end else if (!blocked) begin
      blocked_q <= '0;
    end else if (blocked_q != '1) begin
      blocked_q <= blocked_q + 1'b1;
    end
  end

  cut_short_line_closed :
  assert property (blocked_q < CLOSE_CYCLES);

  cut_short_line :
  cover property (closed);

  flight_in_range :
  assert property (flight_q <= 3'd4);

  // a narrowed line holds its elements from byte 0 on, with no gap
  narrowed_keep_from_zero :
  assert property (fp8_hostwr_valid && narrow_out_valid |->
                   fp8_hostwr_beat.keep[0] && ((fp8_hostwr_beat.keep & (fp8_hostwr_beat.keep + 1'b1)) == '0));

  narrowed_line :
  cover property (fp8_hostwr_valid && hostwr_fp8_ready && narrow_out_valid &&
                  fp8_hostwr_beat.keep == '1);

  narrowed_tail :
  cover property (fp8_hostwr_valid && hostwr_fp8_ready && narrow_out_valid &&
                  fp8_hostwr_beat.last && fp8_hostwr_beat.keep != '1);

endmodule
