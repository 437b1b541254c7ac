-f rtl/wg_rtl.f
+incdir+rtl
dv/unit/cex_rearm/tb_cex_rearm.sv
