[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 11
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G MaxSize=6 -G BaseW=12 --top wg_log_master_fv wg_pkg.sv wg_fifo.sv wg_log_master.sv wg_log_master_fv.sv
prep -flatten -top wg_log_master_fv
memory_map
opt -fast
simplemap
opt_clean -purge
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_fifo.sv
../../rtl/wg_log_master.sv
../../formal/wg_log_master_fv.sv
