+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_rr_arbiter.sv
rtl/wg_log_rec.sv
formal/wg_log_rec_fv.sv
dv/unit/fv_log_rec/tb_fv_log_rec.sv
