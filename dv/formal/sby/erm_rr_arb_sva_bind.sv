// Binding of the round-robin arbiter simulation assertions
bind erm_rr_arb erm_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .gnt_accept(gnt_accept),
    .gnt       (gnt),
    .gnt_idx   (gnt_idx),
    .gnt_valid (gnt_valid)
);
