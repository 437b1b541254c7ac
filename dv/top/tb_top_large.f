-f rtl/wg_rtl.f
+incdir+dv/top
dv/model/wg_ref_pkg.sv
dv/model/wg_ref_stream_pkg.sv
dv/model/wg_ref_meter_pkg.sv
dv/model/wg_ref_log_pkg.sv
dv/model/wg_ref_police_pkg.sv
dv/top/wg_tb_pkg.sv
dv/top/wg_axil_if.sv
dv/top/wg_axil_host_pkg.sv
dv/top/wg_top_harness.sv
dv/top/tb_top_large.sv
dv/views/wg_view_hold.sv
dv/views/wg_view_binds.sv
