[tasks]
invariants
read

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
invariants: read_slang -D FORMAL -D SYNTHESIS -D COUNT_INVARIANTS --top wg_rule_counters_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_rule_counters.sv wg_rule_counters_fv.sv
read: read_slang -D FORMAL -D SYNTHESIS -D COUNT_READ --top wg_rule_counters_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_rule_counters.sv wg_rule_counters_fv.sv
prep -flatten -top wg_rule_counters_fv
memory_map
opt -fast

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
