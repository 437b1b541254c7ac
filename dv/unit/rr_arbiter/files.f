+incdir+rtl
+incdir+dv/common
rtl/wg_rr_arbiter.sv
dv/unit/rr_arbiter/rr_arbiter_width_check.sv
dv/unit/rr_arbiter/tb_rr_arbiter.sv
