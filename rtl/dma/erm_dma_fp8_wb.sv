// FP8 narrowing of write-back lines between the return buffer and the realigner. The FP32
// lines of a write-back to an FP8 destination go through the narrowing unit, four to a
// destination line, and the request's last FP32 line closes its line early. Lines of other
// write-backs pass straight through. The format and the last-line count come from the plan
// at the realigner, so once the last line of a request has gone into the unit we take no
// further line until the realigner has popped that plan.
module erm_dma_fp8_wb
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   buf_fp8_valid,
    output logic   fp8_buf_ready,
    input  line_t  buf_fp8_data,
    input  logic   buf_fp8_last,
    input  dtype_e buf_fp8_dtype,
    input  logic   plan_pop,

    output logic  fp8_realign_valid,
    input  logic  realign_fp8_ready,
    output line_t fp8_realign_data,
    output logic  fp8_realign_last
);

  logic  narrow_in;
  logic  narrow_in_valid;
  logic  narrow_in_ready;
  logic  narrow_out_valid;
  logic  narrow_out_ready;
  line_t narrow_out_line;
  logic  narrow_out_last;
  logic  closed_q;

  assign narrow_in = is_fp8(buf_fp8_dtype);
  assign narrow_in_valid = buf_fp8_valid && narrow_in && !closed_q;

  /* verilator lint_off PINCONNECTEMPTY */
  erm_fp8_narrow #(
      .tag_t(logic)
  ) u_narrow (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_narrow_valid(narrow_in_valid),
      .wr_narrow_ready(narrow_in_ready),
      .wr_narrow_line (buf_fp8_data),
      .wr_narrow_dtype(buf_fp8_dtype),
      .wr_narrow_last (buf_fp8_last),
      .wr_narrow_tag  (buf_fp8_last),
      .narrow_wr_valid(narrow_out_valid),
      .narrow_wr_ready(narrow_out_ready),
      .narrow_wr_line (narrow_out_line),
      .narrow_wr_keep (),
      .narrow_wr_tag  (narrow_out_last)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a whole request inside the unit, until its plan pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (narrow_in_valid && narrow_in_ready && buf_fp8_last) begin
      closed_q <= 1'b1;
    end else if (plan_pop) begin
      closed_q <= 1'b0;
    end
  end

  assign narrow_out_ready = realign_fp8_ready;
  assign fp8_realign_valid = narrow_out_valid || (buf_fp8_valid && !narrow_in && !closed_q);
  assign fp8_realign_data = narrow_out_valid ? narrow_out_line : buf_fp8_data;
  assign fp8_realign_last = narrow_out_valid ? narrow_out_last : buf_fp8_last;
  assign fp8_buf_ready = !closed_q && (narrow_in ? narrow_in_ready : realign_fp8_ready);

endmodule
