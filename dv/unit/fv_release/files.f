+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_release_queue.sv
rtl/wg_release.sv
formal/wg_release_fv.sv
dv/unit/fv_release/tb_fv_release.sv
