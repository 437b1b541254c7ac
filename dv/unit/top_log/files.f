-f rtl/wg_rtl.f
dv/model/wg_ref_pkg.sv
dv/model/wg_ref_log_pkg.sv
dv/model/wg_ref_police_pkg.sv
dv/top/wg_tb_pkg.sv
dv/top/wg_top_harness.sv
dv/unit/top_log/tb_top_log.sv
