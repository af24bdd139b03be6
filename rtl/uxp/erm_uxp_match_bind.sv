// Binds the match pipeline assertions
bind erm_uxp_match erm_uxp_match_chk u_match_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .op_m1            (op_m1),
    .rx_hdr_m1        (rx_hdr_m1),
    .post_m1          (post_m1),
    .slot_m1          (slot_m1),
    .killed_m1        (killed_m1),
    .slot_hit_m1      (slot_hit_m1),
    .set_recv_valid_m1(set_recv_valid_m1),
    .set_received_m1  (set_received_m1),
    .received_slot_m1 (received_slot_m1),
    .set_send_valid_m1(set_send_valid_m1),
    .send_slot_m1     (send_slot_m1),
    .pair_active      (pair_active),
    .kill_valid       (kill_valid),
    .kill_ctx         (kill_ctx)
);
