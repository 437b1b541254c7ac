+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_rr_arbiter.sv
rtl/wg_end_verdict.sv
rtl/wg_frame_end.sv
dv/unit/frame_end/tb_frame_end.sv
