// Weighted round-robin arbiter.
//
// Each requester gets a credit of grants per round, loaded from its weight (0
// counts as 1), and requesters with credit left are served in round-robin
// order, each for its whole credit in a row. A requester in hold keeps the
// round open while it cannot be granted, so a short pause does not cost it its
// share. The round ends and every credit is reloaded once no requester that
// requests or holds has credit left, and a refund gives back the credit of a
// grant that was not used.
module erm_wrr_arb #(
    parameter  int unsigned N        = 16,
    parameter  int unsigned WEIGHT_W = 8,
    localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0]               req,
    input logic [N-1:0]               hold,
    input logic [N-1:0][WEIGHT_W-1:0] weight,

    input logic             gnt_accept,
    input logic             refund_valid,
    input logic [IDX_W-1:0] refund_idx,

    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx,
    output logic             gnt_valid
);

  typedef logic [WEIGHT_W-1:0] credit_t;

  credit_t [N-1:0] credit_q;
  logic [N-1:0] has_credit;
  logic [N-1:0] eligible;
  logic round_end;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      has_credit[i] = (credit_q[i] != '0);
    end
  end

  assign eligible  = req & has_credit;
  assign round_end = (((req | hold) & has_credit) == '0) && (req != '0);

  // The pointer stays on a requester until its last credit is granted, so an
  // offer that is deferred and refunded before then keeps the turn. A refund of
  // the last credit does not bring the pointer back.
  logic [IDX_W-1:0] ptr_q;
  logic [N-1:0] at_or_above;
  logic [N-1:0] eligible_above;
  logic [N-1:0] pick;

  assign at_or_above = ~((N'(1) << ptr_q) - 1'b1);
  assign eligible_above = eligible & at_or_above;
  assign pick = (eligible_above != '0) ? eligible_above : eligible;
  assign gnt = pick & ~(pick - 1'b1);
  assign gnt_valid = (eligible != '0);

  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (gnt_accept && gnt_valid) begin
      if (credit_q[gnt_idx] == credit_t'(1)) begin
        ptr_q <= (gnt_idx == IDX_W'(N - 1)) ? '0 : gnt_idx + 1'b1;
      end else begin
        ptr_q <= gnt_idx;
      end
    end
  end

  // credits, reloaded one cycle after the round ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        credit_t full;
        full = (weight[i] == '0) ? credit_t'(1) : weight[i];
        if (round_end) begin
          credit_q[i] <= full;
        end else begin
          credit_t next;
          next = credit_q[i];
          if (gnt_accept && gnt_valid && gnt[i]) begin
            next = next - 1'b1;
          end
          if (refund_valid && (refund_idx == IDX_W'(i)) && (next < full)) begin
            next = next + 1'b1;
          end
          credit_q[i] <= next;
        end
      end
    end
  end

endmodule
