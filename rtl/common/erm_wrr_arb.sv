// Weighted round-robin arbiter for offers whose result comes back later.
//
// Each requester gets a credit of grants per round, loaded from its weight (0
// counts as 1), and requesters with credit left are served in round-robin
// order, each for its whole credit in a row. A grant is charged when it is
// made and given back when its result is a refund. The turn moves only when a
// result says the grant was used, so offers that come back refused leave no
// trace. When nobody that requests has credit and no offer is out, one
// requester gets a trial grant without credit, and only if that one is used
// does a new round start, with the trial charged to it.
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

    input logic gnt_accept,

    // result of a requester's one outstanding grant: used, refused or dropped
    input logic             result_valid,
    input logic [IDX_W-1:0] result_idx,
    input logic             result_taken,
    input logic             result_refund,

    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx,
    output logic             gnt_valid
);

  typedef logic [WEIGHT_W-1:0] credit_t;

  credit_t [N-1:0] credit_q;
  credit_t [N-1:0] full;
  logic [N-1:0] has_credit;
  logic [N-1:0] eligible;
  logic trial_open;
  logic [N-1:0] candidate;
  logic trial_q;
  logic [IDX_W-1:0] trial_idx_q;
  logic trial_result;
  logic new_round;
  credit_t credit_left;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      has_credit[i] = (credit_q[i] != '0);
      full[i] = (weight[i] == '0) ? credit_t'(1) : weight[i];
    end
  end

  assign eligible   = req & has_credit;
  assign trial_open = (eligible == '0) && (hold == '0) && !trial_q;
  assign candidate  = (eligible != '0) ? eligible : (trial_open ? req : '0);

  // round-robin pick from the turn
  logic [IDX_W-1:0] ptr_q;
  logic [N-1:0] at_or_above;
  logic [N-1:0] candidate_above;
  logic [N-1:0] pick;

  assign at_or_above = ~((N'(1) << ptr_q) - 1'b1);
  assign candidate_above = candidate & at_or_above;
  assign pick = (candidate_above != '0) ? candidate_above : candidate;
  assign gnt = pick & ~(pick - 1'b1);
  assign gnt_valid = (candidate != '0);

  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = IDX_W'(i);
      end
    end
  end

  assign trial_result = result_valid && trial_q && (result_idx == trial_idx_q);
  assign new_round = trial_result && result_taken;

  // trial grant outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trial_q     <= 1'b0;
      trial_idx_q <= '0;
    end else if (gnt_accept && gnt_valid && (eligible == '0)) begin
      trial_q     <= 1'b1;
      trial_idx_q <= gnt_idx;
    end else if (trial_result) begin
      trial_q <= 1'b0;
    end
  end

  // The turn stays on a requester until a used grant takes its last credit.
  assign credit_left = new_round ? (full[result_idx] - 1'b1) : credit_q[result_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (result_valid && result_taken) begin
      if (credit_left == '0) begin
        ptr_q <= (result_idx == IDX_W'(N - 1)) ? '0 : result_idx + 1'b1;
      end else begin
        ptr_q <= result_idx;
      end
    end
  end

  // credits: charged at the grant, back on a refund, reloaded by a used trial
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (new_round) begin
          credit_q[i] <= (result_idx == IDX_W'(i)) ? full[i] - 1'b1 : full[i];
        end else begin
          credit_t next;
          next = credit_q[i];
          if (gnt_accept && gnt_valid && gnt[i] && (eligible != '0)) begin
            next = next - 1'b1;
          end
          if (result_valid && result_refund && (result_idx == IDX_W'(i)) && !trial_result &&
              (next < full[i])) begin
            next = next + 1'b1;
          end
          credit_q[i] <= next;
        end
      end
    end
  end

endmodule
