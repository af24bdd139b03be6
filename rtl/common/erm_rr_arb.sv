// Round-robin arbiter: the grant rotates past the winner when the grant is taken
module erm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             gnt_accept,
    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx,
    output logic             gnt_valid
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;

  assign req_masked = req & mask_q;

  // lowest set bit, masked first
  assign gnt_masked = req_masked & ~(req_masked - 1'b1);
  assign gnt_unmasked = req & ~(req - 1'b1);
  assign gnt = (req_masked != '0) ? gnt_masked : gnt_unmasked;
  assign gnt_valid = (req != '0);

  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = IDX_W'(i);
      end
    end
  end

  // mask keeps every requester above the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (gnt_valid && gnt_accept) begin
      mask_q <= ~((gnt << 1) - 1'b1);
    end
  end

endmodule
