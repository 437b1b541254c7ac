+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_fifo.sv
rtl/wg_log_master.sv
rtl/wg_host_log.sv
dv/unit/log_master/tb_log_master.sv
