// Widening unit assertions: stream handshakes, and every source line gives its
// quarters 0 to its last quarter in order with its own tag
module erm_fp8_widen_chk
  import erm_pkg::*;
#(
    parameter  int unsigned TAG_W     = 8,
    localparam int unsigned QUARTER_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                   rd_widen_valid,
    input logic                   rd_widen_ready,
    input line_t                  rd_widen_line,
    input dtype_e                 rd_widen_dtype,
    input logic   [QUARTER_W-1:0] rd_widen_last_quarter,
    input logic   [    TAG_W-1:0] rd_widen_tag,

    input logic                  widen_rd_valid,
    input logic                  widen_rd_ready,
    input line_t                 widen_rd_line,
    input logic  [QUARTER_W-1:0] widen_rd_quarter,
    input logic                  widen_rd_last,
    input logic  [    TAG_W-1:0] widen_rd_tag,
    input logic                  widen_rd_empty
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // source lines accepted and not yet fully sent
  logic [QUARTER_W-1:0] model_last_q    [DEPTH];
  logic [    TAG_W-1:0] model_tag_q     [DEPTH];
  logic [    PTR_W-1:0] model_wr_q;
  logic [    PTR_W-1:0] model_rd_q;
  logic [  COUNT_W-1:0] model_count_q;
  logic [QUARTER_W-1:0] model_quarter_q;
  logic                 in_fire;
  logic                 out_fire;
  logic                 out_done;

  assign in_fire  = rd_widen_valid && rd_widen_ready;
  assign out_fire = widen_rd_valid && widen_rd_ready;
  assign out_done = out_fire && widen_rd_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q      <= '0;
      model_rd_q      <= '0;
      model_count_q   <= '0;
      model_quarter_q <= '0;
    end else begin
      if (in_fire) begin
        model_last_q[model_wr_q] <= rd_widen_last_quarter;
        model_tag_q[model_wr_q]  <= rd_widen_tag;
        model_wr_q               <= model_wr_q + 1'b1;
      end
      if (out_fire) begin
        model_quarter_q <= out_done ? '0 : model_quarter_q + 1'b1;
      end
      if (out_done) begin
        model_rd_q <= model_rd_q + 1'b1;
      end
      if (in_fire != out_done) begin
        model_count_q <= in_fire ? model_count_q + 1'b1 : model_count_q - 1'b1;
      end
    end
  end

  // handshakes
  a_control_known :
  assert property (!$isunknown({rd_widen_ready, widen_rd_valid}));

  a_in_format :
  assert property (rd_widen_valid |-> rd_widen_dtype inside {DT_FP8_E4M3, DT_FP8_E5M2});

  a_in_hold :
  assert property (rd_widen_valid && !rd_widen_ready |=> rd_widen_valid && $stable(
      {rd_widen_line, rd_widen_dtype, rd_widen_last_quarter, rd_widen_tag}
  ));

  a_out_hold :
  assert property (widen_rd_valid && !widen_rd_ready |=> widen_rd_valid && $stable(
      {widen_rd_line, widen_rd_quarter, widen_rd_last, widen_rd_tag}
  ));

  // The unit holds one source line and one output line, so at most two are open.
  a_two_lines :
  assert property (model_count_q <= COUNT_W'(2));

  a_empty :
  assert property (widen_rd_empty == (model_count_q == '0));

  // order of the quarters
  a_out_expected :
  assert property (widen_rd_valid |-> model_count_q != '0);

  a_out_quarter :
  assert property (widen_rd_valid |-> widen_rd_quarter == model_quarter_q);

  a_out_last :
  assert property (widen_rd_valid |->
      widen_rd_last == (widen_rd_quarter == model_last_q[model_rd_q]));

  a_out_tag :
  assert property (widen_rd_valid |-> widen_rd_tag == model_tag_q[model_rd_q]);

  // one FP32 line per cycle while the output is taken
  c_back_to_back :
  cover property (out_fire ##1 out_fire ##1 out_fire ##1 out_fire ##1 out_fire);

endmodule
