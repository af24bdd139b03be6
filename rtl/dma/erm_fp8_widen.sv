// FP8 widening unit: turns one source line of 128 FP8 elements (E4M3 or E5M2)
// into up to four FP32 lines, quarter 0 first, one line per cycle. The source
// line waits in a holding register while its quarters are picked one by one,
// and the 32 conversions of a quarter go straight into the output register.
// Widening is exact, so FP8 subnormals become FP32 normals and need no flush.
module erm_fp8_widen
  import erm_pkg::*;
#(
    parameter  type         tag_t     = logic [7:0],
    localparam int unsigned QUARTER_W = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                   rd_widen_valid,
    output logic                   rd_widen_ready,
    input  line_t                  rd_widen_line,
    input  dtype_e                 rd_widen_dtype,
    input  logic   [QUARTER_W-1:0] rd_widen_last_quarter,
    input  tag_t                   rd_widen_tag,

    output logic                  widen_rd_valid,
    input  logic                  widen_rd_ready,
    output line_t                 widen_rd_line,
    output logic  [QUARTER_W-1:0] widen_rd_quarter,
    output logic                  widen_rd_last,
    output tag_t                  widen_rd_tag,
    output logic                  widen_rd_empty
);

  localparam int unsigned FP8_W = 8;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned LANES = DATA_W / FP32_W;
  localparam int unsigned QUARTER_BITS = LANES * FP8_W;
  localparam logic [FP32_W-2:0] FP32_QUIET_NAN = 31'h7FC0_0000;
  localparam logic [FP32_W-2:0] FP32_INFINITY = 31'h7F80_0000;

  // E4M3: bias 7, no infinity, S.1111.111 is NaN
  function automatic logic [FP32_W-1:0] widen_e4m3(logic [FP8_W-1:0] value);
    logic       sign;
    logic [3:0] exponent;
    logic [2:0] mantissa;
    {sign, exponent, mantissa} = value;
    if (exponent == 4'hF && mantissa == 3'h7) begin
      return {sign, FP32_QUIET_NAN};
    end
    if (exponent != 4'h0) begin
      return {sign, 8'(exponent) + 8'd120, mantissa, 20'd0};
    end
    casez (mantissa)
      3'b1??:  return {sign, 8'd120, mantissa[1:0], 21'd0};
      3'b01?:  return {sign, 8'd119, mantissa[0], 22'd0};
      3'b001:  return {sign, 8'd118, 23'd0};
      default: return {sign, 31'd0};
    endcase
  endfunction

  // E5M2: bias 15, IEEE infinities and NaNs
  function automatic logic [FP32_W-1:0] widen_e5m2(logic [FP8_W-1:0] value);
    logic       sign;
    logic [4:0] exponent;
    logic [1:0] mantissa;
    {sign, exponent, mantissa} = value;
    if (exponent == 5'h1F) begin
      return {sign, (mantissa == 2'd0) ? FP32_INFINITY : FP32_QUIET_NAN};
    end
    if (exponent != 5'h0) begin
      return {sign, 8'(exponent) + 8'd112, mantissa, 21'd0};
    end
    casez (mantissa)
      2'b1?:   return {sign, 8'd112, mantissa[0], 22'd0};
      2'b01:   return {sign, 8'd111, 23'd0};
      default: return {sign, 31'd0};
    endcase
  endfunction

  // holding register
  logic                     hold_valid_q1;
  line_t                    hold_line_q1;
  logic                     hold_e5m2_q1;
  logic  [   QUARTER_W-1:0] hold_last_quarter_q1;
  logic  [   QUARTER_W-1:0] hold_quarter_q1;
  tag_t                     hold_tag_q1;

  // output register
  logic                     out_valid_q2;
  line_t                    out_line_q2;
  logic  [   QUARTER_W-1:0] out_quarter_q2;
  logic                     out_last_q2;
  tag_t                     out_tag_q2;

  logic                     out_advance;
  logic                     hold_emit;
  logic                     hold_final;
  logic                     hold_done;
  logic                     in_fire;
  logic  [QUARTER_BITS-1:0] hold_quarter_bits;
  line_t                    widened;

  assign out_advance = !out_valid_q2 || widen_rd_ready;
  assign hold_emit = hold_valid_q1 && out_advance;
  assign hold_final = hold_quarter_q1 == hold_last_quarter_q1;
  assign hold_done = hold_emit && hold_final;
  assign rd_widen_ready = !hold_valid_q1 || hold_done;
  assign in_fire = rd_widen_valid && rd_widen_ready;

  // quarter conversion
  assign hold_quarter_bits = hold_line_q1[hold_quarter_q1*QUARTER_BITS+:QUARTER_BITS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [FP8_W-1:0] element;
    assign element = hold_quarter_bits[lane*FP8_W+:FP8_W];
    assign widened[lane*FP32_W+:FP32_W] = hold_e5m2_q1 ? widen_e5m2(element) : widen_e4m3(element);
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q1   <= 1'b0;
      hold_quarter_q1 <= '0;
      out_valid_q2    <= 1'b0;
    end else begin
      if (in_fire || hold_done) begin
        hold_valid_q1 <= in_fire;
      end
      if (in_fire) begin
        hold_quarter_q1 <= '0;
      end else if (hold_emit) begin
        hold_quarter_q1 <= hold_quarter_q1 + 1'b1;
      end
      if (out_advance) begin
        out_valid_q2 <= hold_valid_q1;
      end
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (in_fire) begin
      hold_line_q1         <= rd_widen_line;
      hold_e5m2_q1         <= rd_widen_dtype == DT_FP8_E5M2;
      hold_last_quarter_q1 <= rd_widen_last_quarter;
      hold_tag_q1          <= rd_widen_tag;
    end
    if (hold_emit) begin
      out_line_q2    <= widened;
      out_quarter_q2 <= hold_quarter_q1;
      out_last_q2    <= hold_final;
      out_tag_q2     <= hold_tag_q1;
    end
  end

  assign widen_rd_valid   = out_valid_q2;
  assign widen_rd_line    = out_line_q2;
  assign widen_rd_quarter = out_quarter_q2;
  assign widen_rd_last    = out_last_q2;
  assign widen_rd_tag     = out_tag_q2;

  // A quarter other than the last one leaves its source line in the holding register, so the
  // unit holds no source line exactly when neither register is valid.
  assign widen_rd_empty   = !hold_valid_q1 && !out_valid_q2;

endmodule
