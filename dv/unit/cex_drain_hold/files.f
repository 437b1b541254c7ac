-f rtl/wg_rtl.f
+incdir+rtl
dv/top/wg_axil_if.sv
dv/top/wg_axil_host_pkg.sv
dv/unit/cex_drain_hold/tb_cex_drain_hold.sv
