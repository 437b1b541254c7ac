[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top wg_log_master_fv wg_pkg.sv wg_fifo.sv wg_log_master.sv wg_log_master_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G MaxSize=6 -G BaseW=12 --top wg_log_master_fv wg_pkg.sv wg_fifo.sv wg_log_master.sv wg_log_master_fv.sv
prep -flatten -top wg_log_master_fv
cover: memory_map
cover: opt -fast
cover: simplemap
cover: opt_clean -purge
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_fifo.sv
../../rtl/wg_log_master.sv
../../formal/wg_log_master_fv.sv
