[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_frame_end_spill_fv wg_pkg.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_frame_end_spill_fv.sv
prep -top wg_frame_end_spill_fv
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_end_verdict.sv
../../rtl/wg_frame_end.sv
../../formal/wg_frame_end_spill_fv.sv
