+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_fifo.sv
rtl/wg_log_master.sv
formal/wg_log_master_fv.sv
dv/unit/fv_log_master/tb_fv_log_master.sv
