-f rtl/wg_rtl.f
+incdir+rtl
dv/top/wg_axil_if.sv
dv/top/wg_axil_host_pkg.sv
dv/unit/cex_rearm/tb_cex_rearm.sv
