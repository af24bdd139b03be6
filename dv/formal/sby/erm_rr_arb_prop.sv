// Proof harness for erm_rr_arb: one-hot grant to a requester, bounded wait
module erm_rr_arb_prop #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             gnt_accept,
    input logic [IDX_W-1:0] watched_in
);

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  erm_rr_arb #(
      .N(N)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .gnt_accept(gnt_accept),
      .gnt       (gnt),
      .gnt_idx   (gnt_idx),
      .gnt_valid (gnt_valid)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

`ifdef ACCEPT_ALWAYS
  always_comb assume (gnt_accept);
`endif

  // The watched input is picked once, by the free value at the first cycle.
  logic [IDX_W-1:0] watched_q;
  always_ff @(posedge clk) begin
    if (first_q) begin
      watched_q <= watched_in;
    end
  end
  always_comb assume (32'(watched_q) < N || first_q);

  logic watched_req;
  logic watched_gnt;
  assign watched_req = req[watched_q];
  assign watched_gnt = gnt[watched_q];

  // grants taken by other inputs, and cycles gone by, while the watched input waits
  logic [WAIT_W-1:0] passed_q;
  logic [WAIT_W-1:0] cycles_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
      cycles_q <= '0;
    end else if (!watched_req || (watched_gnt && gnt_accept)) begin
      passed_q <= '0;
      cycles_q <= '0;
    end else begin
      if (gnt_valid && gnt_accept && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
      if (cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & (gnt - 1'b1)) == '0);

  a_grant_when_request :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (gnt != '0));

  a_valid_any_request :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (req != '0));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) !gnt_valid || gnt[gnt_idx]);

  // at most N-1 other grants are taken before a waiting input wins
  a_fair_grants :
  assert property (@(posedge clk) disable iff (!rst_n) passed_q < WAIT_W'(N));

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) passed_q == WAIT_W'(N - 1) && watched_gnt);

`ifdef ACCEPT_ALWAYS
  // with every grant taken, a waiting input wins within N cycles
  a_fair_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_q < WAIT_W'(N));
`endif

endmodule
