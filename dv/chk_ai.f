-f dv/chk.f
-f rtl/dma/chk_ai.f
