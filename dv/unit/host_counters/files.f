+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_host_pkg.sv
rtl/wg_host_counters.sv
dv/unit/host_counters/tb_host_counters.sv
