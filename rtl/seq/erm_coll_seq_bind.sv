// Binds the collective sequencer assertions
bind erm_coll_seq erm_coll_seq_chk u_chk (.*);
bind erm_seq_sched erm_seq_sched_chk u_chk (.*);
bind erm_seq_start erm_seq_start_chk u_chk (.*);
bind erm_seq_work erm_seq_work_chk u_chk (.*);
bind erm_seq_issue erm_seq_issue_chk u_chk (.*);
bind erm_seq_queue erm_seq_queue_chk u_chk (.*);
bind erm_seq_drop_count erm_seq_drop_count_chk u_chk (.*);
bind erm_seq_cpl erm_seq_cpl_chk u_chk (.*);
