// The floating-point lane in each format the ALU builds it in
module erm_alu_fadd_lanes
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   in_valid,
    input logic   in_alt,
    input redop_e in_op,
    input logic   in_ftz,

    input  logic [63:0] in_left,
    input  logic [63:0] in_right,
    output logic [63:0] fp64_result,
    output logic [31:0] fp32_result,
    output logic [15:0] half_result
);

  erm_alu_fadd #(
      .EXP_W(11),
      .MAN_W(52)
  ) u_fp64 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_alt    (1'b0),
      .in_op     (in_op),
      .in_ftz    (in_ftz),
      .in_left   (in_left),
      .in_right  (in_right),
      .out_result(fp64_result)
  );

  erm_alu_fadd #(
      .EXP_W(8),
      .MAN_W(23)
  ) u_fp32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_alt    (1'b0),
      .in_op     (in_op),
      .in_ftz    (in_ftz),
      .in_left   (in_left[31:0]),
      .in_right  (in_right[31:0]),
      .out_result(fp32_result)
  );

  erm_alu_fadd #(
      .EXP_W    (5),
      .MAN_W    (10),
      .ALT_EXP_W(8),
      .ALT_MAN_W(7)
  ) u_half (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_alt    (in_alt),
      .in_op     (in_op),
      .in_ftz    (in_ftz),
      .in_left   (in_left[15:0]),
      .in_right  (in_right[15:0]),
      .out_result(half_result)
  );

endmodule
