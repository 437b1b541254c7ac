-f rtl/wg_rtl.f
dv/model/wg_ref_pkg.sv
dv/top/wg_axil_if.sv
dv/top/wg_axil_host_pkg.sv
dv/netlist/wg_top_io.sv
dv/netlist/wg_top_bench.sv
dv/unit/top_smoke/tb_top_smoke.sv
dv/views/wg_view_hold.sv
dv/views/wg_view_binds.sv
