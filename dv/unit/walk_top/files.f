-f rtl/wg_rtl.f
dv/unit/walk_top/tb_walk_top.sv
