-f rtl/wg_rtl.f
dv/top/wg_axil_if.sv
dv/top/wg_axil_host_pkg.sv
dv/unit/walk_top/tb_walk_top.sv
