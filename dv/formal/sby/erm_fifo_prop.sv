// Proof harness for erm_fifo: bounds, fill count and order
module erm_fifo_prop #(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push_valid,
    input logic [7:0] push_data,
    input logic       pop_ready,
    input logic       pick
);

  typedef logic [7:0] data_t;

  logic              push_ready;
  logic              pop_valid;
  data_t             pop_data;
  logic  [CNT_W-1:0] fill_count;

  erm_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(fill_count)
  );

  logic push_fire;
  logic pop_fire;
  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // entries pushed minus entries popped
  logic [CNT_W-1:0] expected_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count_q <= '0;
    end else if (push_fire != pop_fire) begin
      expected_count_q <= push_fire ? expected_count_q + 1'b1 : expected_count_q - 1'b1;
    end
  end

  // One entry, chosen by the free input pick, is followed through the FIFO
  // with the number of entries ahead of it. It must leave with its own data
  // when that number reaches zero, which covers order, loss and duplication.
  logic              tracking_q;
  data_t             tracked_data_q;
  logic  [CNT_W-1:0] ahead_q;
  logic              tracked_pop;
  assign tracked_pop = tracking_q && pop_fire && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (tracking_q) begin
      if (pop_fire) begin
        tracking_q <= (ahead_q != '0);
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (push_fire && pick) begin
      tracking_q <= 1'b1;
      ahead_q    <= fill_count - CNT_W'(pop_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking_q && push_fire && pick) begin
      tracked_data_q <= push_data;
    end
  end

  // bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_ready && fill_count == CNT_W'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_valid && fill_count == '0));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= CNT_W'(DEPTH));

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (fill_count < CNT_W'(DEPTH)));

  a_valid_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (fill_count != '0));

  // count and order
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count == expected_count_q);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_q || ahead_q < fill_count);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !tracked_pop || pop_data == tracked_data_q);

  // reachability
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_count == CNT_W'(DEPTH) && pop_fire);

  c_both :
  cover property (@(posedge clk) disable iff (!rst_n) push_fire && pop_fire);

  c_tracked :
  cover property (@(posedge clk) disable iff (!rst_n) tracked_pop && ahead_q == '0 && fill_count > 1);

endmodule
