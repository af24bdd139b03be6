rtl/seq/erm_coll_seq_chk.sv
rtl/seq/erm_seq_sched_chk.sv
rtl/seq/erm_seq_start_chk.sv
rtl/seq/erm_seq_work_chk.sv
rtl/seq/erm_seq_issue_chk.sv
rtl/seq/erm_seq_drop_count_chk.sv
rtl/seq/erm_seq_queue_chk.sv
rtl/seq/erm_seq_cpl_chk.sv
rtl/seq/erm_coll_seq_bind.sv
rtl/seq/erm_seq_ctx_chk.sv
rtl/seq/erm_seq_ctx_bind.sv
