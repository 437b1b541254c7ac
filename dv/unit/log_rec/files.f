+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_rr_arbiter.sv
rtl/wg_log_rec.sv
dv/unit/log_rec/log_rec_bench.sv
dv/unit/log_rec/tb_log_rec.sv
