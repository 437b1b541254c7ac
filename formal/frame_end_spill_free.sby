[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode bmc
reach: depth 200
reach: expect fail

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -D SPILL_FREE --top wg_frame_end_spill_fv wg_pkg.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_frame_end_spill_fv.sv
reach: read_slang -D FORMAL -D SYNTHESIS -D SPILL_FREE -D REACH --top wg_frame_end_spill_fv wg_pkg.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_frame_end_spill_fv.sv
prep -top wg_frame_end_spill_fv
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_end_verdict.sv
../../rtl/wg_frame_end.sv
../../formal/wg_frame_end_spill_fv.sv
