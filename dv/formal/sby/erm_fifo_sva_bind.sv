// Binding of the FIFO simulation assertions
bind erm_fifo erm_fifo_sva #(
    .WIDTH($bits(data_t)),
    .DEPTH(DEPTH)
) u_fifo_sva (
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
