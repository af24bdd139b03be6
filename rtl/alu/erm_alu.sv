// Reduction ALU: combines two 1,024-bit lines element by element with a fixed
// latency of ALU_STAGES cycles and takes a new line every cycle. There is one
// array of lane units per element width (FP64, FP32, FP16 and BF16 together,
// 128-bit integer), and only the array that matches the line's datatype is
// enabled. The last stage registers that array's result, or zero for a
// datatype and operation the build does not have.
module erm_alu
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         cmb_alu_valid,
    input erm_alu_ctl_t cmb_alu_ctl,
    input line_t        cmb_alu_left,
    input line_t        cmb_alu_right,
    input erm_alu_tag_t cmb_alu_tag,

    output logic         alu_cmb_valid,
    output line_t        alu_cmb_result,
    output erm_alu_tag_t alu_cmb_tag
);

  localparam int unsigned UNIT_STAGES = ALU_STAGES - 1;
  localparam int unsigned FP64_LANES = DATA_W / 64;
  localparam int unsigned FP32_LANES = DATA_W / 32;
  localparam int unsigned HALF_LANES = DATA_W / 16;
  localparam int unsigned INT_LANES = DATA_W / 128;

  typedef enum logic [2:0] {
    SOURCE_ZERO = 3'd0,
    SOURCE_FP64 = 3'd1,
    SOURCE_FP32 = 3'd2,
    SOURCE_HALF = 3'd3,
    SOURCE_INT  = 3'd4
  } source_e;

  // lane array for this line
  source_e source;
  always_comb begin
    source = SOURCE_ZERO;
    if (build_supports(cmb_alu_ctl.dtype, cmb_alu_ctl.op)) begin
      unique case (cmb_alu_ctl.dtype)
        DT_FP64: source = SOURCE_FP64;
        DT_FP32: source = SOURCE_FP32;
        DT_FP16, DT_BF16: source = SOURCE_HALF;
        default: source = SOURCE_INT;
      endcase
    end
  end

  // lane arrays
  line_t fp64_result;
  line_t fp32_result;
  line_t half_result;
  line_t int_result;

  for (genvar lane = 0; lane < FP32_LANES; lane++) begin : g_fp32
    erm_alu_fadd #(
        .EXP_W(8),
        .MAN_W(23)
    ) u_fadd (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (cmb_alu_valid && (source == SOURCE_FP32)),
        .in_alt    (1'b0),
        .in_op     (cmb_alu_ctl.op),
        .in_ftz    (cmb_alu_ctl.ftz),
        .in_left   (cmb_alu_left[lane*32+:32]),
        .in_right  (cmb_alu_right[lane*32+:32]),
        .out_result(fp32_result[lane*32+:32])
    );
  end

  if (ERM_BUILD == ERM_BUILD_HPC) begin : g_hpc
    for (genvar lane = 0; lane < FP64_LANES; lane++) begin : g_fp64
      erm_alu_fadd #(
          .EXP_W(11),
          .MAN_W(52)
      ) u_fadd (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (cmb_alu_valid && (source == SOURCE_FP64)),
          .in_alt    (1'b0),
          .in_op     (cmb_alu_ctl.op),
          .in_ftz    (cmb_alu_ctl.ftz),
          .in_left   (cmb_alu_left[lane*64+:64]),
          .in_right  (cmb_alu_right[lane*64+:64]),
          .out_result(fp64_result[lane*64+:64])
      );
    end

    for (genvar lane = 0; lane < INT_LANES; lane++) begin : g_int
      erm_alu_int u_int (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (cmb_alu_valid && (source == SOURCE_INT)),
          .in_dtype  (cmb_alu_ctl.dtype),
          .in_op     (cmb_alu_ctl.op),
          .in_left   (cmb_alu_left[lane*128+:128]),
          .in_right  (cmb_alu_right[lane*128+:128]),
          .out_result(int_result[lane*128+:128])
      );
    end

    assign half_result = '0;
  end else begin : g_ai
    for (genvar lane = 0; lane < HALF_LANES; lane++) begin : g_half
      erm_alu_fadd #(
          .EXP_W    (5),
          .MAN_W    (10),
          .ALT_EXP_W(8),
          .ALT_MAN_W(7)
      ) u_fadd (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (cmb_alu_valid && (source == SOURCE_HALF)),
          .in_alt    (cmb_alu_ctl.dtype == DT_BF16),
          .in_op     (cmb_alu_ctl.op),
          .in_ftz    (cmb_alu_ctl.ftz),
          .in_left   (cmb_alu_left[lane*16+:16]),
          .in_right  (cmb_alu_right[lane*16+:16]),
          .out_result(half_result[lane*16+:16])
      );
    end

    assign fp64_result = '0;
    assign int_result  = '0;
  end

  // line control and tag
  logic [ALU_STAGES:1] valid_q;
  source_e [UNIT_STAGES:1] source_q;
  erm_alu_tag_t [ALU_STAGES:1] tag_q;
  line_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ALU_STAGES-1:1], cmb_alu_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cmb_alu_valid) begin
      source_q[1] <= source;
      tag_q[1] <= cmb_alu_tag;
    end
    for (int stage = 2; stage <= ALU_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
    for (int stage = 2; stage <= UNIT_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        source_q[stage] <= source_q[stage-1];
      end
    end
  end

  // result select
  line_t result;
  always_comb begin
    case (source_q[UNIT_STAGES])
      SOURCE_FP64: result = fp64_result;
      SOURCE_FP32: result = fp32_result;
      SOURCE_HALF: result = half_result;
      SOURCE_INT:  result = int_result;
      default:     result = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_q[UNIT_STAGES]) begin
      result_q <= result;
    end
  end

  assign alu_cmb_valid  = valid_q[ALU_STAGES];
  assign alu_cmb_result = result_q;
  assign alu_cmb_tag    = tag_q[ALU_STAGES];

endmodule
