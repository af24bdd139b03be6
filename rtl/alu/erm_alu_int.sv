// One 128-bit integer lane of the reduction ALU, holding four 32-bit elements,
// two 64-bit elements, two INT32 pairs or one INT64 pair. The result is
// computed in the first stage, where two 64-bit slices give sums and compares
// that either stand alone per 32-bit word or chain into 64-bit values. It is
// then held for four more stages to line up with the floating-point lanes.
module erm_alu_int
  import erm_pkg::*;
#(
    localparam int unsigned LANE_W = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input dtype_e              in_dtype,
    input redop_e              in_op,
    input logic   [LANE_W-1:0] in_left,
    input logic   [LANE_W-1:0] in_right,

    output logic [LANE_W-1:0] out_result
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = LANE_W / WORD_W;
  localparam int unsigned SLICE_W = 2 * WORD_W;
  localparam int unsigned SLICES = LANE_W / SLICE_W;

  logic wide;
  logic signed_order;
  assign wide = (in_dtype == DT_INT64) || (in_dtype == DT_UINT64);
  assign signed_order = (in_dtype == DT_INT32) || (in_dtype == DT_INT64);

  // per-slice sums and compares
  logic [SLICES-1:0][SLICE_W-1:0] slice_sum;
  logic [WORDS-1:0] word_less;
  logic [WORDS-1:0] word_equal;
  logic [SLICES-1:0] slice_less;
  logic [SLICES-1:0] slice_equal;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [WORD_W-1:0] left_low;
    logic [WORD_W-1:0] left_high;
    logic [WORD_W-1:0] right_low;
    logic [WORD_W-1:0] right_high;
    logic [WORD_W:0] low_sum;
    logic low_less_unsigned;
    logic high_less_unsigned;
    logic low_less;
    logic high_less;

    assign {left_high, left_low} = in_left[slice*SLICE_W+:SLICE_W];
    assign {right_high, right_low} = in_right[slice*SLICE_W+:SLICE_W];

    // carry into the high word for 64-bit elements only
    assign low_sum = {1'b0, left_low} + {1'b0, right_low};
    assign slice_sum[slice] = {
      left_high + right_high + WORD_W'(wide && low_sum[WORD_W]), low_sum[WORD_W-1:0]
    };

    assign low_less_unsigned = (left_low < right_low);
    assign high_less_unsigned = (left_high < right_high);
    assign low_less = (signed_order && (left_low[WORD_W-1] != right_low[WORD_W-1])) ?
        left_low[WORD_W-1] : low_less_unsigned;
    assign high_less = (signed_order && (left_high[WORD_W-1] != right_high[WORD_W-1])) ?
        left_high[WORD_W-1] : high_less_unsigned;

    assign word_less[2*slice] = low_less;
    assign word_less[2*slice+1] = high_less;
    assign word_equal[2*slice] = (left_low == right_low);
    assign word_equal[2*slice+1] = (left_high == right_high);

    // A 64-bit value orders by its high word and then by its low word, which
    // is unsigned whatever the datatype.
    assign slice_less[slice] = high_less || (word_equal[2*slice+1] && low_less_unsigned);
    assign slice_equal[slice] = word_equal[2*slice+1] && word_equal[2*slice];
  end

  // logical relation of a pair of nonzero flags
  function automatic logic logical_relation(redop_e op, logic left_set, logic right_set);
    unique case (op)
      OP_LAND: logical_relation = left_set && right_set;
      OP_LOR:  logical_relation = left_set || right_set;
      default: logical_relation = left_set != right_set;
    endcase
  endfunction

  // pair choice, the smaller index on equal values
  function automatic logic right_pair_wins(logic pick_max, logic value_less, logic value_equal,
                                           logic index_less, logic index_equal);
    logic right_value_better;
    logic right_index_smaller;
    right_value_better  = pick_max ? value_less : !value_less && !value_equal;
    right_index_smaller = !index_less && !index_equal;
    return right_value_better || (value_equal && right_index_smaller);
  endfunction

  // element results
  logic [LANE_W-1:0] result;
  logic pick_max;
  assign pick_max = (in_op == OP_MAX) || (in_op == OP_MAXLOC);

  always_comb begin
    result = '0;
    unique case (in_op)
      OP_SUM:  result = slice_sum;
      OP_BAND: result = in_left & in_right;
      OP_BOR:  result = in_left | in_right;
      OP_BXOR: result = in_left ^ in_right;
      OP_MIN, OP_MAX: begin
        for (int word = 0; word < WORDS; word++) begin
          if (wide ? slice_less[word>>1] ^ pick_max : word_less[word] ^ pick_max) begin
            result[word*WORD_W+:WORD_W] = in_left[word*WORD_W+:WORD_W];
          end else begin
            result[word*WORD_W+:WORD_W] = in_right[word*WORD_W+:WORD_W];
          end
        end
      end
      OP_LAND, OP_LOR, OP_LXOR: begin
        for (int slice = 0; slice < SLICES; slice++) begin
          if (wide) begin
            result[slice*SLICE_W] = logical_relation(in_op, in_left[slice*SLICE_W+:SLICE_W] != '0,
                                                     in_right[slice*SLICE_W+:SLICE_W] != '0);
          end else begin
            for (int half = 0; half < 2; half++) begin
              result[(2*slice+half)*WORD_W] = logical_relation(
                in_op,
                in_left[(2*slice+half)*WORD_W+:WORD_W] != '0,
                in_right[(2*slice+half)*WORD_W+:WORD_W] != '0
              );
            end
          end
        end
      end
      OP_MINLOC, OP_MAXLOC: begin
        if (wide) begin
          // one INT64 pair, value in slice 0 and index in slice 1
          result = right_pair_wins(pick_max, slice_less[0], slice_equal[0], slice_less[1],
                                   slice_equal[1]) ? in_right : in_left;
        end else begin
          // INT32 pairs, value in the low word and index in the high word
          for (int slice = 0; slice < SLICES; slice++) begin
            result[slice*SLICE_W+:SLICE_W] = right_pair_wins(
              pick_max,
              word_less[2*slice],
              word_equal[2*slice],
              word_less[2*slice+1],
              word_equal[2*slice+1]
            ) ? in_right[slice*SLICE_W+:SLICE_W] : in_left[slice*SLICE_W+:SLICE_W];
          end
        end
      end
      default: result = '0;
    endcase
  end

  // delay to the common output stage
  localparam int unsigned HOLD_STAGES = ALU_STAGES - 1;

  logic [HOLD_STAGES-1:1] valid_q;
  logic [HOLD_STAGES:1][LANE_W-1:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HOLD_STAGES-2:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      result_q[1] <= result;
    end
    for (int stage = 2; stage <= HOLD_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
      end
    end
  end

  assign out_result = result_q[HOLD_STAGES];

endmodule
