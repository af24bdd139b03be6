rtl/pkg/erm_pkg.sv
rtl/dma/erm_dma_pkg.sv
rtl/seq/erm_seq_pkg.sv
rtl/common/erm_fifo.sv
rtl/common/erm_shift_fifo.sv
rtl/common/erm_lzc.sv
rtl/common/erm_pipe_reg.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_rr_arb.sv
rtl/common/erm_rst_sync.sv
rtl/common/erm_wrr_arb.sv
rtl/regs/erm_counters.sv
rtl/regs/erm_counters_cache.sv
rtl/regs/erm_regs.sv
rtl/regs/erm_regs_queues.sv
rtl/regs/erm_watchdog.sv
rtl/sq/erm_sq_fetch.sv
rtl/sq/erm_sq_stage.sv
rtl/cq/erm_cq_moderation.sv
rtl/cq/erm_cq_writer.sv
rtl/comm/erm_comm_banks.sv
rtl/comm/erm_comm_drain.sv
rtl/comm/erm_comm_pool_users.sv
rtl/comm/erm_comm_state.sv
rtl/comm/erm_comm_table.sv
rtl/seq/erm_coll_seq.sv
rtl/seq/erm_seq_abort.sv
rtl/seq/erm_seq_admit.sv
rtl/seq/erm_seq_cpl.sv
rtl/seq/erm_seq_ctx.sv
rtl/seq/erm_seq_early.sv
rtl/seq/erm_seq_issue.sv
rtl/seq/erm_seq_queue.sv
rtl/seq/erm_seq_sched.sv
rtl/seq/erm_seq_start.sv
rtl/seq/erm_seq_drop_count.sv
rtl/seq/erm_seq_work.sv
rtl/dma/erm_dma.sv
rtl/dma/erm_dma_busy.sv
rtl/dma/erm_dma_cq.sv
rtl/dma/erm_dma_err.sv
rtl/dma/erm_dma_fetch_path.sv
rtl/dma/erm_dma_find_first.sv
rtl/dma/erm_dma_hostwr.sv
rtl/dma/erm_dma_line_fifo.sv
rtl/dma/erm_dma_load_path.sv
rtl/dma/erm_dma_rd_issue.sv
rtl/dma/erm_dma_rd_req.sv
rtl/dma/erm_dma_hold_queue.sv
rtl/dma/erm_dma_rd_resp.sv
rtl/dma/erm_dma_realign.sv
rtl/dma/erm_dma_retire.sv
rtl/dma/erm_dma_rob.sv
rtl/dma/erm_dma_rob_rd.sv
rtl/dma/erm_dma_rotate.sv
rtl/dma/erm_dma_tx_path.sv
rtl/dma/erm_dma_wb.sv
rtl/dma/erm_dma_wr.sv
rtl/scratch/erm_combine.sv
rtl/scratch/erm_combine_operand.sv
rtl/scratch/erm_scratch.sv
rtl/scratch/erm_scratch_banks.sv
rtl/scratch/erm_scratch_freelist.sv
rtl/scratch/erm_scratch_xlate.sv
rtl/uxp/erm_uxp.sv
rtl/uxp/erm_uxp_match.sv
rtl/uxp/erm_uxp_pairs.sv
rtl/uxp/erm_uxp_pool.sv
rtl/uxp/erm_uxp_replay.sv
rtl/uxp/erm_uxp_retry.sv
rtl/uxp/erm_uxp_release.sv
rtl/uxp/erm_uxp_steer.sv
rtl/alu/erm_alu.sv
rtl/alu/erm_alu_fadd.sv
rtl/alu/erm_alu_int.sv
rtl/pkt/erm_pkt_rx.sv
rtl/pkt/erm_pkt_rx_parse.sv
rtl/pkt/erm_pkt_tx.sv
rtl/pkt/erm_pkt_tx_arb.sv
rtl/pkt/erm_pkt_tx_sendq.sv
rtl/top/erm_top.sv
