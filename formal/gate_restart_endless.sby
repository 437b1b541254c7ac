[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G Build=wg_pkg::BUILD_SMALL --top wg_gate_restart wg_pkg.sv wg_gate_pkg.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_restart.sv wg_gate_restart_endless_fv.sv
prep -top wg_gate_restart
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_gate_pkg.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_gate_divider.sv
../../rtl/wg_gate_restart.sv
../../formal/wg_gate_restart_endless_fv.sv
