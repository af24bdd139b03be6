// Flop FIFO whose head always sits in the first slot
//
// Entries move one slot toward the head on every pop and a push lands behind
// the last one, so the head leaves straight from flops with no read mux. It
// stands in for erm_fifo where the head drives a port of a unit.
module erm_shift_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  data_t             push_data,
    output logic              pop_valid,
    input  logic              pop_ready,
    output data_t             pop_data,
    output logic  [CNT_W-1:0] fill_count
);

  data_t             slot_q    [DEPTH];
  logic  [CNT_W-1:0] count_q;
  logic  [CNT_W-1:0] push_slot;
  logic              push_fire;
  logic              pop_fire;

  assign push_ready = (count_q != CNT_W'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign fill_count = count_q;
  assign pop_data   = slot_q[0];

  // a push in the cycle of a pop lands one slot nearer the head
  assign push_slot  = count_q - CNT_W'(pop_fire);

  // storage
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    data_t behind;

    if (slot + 1 < DEPTH) begin : g_behind
      assign behind = slot_q[slot+1];
    end else begin : g_last
      assign behind = slot_q[slot];
    end

    always_ff @(posedge clk) begin
      if (push_fire && (push_slot == CNT_W'(slot))) begin
        slot_q[slot] <= push_data;
      end else if (pop_fire) begin
        slot_q[slot] <= behind;
      end
    end
  end

  // fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
