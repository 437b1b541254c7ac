[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_log_rec_fv wg_pkg.sv wg_rr_arbiter.sv wg_log_rec.sv wg_log_rec_fv.sv
prep -flatten -top wg_log_rec_fv

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_log_rec.sv
../../formal/wg_log_rec_fv.sv
