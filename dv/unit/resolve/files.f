+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_resolve.sv
dv/unit/resolve/tb_resolve.sv
