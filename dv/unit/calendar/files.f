+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_calendar.sv
dv/unit/calendar/calendar_bench.sv
dv/unit/calendar/tb_calendar.sv
