+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_timebase.sv
dv/unit/timebase/tb_timebase.sv
