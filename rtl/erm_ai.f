+define+ERM_BUILD_AI
rtl/pkg/erm_pkg.sv
rtl/common/erm_ram_1p.sv
rtl/common/erm_ram_1r1w.sv
rtl/common/erm_fifo.sv
rtl/common/erm_pipe_reg.sv
rtl/common/erm_rr_arb.sv
rtl/common/erm_rst_sync.sv
rtl/common/erm_lzc.sv
rtl/regs/erm_regs.sv
rtl/regs/erm_counters.sv
rtl/regs/erm_watchdog.sv
rtl/sq/erm_sq_fetch.sv
rtl/cq/erm_cq_writer.sv
rtl/comm/erm_comm_table.sv
rtl/seq/erm_coll_seq.sv
rtl/uxp/erm_uxp.sv
rtl/scratch/erm_combine.sv
rtl/scratch/erm_scratch.sv
rtl/alu/erm_alu_fadd.sv
rtl/alu/erm_alu_int.sv
rtl/alu/erm_alu.sv
rtl/dma/erm_dma.sv
rtl/pkt/erm_pkt_tx.sv
rtl/pkt/erm_pkt_rx.sv
rtl/top/erm_top.sv
