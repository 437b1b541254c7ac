[tasks]
wait
free

[options]
mode prove
free: depth 3

[engines]
wait: abc pdr
free: smtbmc yices

[script]
wait: read_slang -D FORMAL -D SYNTHESIS -G Build=wg_pkg::BUILD_SMALL --top wg_frame_end_spill_fv wg_pkg.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_frame_end_spill_fv.sv
free: read_slang -D FORMAL -D SYNTHESIS -D SPILL_FREE -G Build=wg_pkg::BUILD_SMALL --top wg_frame_end_spill_fv wg_pkg.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_frame_end_spill_fv.sv
prep -top wg_frame_end_spill_fv
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_end_verdict.sv
../../rtl/wg_frame_end.sv
../../formal/wg_frame_end_spill_fv.sv
