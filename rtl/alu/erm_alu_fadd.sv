// One floating-point lane of the reduction ALU: sum, min and max in a format
// of EXP_W exponent and MAN_W fraction bits, or in a second format of the same
// width (ALT_EXP_W, ALT_MAN_W) when in_alt is set, so FP16 and BF16 share one
// lane. Operands are widened to an internal format that holds both. The sum
// swaps them by magnitude, aligns the smaller one with guard, round and sticky
// bits, adds, normalises and rounds to nearest even over five registered
// stages, and the result leaves combinationally for the caller to register.
module erm_alu_fadd
  import erm_pkg::*;
#(
    parameter  int unsigned EXP_W     = 8,
    parameter  int unsigned MAN_W     = 23,
    parameter  int unsigned ALT_EXP_W = EXP_W,
    parameter  int unsigned ALT_MAN_W = MAN_W,
    localparam int unsigned WIDTH     = 1 + EXP_W + MAN_W
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_alt,
    input redop_e             in_op,
    input logic               in_ftz,
    input logic   [WIDTH-1:0] in_left,
    input logic   [WIDTH-1:0] in_right,

    output logic [WIDTH-1:0] out_result
);

  // internal format
  localparam int unsigned IEXP_W = (EXP_W > ALT_EXP_W) ? EXP_W : ALT_EXP_W;
  localparam int unsigned IMAN_W = (MAN_W > ALT_MAN_W) ? MAN_W : ALT_MAN_W;
  localparam int unsigned IMAG_W = IEXP_W + IMAN_W;
  localparam int unsigned MAG_W = WIDTH - 1;
  localparam int unsigned SIG_W = IMAN_W + 1;
  localparam int unsigned EXT_W = SIG_W + 3;
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned ALIGN_W = $clog2(EXT_W + 1);
  localparam int unsigned NORM_W = $clog2(SUM_W + 1);
  localparam logic [IEXP_W-1:0] EXP_MAX = IEXP_W'((1 << EXP_W) - 1);
  localparam logic [IEXP_W-1:0] ALT_EXP_MAX = IEXP_W'((1 << ALT_EXP_W) - 1);
  localparam logic [WIDTH-1:0] QUIET_BIT = WIDTH'(1) << (MAN_W - 1);
  localparam logic [WIDTH-1:0] ALT_QUIET_BIT = WIDTH'(1) << (ALT_MAN_W - 1);
  localparam logic [WIDTH-1:0] CANONICAL_NAN = (WIDTH'(EXP_MAX) << MAN_W) | QUIET_BIT;
  localparam logic [WIDTH-1:0] ALT_CANONICAL_NAN = (WIDTH'(ALT_EXP_MAX) << ALT_MAN_W) |
      ALT_QUIET_BIT;
  localparam logic [MAG_W-1:0] INF_MAGNITUDE = MAG_W'(EXP_MAX) << MAN_W;
  localparam logic [MAG_W-1:0] ALT_INF_MAGNITUDE = MAG_W'(ALT_EXP_MAX) << ALT_MAN_W;

  // exponent zero-extended, fraction left-aligned
  function automatic logic [IMAG_W-1:0] widen(logic alt, logic [MAG_W-1:0] value);
    if (alt) begin
      return {
        IEXP_W'(value[MAG_W-1-:ALT_EXP_W]), IMAN_W'(value[ALT_MAN_W-1:0]) << (IMAN_W - ALT_MAN_W)
      };
    end
    return {IEXP_W'(value[MAG_W-1-:EXP_W]), IMAN_W'(value[MAN_W-1:0]) << (IMAN_W - MAN_W)};
  endfunction

  // stage 1: classify, flush, compare and swap

  logic left_sign;
  logic right_sign;
  logic [IEXP_W-1:0] left_exp;
  logic [IEXP_W-1:0] right_exp;
  logic [IMAN_W-1:0] left_frac;
  logic [IMAN_W-1:0] right_frac;
  logic [IEXP_W-1:0] exp_max;
  assign left_sign = in_left[WIDTH-1];
  assign right_sign = in_right[WIDTH-1];
  assign {left_exp, left_frac} = widen(in_alt, in_left[MAG_W-1:0]);
  assign {right_exp, right_frac} = widen(in_alt, in_right[MAG_W-1:0]);
  assign exp_max = in_alt ? ALT_EXP_MAX : EXP_MAX;

  logic left_tiny;
  logic right_tiny;
  logic left_nan;
  logic right_nan;
  logic left_inf;
  logic right_inf;
  assign left_tiny  = (left_exp == '0);
  assign right_tiny = (right_exp == '0);
  assign left_nan   = (left_exp == exp_max) && (left_frac != '0);
  assign right_nan  = (right_exp == exp_max) && (right_frac != '0);
  assign left_inf   = (left_exp == exp_max) && (left_frac == '0);
  assign right_inf  = (right_exp == exp_max) && (right_frac == '0);

  // flush subnormal inputs
  logic left_flush;
  logic right_flush;
  logic [IMAG_W-1:0] left_magnitude;
  logic [IMAG_W-1:0] right_magnitude;
  assign left_flush = in_ftz && left_tiny;
  assign right_flush = in_ftz && right_tiny;
  assign left_magnitude = {left_exp, left_flush ? IMAN_W'(0) : left_frac};
  assign right_magnitude = {right_exp, right_flush ? IMAN_W'(0) : right_frac};

  // magnitude and signed order, -0 below +0
  logic magnitude_less;
  logic magnitude_equal;
  logic left_below;
  logic right_below;
  assign magnitude_less  = (left_magnitude < right_magnitude);
  assign magnitude_equal = (left_magnitude == right_magnitude);
  always_comb begin
    if (left_sign != right_sign) begin
      left_below  = left_sign;
      right_below = right_sign;
    end else begin
      left_below  = left_sign ? !magnitude_less && !magnitude_equal : magnitude_less;
      right_below = left_sign ? magnitude_less : !magnitude_less && !magnitude_equal;
    end
  end

  // larger magnitude first
  logic [IEXP_W-1:0] left_exp_eff;
  logic [IEXP_W-1:0] right_exp_eff;
  logic [IEXP_W-1:0] exponent_gap;
  logic [ALIGN_W-1:0] align_shift;
  logic big_sign;
  logic [IEXP_W-1:0] big_exp;
  logic [SIG_W-1:0] big_significand;
  logic [SIG_W-1:0] small_significand;
  assign left_exp_eff = {left_exp[IEXP_W-1:1], left_exp[0] || left_tiny};
  assign right_exp_eff = {right_exp[IEXP_W-1:1], right_exp[0] || right_tiny};
  assign exponent_gap = magnitude_less ? right_exp_eff - left_exp_eff :
      left_exp_eff - right_exp_eff;
  assign align_shift = (exponent_gap > IEXP_W'(EXT_W)) ? ALIGN_W'(EXT_W) :
      exponent_gap[ALIGN_W-1:0];
  assign big_sign = magnitude_less ? right_sign : left_sign;
  assign big_exp = magnitude_less ? right_exp_eff : left_exp_eff;
  assign big_significand = magnitude_less ? {!right_tiny, right_magnitude[IMAN_W-1:0]} :
      {!left_tiny, left_magnitude[IMAN_W-1:0]};
  assign small_significand = magnitude_less ? {!left_tiny, left_magnitude[IMAN_W-1:0]} :
      {!right_tiny, right_magnitude[IMAN_W-1:0]};

  // results that bypass the adder, in the operand format
  logic [WIDTH-1:0] quiet_bit;
  logic [WIDTH-1:0] canonical_nan;
  logic [WIDTH-1:0] left_flushed;
  logic [WIDTH-1:0] right_flushed;
  logic pick_minmax;
  logic pick_right;
  logic special;
  logic [WIDTH-1:0] special_value;
  assign quiet_bit = in_alt ? ALT_QUIET_BIT : QUIET_BIT;
  assign canonical_nan = in_alt ? ALT_CANONICAL_NAN : CANONICAL_NAN;
  assign left_flushed = left_flush ? {left_sign, MAG_W'(0)} : in_left;
  assign right_flushed = right_flush ? {right_sign, MAG_W'(0)} : in_right;
  assign pick_minmax = (in_op == OP_MIN) || (in_op == OP_MAX);
  assign pick_right = (in_op == OP_MAX) ? left_below : right_below;

  always_comb begin
    special = 1'b1;
    special_value = '0;
    if (left_nan) begin
      special_value = in_left | quiet_bit;
    end else if (right_nan) begin
      special_value = in_right | quiet_bit;
    end else if (pick_minmax) begin
      special_value = pick_right ? right_flushed : left_flushed;
    end else if (left_inf && right_inf && (left_sign != right_sign)) begin
      special_value = canonical_nan;
    end else if (left_inf) begin
      special_value = in_left;
    end else if (right_inf) begin
      special_value = in_right;
    end else begin
      special = 1'b0;
    end
  end

  logic valid_q1;
  logic alt_q1;
  logic ftz_q1;
  logic special_q1;
  logic [WIDTH-1:0] special_value_q1;
  logic sign_q1;
  logic subtract_q1;
  logic [IEXP_W-1:0] exponent_q1;
  logic [SIG_W-1:0] big_significand_q1;
  logic [SIG_W-1:0] small_significand_q1;
  logic [ALIGN_W-1:0] align_shift_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      alt_q1 <= in_alt;
      ftz_q1 <= in_ftz;
      special_q1 <= special;
      special_value_q1 <= special_value;
      sign_q1 <= big_sign;
      subtract_q1 <= left_sign ^ right_sign;
      exponent_q1 <= big_exp;
      big_significand_q1 <= big_significand;
      small_significand_q1 <= small_significand;
      align_shift_q1 <= align_shift;
    end
  end

  // stage 2: align the smaller operand

  logic [2*EXT_W-1:0] small_shifted;
  logic [  EXT_W-1:0] small_aligned;
  logic [  SUM_W-1:0] small_operand;
  assign small_shifted = {small_significand_q1, 3'b000, EXT_W'(0)} >> align_shift_q1;
  assign small_aligned = {
    small_shifted[2*EXT_W-1:EXT_W+1], small_shifted[EXT_W] || (small_shifted[EXT_W-1:0] != '0)
  };

  // A subtraction adds the complement here, so the next stage is a plain sum
  // that synthesis can build with a fast carry network.
  assign small_operand = {1'b0, small_aligned} ^ {SUM_W{subtract_q1}};

  logic valid_q2;
  logic alt_q2;
  logic ftz_q2;
  logic special_q2;
  logic [WIDTH-1:0] special_value_q2;
  logic sign_q2;
  logic subtract_q2;
  logic [IEXP_W-1:0] exponent_q2;
  logic [SIG_W-1:0] big_significand_q2;
  logic [SUM_W-1:0] small_operand_q2;

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      alt_q2 <= alt_q1;
      ftz_q2 <= ftz_q1;
      special_q2 <= special_q1;
      special_value_q2 <= special_value_q1;
      sign_q2 <= sign_q1;
      subtract_q2 <= subtract_q1;
      exponent_q2 <= exponent_q1;
      big_significand_q2 <= big_significand_q1;
      small_operand_q2 <= small_operand;
    end
  end

  // stage 3: add or subtract, never negative since the big operand leads

  // The carry in of a subtraction rides in an extra low bit of each addend,
  // so the sum has two operands and no third term.
  logic [  SUM_W:0] big_extended;
  logic [  SUM_W:0] small_extended;
  // bit 0 of the sum only passes the carry in to bit 1
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SUM_W:0] carried_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] sum;
  assign big_extended = {1'b0, big_significand_q2, 3'b000, 1'b1};
  assign small_extended = {small_operand_q2, subtract_q2};
  assign carried_sum = big_extended + small_extended;
  assign sum = carried_sum[SUM_W:1];

  logic valid_q3;
  logic alt_q3;
  logic ftz_q3;
  logic special_q3;
  logic [WIDTH-1:0] special_value_q3;
  logic sign_q3;
  logic subtract_q3;
  logic [IEXP_W-1:0] exponent_q3;
  logic [SUM_W-1:0] sum_q3;

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      alt_q3 <= alt_q2;
      ftz_q3 <= ftz_q2;
      special_q3 <= special_q2;
      special_value_q3 <= special_value_q2;
      sign_q3 <= sign_q2;
      subtract_q3 <= subtract_q2;
      exponent_q3 <= exponent_q2;
      sum_q3 <= sum;
    end
  end

  // stage 4: leading zeros and the normalising shift

  logic [NORM_W-1:0] leading_zeros;
  erm_lzc #(
      .WIDTH(SUM_W)
  ) u_lzc (
      .in_bits  (sum_q3),
      .out_count(leading_zeros)
  );

  // The shift stops at the minimum exponent, which leaves a subnormal result
  // with a zero in the hidden bit position.
  logic [NORM_W-1:0] norm_shift;
  logic [IEXP_W-1:0] norm_exponent;
  logic sum_zero;
  assign norm_shift = (IEXP_W'(leading_zeros) > exponent_q3) ? exponent_q3[NORM_W-1:0] :
      leading_zeros;
  assign norm_exponent = exponent_q3 + 1'b1 - IEXP_W'(norm_shift);
  assign sum_zero = (sum_q3 == '0);

  // exact cancellation gives +0
  logic result_sign;
  assign result_sign = sign_q3 && !(sum_zero && subtract_q3);

  logic valid_q4;
  logic alt_q4;
  logic ftz_q4;
  logic special_q4;
  logic [WIDTH-1:0] special_value_q4;
  logic sign_q4;
  logic [IEXP_W-1:0] exponent_q4;
  logic [NORM_W-1:0] norm_shift_q4;
  logic [SUM_W-1:0] sum_q4;

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      alt_q4 <= alt_q3;
      ftz_q4 <= ftz_q3;
      special_q4 <= special_q3;
      special_value_q4 <= special_value_q3;
      sign_q4 <= result_sign;
      exponent_q4 <= norm_exponent;
      norm_shift_q4 <= norm_shift;
      sum_q4 <= sum_q3;
    end
  end

  // stage 5: normalise and cut at the rounding position of the format

  localparam int unsigned ALT_DROP = IMAN_W - ALT_MAN_W;
  localparam int unsigned DROP = IMAN_W - MAN_W;

  logic [SUM_W-1:0] normalized;
  logic [IEXP_W-1:0] exponent_field;
  logic [MAG_W-1:0] truncated;
  logic round_bit;
  logic sticky_bit;
  assign normalized = sum_q4 << norm_shift_q4;
  assign exponent_field = normalized[SUM_W-1] ? exponent_q4 : '0;

  always_comb begin
    if (alt_q4) begin
      truncated  = {exponent_field[ALT_EXP_W-1:0], normalized[SUM_W-2-:ALT_MAN_W]};
      round_bit  = normalized[3+ALT_DROP];
      sticky_bit = (normalized[2+ALT_DROP:0] != '0);
    end else begin
      truncated  = {exponent_field[EXP_W-1:0], normalized[SUM_W-2-:MAN_W]};
      round_bit  = normalized[3+DROP];
      sticky_bit = (normalized[2+DROP:0] != '0);
    end
  end

  logic alt_q5;
  logic ftz_q5;
  logic special_q5;
  logic [WIDTH-1:0] special_value_q5;
  logic sign_q5;
  logic overflow_q5;
  logic [MAG_W-1:0] truncated_q5;
  logic round_q5;
  logic sticky_q5;

  always_ff @(posedge clk) begin
    if (valid_q4) begin
      alt_q5 <= alt_q4;
      ftz_q5 <= ftz_q4;
      special_q5 <= special_q4;
      special_value_q5 <= special_value_q4;
      sign_q5 <= sign_q4;
      overflow_q5 <= normalized[SUM_W-1] && (exponent_q4 == (alt_q4 ? ALT_EXP_MAX : EXP_MAX));
      truncated_q5 <= truncated;
      round_q5 <= round_bit;
      sticky_q5 <= sticky_bit;
    end
  end

  // stage 6: round to nearest even

  // The increment runs over exponent and fraction together, so a carry out of
  // the fraction bumps the exponent, a subnormal can round up to the smallest
  // normal and the largest finite value rounds up to infinity.
  logic round_up;
  logic [MAG_W-1:0] rounded;
  logic rounded_tiny;
  logic [MAG_W-1:0] magnitude;
  assign round_up = round_q5 && (sticky_q5 || truncated_q5[0]);
  assign rounded = truncated_q5 + MAG_W'(round_up);
  assign rounded_tiny = alt_q5 ? (rounded[MAG_W-1-:ALT_EXP_W] == '0) :
      (rounded[MAG_W-1-:EXP_W] == '0);

  always_comb begin
    if (overflow_q5) begin
      magnitude = alt_q5 ? ALT_INF_MAGNITUDE : INF_MAGNITUDE;
    end else if (ftz_q5 && rounded_tiny) begin
      magnitude = '0;
    end else begin
      magnitude = rounded;
    end
  end

  assign out_result = special_q5 ? special_value_q5 : {sign_q5, magnitude};

  // stage valids

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
    end
  end

endmodule
