// Narrowing unit assertions: stream handshakes, and every destination line
// keeps exactly the quarters that went into it, with the tag of its last one
module erm_fp8_narrow_chk
  import erm_pkg::*;
#(
    parameter  int unsigned TAG_W     = 8,
    localparam int unsigned QUARTER_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic wr_narrow_valid,
    input logic wr_narrow_ready,
    input line_t wr_narrow_line,
    input dtype_e wr_narrow_dtype,
    input logic wr_narrow_last,
    input logic [TAG_W-1:0] wr_narrow_tag,

    input logic narrow_wr_valid,
    input logic narrow_wr_ready,
    input line_t narrow_wr_line,
    input keep_t narrow_wr_keep,
    input logic [TAG_W-1:0] narrow_wr_tag
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned QUARTERS = 1 << QUARTER_W;
  localparam int unsigned QUARTER_BYTES = KEEP_W / QUARTERS;

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // destination lines closed and not yet out
  keep_t                  model_keep_q    [DEPTH];
  logic   [    TAG_W-1:0] model_tag_q     [DEPTH];
  logic   [    PTR_W-1:0] model_wr_q;
  logic   [    PTR_W-1:0] model_rd_q;
  logic   [  COUNT_W-1:0] model_count_q;
  logic   [QUARTER_W-1:0] model_quarter_q;
  dtype_e                 model_dtype_q;
  logic                   in_fire;
  logic                   in_closes;
  logic                   out_fire;
  keep_t                  closing_keep;

  assign in_fire   = wr_narrow_valid && wr_narrow_ready;
  assign in_closes = in_fire && (wr_narrow_last || model_quarter_q == QUARTER_W'(QUARTERS - 1));
  assign out_fire  = narrow_wr_valid && narrow_wr_ready;

  always_comb begin
    closing_keep = '0;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      if (QUARTER_W'(quarter) <= model_quarter_q) begin
        closing_keep[quarter*QUARTER_BYTES+:QUARTER_BYTES] = '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q      <= '0;
      model_rd_q      <= '0;
      model_count_q   <= '0;
      model_quarter_q <= '0;
      model_dtype_q   <= DT_FP8_E4M3;
    end else begin
      if (in_fire) begin
        model_quarter_q <= in_closes ? '0 : model_quarter_q + 1'b1;
      end
      if (in_fire && model_quarter_q == '0) begin
        model_dtype_q <= wr_narrow_dtype;
      end
      if (in_closes) begin
        model_keep_q[model_wr_q] <= closing_keep;
        model_tag_q[model_wr_q]  <= wr_narrow_tag;
        model_wr_q               <= model_wr_q + 1'b1;
      end
      if (out_fire) begin
        model_rd_q <= model_rd_q + 1'b1;
      end
      if (in_closes != out_fire) begin
        model_count_q <= in_closes ? model_count_q + 1'b1 : model_count_q - 1'b1;
      end
    end
  end

  // handshakes
  a_control_known :
  assert property (!$isunknown({wr_narrow_ready, narrow_wr_valid}));

  a_in_format :
  assert property (wr_narrow_valid |-> wr_narrow_dtype inside {DT_FP8_E4M3, DT_FP8_E5M2});

  a_in_one_format :
  assert property (wr_narrow_valid && model_quarter_q != '0 |-> wr_narrow_dtype == model_dtype_q);

  a_in_hold :
  assert property (wr_narrow_valid && !wr_narrow_ready |=> wr_narrow_valid && $stable(
      {wr_narrow_line, wr_narrow_dtype, wr_narrow_last, wr_narrow_tag}
  ));

  a_out_hold :
  assert property (narrow_wr_valid && !narrow_wr_ready |=> narrow_wr_valid && $stable(
      {narrow_wr_line, narrow_wr_keep, narrow_wr_tag}
  ));

  // The output and assembly registers hold one closed line each, and the first stage may hold
  // the last FP32 line of a third.
  a_three_lines :
  assert property (model_count_q <= COUNT_W'(3));

  // lines in order, with the bytes outside keep cleared
  a_out_expected :
  assert property (narrow_wr_valid |-> model_count_q != '0);

  a_out_keep :
  assert property (narrow_wr_valid |-> narrow_wr_keep == model_keep_q[model_rd_q]);

  a_out_tag :
  assert property (narrow_wr_valid |-> narrow_wr_tag == model_tag_q[model_rd_q]);

  for (genvar index = 0; index < KEEP_W; index++) begin : g_cleared
    a_out_cleared :
    assert property (narrow_wr_valid && !narrow_wr_keep[index] |->
        narrow_wr_line[index*8+:8] == 8'd0);
  end

  // one FP32 line per cycle while the output is taken
  c_back_to_back :
  cover property (in_fire ##1 in_fire ##1 in_fire ##1 in_fire ##1 in_fire);

endmodule
