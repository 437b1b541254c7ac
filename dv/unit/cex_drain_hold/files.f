-f rtl/wg_rtl.f
+incdir+rtl
dv/unit/cex_drain_hold/tb_cex_drain_hold.sv
