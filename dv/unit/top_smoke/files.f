-f rtl/wg_rtl.f
dv/unit/top_smoke/tb_top_smoke.sv
