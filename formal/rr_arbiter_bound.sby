[tasks]
prove_one
prove_five
prove_eleven
cover_five

[options]
prove_one: mode prove
prove_five: mode prove
prove_eleven: mode prove
cover_five: mode cover
cover_five: depth 12

[engines]
prove_one: abc pdr
prove_five: abc pdr
prove_eleven: abc pdr
cover_five: smtbmc yices

[script]
prove_one: read_slang -D FORMAL -D SYNTHESIS -G Width=1 --top wg_rr_arbiter_fv wg_rr_arbiter.sv wg_rr_arbiter_fv.sv
prove_five: read_slang -D FORMAL -D SYNTHESIS -G Width=5 --top wg_rr_arbiter_fv wg_rr_arbiter.sv wg_rr_arbiter_fv.sv
prove_eleven: read_slang -D FORMAL -D SYNTHESIS -G Width=11 --top wg_rr_arbiter_fv wg_rr_arbiter.sv wg_rr_arbiter_fv.sv
cover_five: read_slang -D FORMAL -D SYNTHESIS -G Width=5 --top wg_rr_arbiter_fv wg_rr_arbiter.sv wg_rr_arbiter_fv.sv
prep -top wg_rr_arbiter_fv
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_rr_arbiter.sv
../../formal/wg_rr_arbiter_fv.sv
