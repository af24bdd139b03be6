rtl/pkg/erm_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_shift_fifo.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_rr_arb.sv
rtl/comm/erm_comm_banks.sv
rtl/comm/erm_comm_drain.sv
rtl/comm/erm_comm_pool_users.sv
rtl/comm/erm_comm_state.sv
rtl/comm/erm_comm_table.sv
rtl/seq/erm_seq_pkg.sv
rtl/seq/erm_seq_queue.sv
rtl/seq/erm_seq_early.sv
rtl/seq/erm_seq_admit.sv
rtl/seq/erm_seq_ctx.sv
rtl/seq/erm_seq_abort.sv
rtl/seq/erm_seq_sched.sv
rtl/seq/erm_seq_start.sv
rtl/seq/erm_seq_drop_count.sv
rtl/seq/erm_seq_work.sv
rtl/seq/erm_seq_issue.sv
rtl/seq/erm_seq_cpl.sv
rtl/seq/erm_coll_seq.sv
-f rtl/comm/chk.f
-f rtl/seq/chk.f
dv/unit/seq/tb_seq.sv
