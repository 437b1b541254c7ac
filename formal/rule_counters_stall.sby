[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D COUNT_STALL --top wg_rule_counters_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_rule_counters.sv wg_rule_counters_fv.sv
hierarchy -top wg_rule_counters_fv
cutpoint w:u_dut.u_ram.rdata_o w:u_dut.u_ram.single_o w:u_dut.u_ram.double_o
prep -flatten -top wg_rule_counters_fv
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_rule_counters.sv
../../formal/wg_rule_counters_fv.sv
