// Simulation assertions for erm_rr_arb, the same properties as its proof
module erm_rr_arb_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             gnt_accept,
    input logic [    N-1:0] gnt,
    input logic [IDX_W-1:0] gnt_idx,
    input logic             gnt_valid
);

  // grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_grant_when_request :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (gnt != '0));

  a_valid_any_request :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (req != '0));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt[gnt_idx]);

  // every input waits for at most N-1 grants taken by others
  for (genvar i = 0; i < N; i++) begin : g_input
    int unsigned passed_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= 0;
      end else if (!req[i] || (gnt[i] && gnt_accept)) begin
        passed_q <= 0;
      end else if (gnt_valid && gnt_accept) begin
        passed_q <= passed_q + 1;
      end
    end

    a_fair_grants :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q < N);

    // N cycles in a row of waiting while grants are taken never happen
    logic waiting;
    assign waiting = req[i] && !gnt[i] && gnt_accept;

    a_fair_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) waiting [* N - 1] |=> !waiting);

    c_wait :
    cover property (@(posedge clk) disable iff (!rst_n) passed_q == N - 1 && gnt[i]);
  end

endmodule
