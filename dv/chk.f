-f rtl/alu/chk.f
-f rtl/comm/chk.f
-f rtl/cq/chk.f
-f rtl/regs/chk.f
-f rtl/scratch/chk.f
-f rtl/seq/chk.f
-f rtl/pkt/chk.f
-f rtl/sq/chk.f
-f rtl/uxp/chk.f
-f rtl/dma/chk.f
-f rtl/top/chk.f
