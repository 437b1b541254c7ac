[tasks]
bank
touch
cover

[options]
bank: mode prove
bank: depth 4
touch: mode prove
touch: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
bank: read_slang -D FORMAL -D SYNTHESIS --top wg_gate_view_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_view_fv.sv
touch: read_slang -D FORMAL -D SYNTHESIS -D TOUCH --top wg_gate_view_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_view_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D COVER --top wg_gate_view_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_view_fv.sv
prep -top wg_gate_view_fv
memory_map

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_gate_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_gate_divider.sv
../../rtl/wg_gate_records.sv
../../rtl/wg_gate_sequencer.sv
../../rtl/wg_gate_restart.sv
../../rtl/wg_gate_lookup.sv
../../rtl/wg_gate_maint.sv
../../rtl/wg_stream_gate.sv
../../formal/wg_gate_view_fv.sv
