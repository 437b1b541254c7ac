+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_release_queue.sv
rtl/wg_release.sv
dv/unit/release/release_bench.sv
dv/unit/release/tb_release.sv
