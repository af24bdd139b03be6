// FP8 narrowing unit: packs up to four FP32 lines into one destination line
// of FP8 elements (E4M3 or E5M2), one FP32 line per cycle. The first stage
// classifies each element and shifts its significand into the FP8 precision
// with guard and sticky bits, and the second rounds to nearest even and
// writes the quarter into an assembly register. A full or last-marked line
// then moves to the output register.
module erm_fp8_narrow
  import erm_pkg::*;
#(
    parameter  type         tag_t     = logic [7:0],
    localparam int unsigned QUARTER_W = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic   wr_narrow_valid,
    output logic   wr_narrow_ready,
    input  line_t  wr_narrow_line,
    input  dtype_e wr_narrow_dtype,
    input  logic   wr_narrow_last,
    input  tag_t   wr_narrow_tag,

    output logic  narrow_wr_valid,
    input  logic  narrow_wr_ready,
    output line_t narrow_wr_line,
    output keep_t narrow_wr_keep,
    output tag_t  narrow_wr_tag
);

  localparam int unsigned FP8_W = 8;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned LANES = DATA_W / FP32_W;
  localparam int unsigned QUARTERS = 1 << QUARTER_W;
  localparam int unsigned QUARTER_BITS = LANES * FP8_W;
  localparam int unsigned QUARTER_BYTES = QUARTER_BITS / 8;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned FIELD_W = 5;
  localparam int unsigned KEPT_W = 4;
  localparam int unsigned ROUND_W = KEPT_W + 2;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned MAGNITUDE_W = FP8_W;

  // codes without the sign
  localparam logic [FP8_W-2:0] E4M3_NAN = 7'h7F;
  localparam logic [FP8_W-2:0] E4M3_MAX = 7'h7E;
  localparam logic [FP8_W-2:0] E5M2_NAN = 7'h7E;
  localparam logic [FP8_W-2:0] E5M2_INFINITY = 7'h7C;

  // FP32 exponent fields of the smallest FP8 normal, of the largest FP8 binade and of the
  // lowest binade that can still round up to the smallest FP8 subnormal
  localparam logic [EXP_W-1:0] E4M3_MIN_NORMAL = 8'd121;
  localparam logic [EXP_W-1:0] E4M3_TOP = 8'd135;
  localparam logic [EXP_W-1:0] E4M3_BOTTOM = 8'd117;
  localparam logic [EXP_W-1:0] E5M2_MIN_NORMAL = 8'd113;
  localparam logic [EXP_W-1:0] E5M2_TOP = 8'd142;
  localparam logic [EXP_W-1:0] E5M2_BOTTOM = 8'd110;

  typedef struct packed {
    logic               sign;
    logic               special;
    logic [FP8_W-2:0]   special_code;
    logic [FIELD_W-1:0] field_base;
    logic [KEPT_W-1:0]  kept;
    logic               round_up;
  } prepared_t;

  // stage 1: classify and shift into FP8 precision
  function automatic prepared_t prepare(logic e5m2, logic [FP32_W-1:0] value);
    prepared_t               result;
    logic      [  EXP_W-1:0] exponent;
    logic                    fraction_zero;
    logic      [  EXP_W-1:0] min_normal;
    logic      [  EXP_W-1:0] top;
    logic      [  EXP_W-1:0] bottom;
    logic      [  EXP_W-1:0] depth;
    logic      [SHIFT_W-1:0] shift;
    logic      [ROUND_W-1:0] window;

    exponent = value[FP32_W-2-:EXP_W];
    fraction_zero = value[FP32_W-EXP_W-2:0] == '0;
    min_normal = e5m2 ? E5M2_MIN_NORMAL : E4M3_MIN_NORMAL;
    top = e5m2 ? E5M2_TOP : E4M3_TOP;
    bottom = e5m2 ? E5M2_BOTTOM : E4M3_BOTTOM;

    result = '0;
    result.sign = value[FP32_W-1];
    result.special = 1'b1;
    if (exponent == '1) begin
      if (e5m2) begin
        result.special_code = fraction_zero ? E5M2_INFINITY : E5M2_NAN;
      end else begin
        result.special_code = E4M3_NAN;
      end
    end else if (exponent > top) begin
      result.special_code = e5m2 ? E5M2_INFINITY : E4M3_MAX;
    end else if (exponent < bottom) begin
      result.special_code = '0;
    end else begin
      result.special = 1'b0;

      // The window is the hidden bit and the top three fraction bits, then guard and sticky.
      // E5M2 keeps one bit less, so its window starts one place further right.
      depth = (exponent < min_normal) ? min_normal - exponent : '0;
      shift = SHIFT_W'(depth) + SHIFT_W'(e5m2);
      window = {1'b1, value[22:20], value[19], value[18:0] != '0};
      for (int step = 0; step < KEPT_W + 1; step++) begin
        if (SHIFT_W'(step) < shift) begin
          window = {1'b0, window[ROUND_W-1:2], window[1] | window[0]};
        end
      end
      result.kept = window[ROUND_W-1:2];
      result.round_up = window[1] && (window[0] || window[2]);
      result.field_base = (depth == '0) ? FIELD_W'(exponent - min_normal) : '0;
    end
    return result;
  endfunction

  // stage 2: round, carry into the exponent field, clip overflow
  function automatic logic [FP8_W-1:0] finish(logic e5m2, prepared_t prepared);
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [FP8_W-2:0] code;
    if (e5m2) begin
      magnitude = (MAGNITUDE_W'(prepared.field_base) << 2) + MAGNITUDE_W'(prepared.kept) +
          MAGNITUDE_W'(prepared.round_up);
      code = (magnitude >= MAGNITUDE_W'(E5M2_INFINITY)) ? E5M2_INFINITY : magnitude[FP8_W-2:0];
    end else begin
      magnitude = (MAGNITUDE_W'(prepared.field_base) << 3) + MAGNITUDE_W'(prepared.kept) +
          MAGNITUDE_W'(prepared.round_up);
      code = (magnitude > MAGNITUDE_W'(E4M3_MAX)) ? E4M3_MAX : magnitude[FP8_W-2:0];
    end
    return {prepared.sign, prepared.special ? prepared.special_code : code};
  endfunction

  // stage 1 registers
  logic                         prep_valid_q1;
  prepared_t [       LANES-1:0] prep_lanes_q1;
  logic                         prep_e5m2_q1;
  logic                         prep_last_q1;
  tag_t                         prep_tag_q1;

  // stage 2, assembly
  line_t                        asm_line_q2;
  logic      [   QUARTER_W-1:0] asm_quarter_q2;
  logic      [   QUARTER_W-1:0] asm_filled_q2;
  logic                         asm_full_q2;
  tag_t                         asm_tag_q2;

  // stage 3, output
  logic                         out_valid_q3;
  line_t                        out_line_q3;
  keep_t                        out_keep_q3;
  tag_t                         out_tag_q3;

  logic                         in_fire;
  logic                         out_free;
  logic                         asm_move;
  logic                         prep_store;
  logic                         prep_closes;
  prepared_t [       LANES-1:0] prepared;
  logic      [QUARTER_BITS-1:0] finished;
  logic      [    QUARTERS-1:0] asm_quarters;
  keep_t                        asm_keep;
  line_t                        asm_mask;

  assign out_free = !out_valid_q3 || narrow_wr_ready;
  assign asm_move = asm_full_q2 && out_free;
  assign prep_store = prep_valid_q1 && (!asm_full_q2 || asm_move);
  assign prep_closes = prep_last_q1 || (asm_quarter_q2 == QUARTER_W'(QUARTERS - 1));
  assign wr_narrow_ready = !prep_valid_q1 || prep_store;
  assign in_fire = wr_narrow_valid && wr_narrow_ready;

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign prepared[lane] = prepare(
        wr_narrow_dtype == DT_FP8_E5M2, wr_narrow_line[lane*FP32_W+:FP32_W]
    );
    assign finished[lane*FP8_W+:FP8_W] = finish(prep_e5m2_q1, prep_lanes_q1[lane]);
  end

  // bytes of the filled quarters
  assign asm_quarters = QUARTERS'((2 << asm_filled_q2) - 1);

  for (genvar quarter = 0; quarter < QUARTERS; quarter++) begin : g_keep
    assign asm_keep[quarter*QUARTER_BYTES+:QUARTER_BYTES] = {QUARTER_BYTES{asm_quarters[quarter]}};
    assign asm_mask[quarter*QUARTER_BITS+:QUARTER_BITS]   = {QUARTER_BITS{asm_quarters[quarter]}};
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q1  <= 1'b0;
      asm_quarter_q2 <= '0;
      asm_full_q2    <= 1'b0;
      out_valid_q3   <= 1'b0;
    end else begin
      if (in_fire || prep_store) begin
        prep_valid_q1 <= in_fire;
      end
      if (prep_store) begin
        asm_quarter_q2 <= prep_closes ? '0 : asm_quarter_q2 + 1'b1;
      end
      if (prep_store || asm_move) begin
        asm_full_q2 <= prep_store && prep_closes;
      end
      if (out_free) begin
        out_valid_q3 <= asm_full_q2;
      end
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (in_fire) begin
      prep_lanes_q1 <= prepared;
      prep_e5m2_q1  <= wr_narrow_dtype == DT_FP8_E5M2;
      prep_last_q1  <= wr_narrow_last;
      prep_tag_q1   <= wr_narrow_tag;
    end
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      if (prep_store && asm_quarter_q2 == QUARTER_W'(quarter)) begin
        asm_line_q2[quarter*QUARTER_BITS+:QUARTER_BITS] <= finished;
      end
    end
    if (prep_store) begin
      asm_filled_q2 <= asm_quarter_q2;
      asm_tag_q2    <= prep_tag_q1;
    end
    if (asm_move) begin
      out_line_q3 <= asm_line_q2 & asm_mask;
      out_keep_q3 <= asm_keep;
      out_tag_q3  <= asm_tag_q2;
    end
  end

  assign narrow_wr_valid = out_valid_q3;
  assign narrow_wr_line  = out_line_q3;
  assign narrow_wr_keep  = out_keep_q3;
  assign narrow_wr_tag   = out_tag_q3;

endmodule
