// Binds the communicator table assertions
bind erm_comm_table erm_comm_table_chk u_chk (
    .*,
    .users_write    (u_state.state_write),
    .users_up       (u_state.user_up),
    .users_down     (u_state.user_down),
    .active_before  (u_state.base_state.active_users),
    .other_before   (u_state.base_state.other_users),
    .future_before  (u_state.base_state.future_users),
    .active_after   (u_state.new_state.active_users),
    .other_after    (u_state.new_state.other_users),
    .future_after   (u_state.new_state.future_users),
    .pool_user_valid(u_state.u_pool_users.user_valid),
    .pool_user_inc  (u_state.u_pool_users.user_inc),
    .pool_user_slots(u_state.u_pool_users.valid_q),
    .pool_user_match(u_state.u_pool_users.remove_match),
    .update_valid   (u_state.s1_valid_q),
    .update_comm    (u_state.s1_op_q.comm),
    .update_timing  (u_state.base_state.drain_timing),
    .pending_before (u_state.base_state.drain_pending),
    .pending_after  (u_state.new_state.drain_pending),
    .drain_quiet    (regs_all_ctl.drain_quiet)
);
