// Hold queue assertions: no push when full, a head whenever the queue holds a line, and lines
// leave in the order they came, checked against a plain array
module erm_dma_hold_queue_chk #(
    parameter  int unsigned TAG_W  = 8,
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic              push_ready,
    input logic [ TAG_W-1:0] push_tag,
    input logic [DATA_W-1:0] push_data,
    input logic              pop_valid,
    input logic              pop_ready,
    input logic [ TAG_W-1:0] pop_tag,
    input logic [DATA_W-1:0] pop_data,
    input logic [ CNT_W-1:0] fill_count,
    input logic [       1:0] stage_count_q,
    input logic              inflight_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // reference queue
  logic [ TAG_W-1:0] model_tag_q   [DEPTH];
  logic [DATA_W-1:0] model_data_q  [DEPTH];
  logic [ PTR_W-1:0] model_wr_q;
  logic [ PTR_W-1:0] model_rd_q;
  logic [ CNT_W-1:0] model_count_q;
  logic              push_fire;
  logic              pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q    <= '0;
      model_rd_q    <= '0;
      model_count_q <= '0;
    end else begin
      if (push_fire) begin
        model_tag_q[model_wr_q] <= push_tag;
        model_data_q[model_wr_q] <= push_data;
        model_wr_q <= (model_wr_q == PTR_W'(DEPTH - 1)) ? '0 : model_wr_q + 1'b1;
      end
      if (pop_fire) begin
        model_rd_q <= (model_rd_q == PTR_W'(DEPTH - 1)) ? '0 : model_rd_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        model_count_q <= push_fire ? model_count_q + 1'b1 : model_count_q - 1'b1;
      end
    end
  end

  // The read response path holds R before the queue can fill, so a push never waits.
  a_no_overflow :
  assert property (push_valid |-> push_ready);

  // the head is staged or read in the cycle before
  a_no_underflow :
  assert property (pop_valid |-> stage_count_q != '0 || inflight_q);

  a_count :
  assert property (fill_count == model_count_q);

  // order
  a_head_tag :
  assert property (pop_valid |-> pop_tag === model_tag_q[model_rd_q]);

  a_head_data :
  assert property (pop_valid |-> pop_data === model_data_q[model_rd_q]);

  // output stage
  a_stage_bound :
  assert property (32'(stage_count_q) + 32'(inflight_q) <= 2);

  a_stage_within_count :
  assert property (32'(stage_count_q) + 32'(inflight_q) <= 32'(fill_count));

endmodule
