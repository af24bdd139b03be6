// Next value of a busy count that moves by up to three either way in a cycle. Every result
// is summed from the count alone and the late event bits only pick one, so no adder follows
// the events.
module erm_dma_busy_step #(
    parameter int unsigned COUNT_W = 8
) (
    input  logic [COUNT_W-1:0] count,
    input  logic [        1:0] up,
    input  logic [        1:0] down,
    output logic [COUNT_W-1:0] next
);

  localparam int unsigned STEPS = 7;
  localparam int unsigned MID = 3;

  logic [COUNT_W-1:0] sums [STEPS];
  logic [        2:0] pick;

  for (genvar k = 0; k < STEPS; k++) begin : g_sum
    assign sums[k] = count + COUNT_W'(k) - COUNT_W'(MID);
  end

  assign pick = 3'(MID) + 3'(up) - 3'(down);

  always_comb begin
    next = count;
    for (int unsigned k = 0; k < STEPS; k++) begin
      if (pick == 3'(k)) begin
        next = sums[k];
      end
    end
  end

endmodule
