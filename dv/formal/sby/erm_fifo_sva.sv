// Simulation assertions for erm_fifo, the same properties as its proof
module erm_fifo_sva #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [CNT_W-1:0] fill_count
);

  typedef logic [WIDTH-1:0] data_t;

  logic push_fire;
  logic pop_fire;
  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // reference ring, one spare slot
  localparam int unsigned SLOTS = DEPTH + 1;
  data_t model_q[SLOTS];
  int unsigned head_q;
  int unsigned count_q;
  data_t model_head;
  assign model_head = model_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= 0;
      count_q <= 0;
    end else begin
      if (push_fire) begin
        model_q[(head_q+count_q)%SLOTS] <= push_data;
      end
      if (pop_fire) begin
        head_q <= (head_q + 1) % SLOTS;
      end
      count_q <= count_q + int'(push_fire) - int'(pop_fire);
    end
  end

  // bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count == CNT_W'(DEPTH) |-> !push_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count == 0 |-> !pop_valid);

  // The bound is constant when DEPTH + 1 is a power of two, and still worth stating.
  // verilator lint_off CMPCONST
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= CNT_W'(DEPTH));
  // verilator lint_on CMPCONST

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (fill_count < CNT_W'(DEPTH)));

  a_valid_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (fill_count != 0));

  // count and order
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fill_count == $past(
      fill_count
  ) + $past(
      push_fire
  ) - $past(
      pop_fire
  ));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_data == model_head);

  // reachability
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_count == CNT_W'(DEPTH) && pop_fire);

  c_both :
  cover property (@(posedge clk) disable iff (!rst_n) push_fire && pop_fire);

endmodule
