+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_lookup_ctl.sv
dv/unit/lookup_ctl/lookup_ctl_bench.sv
dv/unit/lookup_ctl/tb_lookup_ctl.sv
