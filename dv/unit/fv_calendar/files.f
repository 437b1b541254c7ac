+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_calendar.sv
formal/wg_calendar_fv.sv
dv/unit/fv_calendar/tb_fv_calendar.sv
