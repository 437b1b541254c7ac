[tasks]
divider
maint records stages: check
engine_rest engine_list engine_divide engine_start engine_stop: check
window_fill window_advance window_hold: check
pick
cover

[options]
divider: mode bmc
divider: depth 67
check: mode prove
check: depth 4
pick: mode prove
pick: depth 4
cover: mode cover
cover: depth 70

[engines]
divider: smtbmc bitwuzla
check: smtbmc bitwuzla
pick: smtbmc bitwuzla
cover: smtbmc yices

[script]
divider: read_slang -D FORMAL -D SYNTHESIS --top wg_gate_divider_fv wg_pkg.sv wg_gate_pkg.sv wg_gate_divider.sv wg_gate_divider_fv.sv
divider: prep -top wg_gate_divider_fv
maint: read_slang -D FORMAL -D SYNTHESIS -D CHECK=0 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
records: read_slang -D FORMAL -D SYNTHESIS -D CHECK=1 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
engine_rest: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -D CASE=0 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
engine_list: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -D CASE=1 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
engine_divide: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -D CASE=2 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
engine_start: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -D CASE=3 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
engine_stop: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -D CASE=4 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
window_fill: read_slang -D FORMAL -D SYNTHESIS -D CHECK=3 -D CASE=0 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
window_advance: read_slang -D FORMAL -D SYNTHESIS -D CHECK=3 -D CASE=1 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
window_hold: read_slang -D FORMAL -D SYNTHESIS -D CHECK=3 -D CASE=2 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
stages: read_slang -D FORMAL -D SYNTHESIS -D CHECK=4 --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
pick: read_slang -D FORMAL -D SYNTHESIS --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D COVER --top wg_gate_pick_fv wg_pkg.sv wg_gate_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_rr_arbiter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_gate_pick_fv.sv
~divider: hierarchy -top wg_gate_pick_fv
~divider: cutpoint w:u_dut.u_restart.div_busy w:u_dut.u_restart.div_done w:u_dut.u_restart.div_remainder w:u_dut.u_restart.div_quotient_zero
~divider: prep -flatten -top wg_gate_pick_fv
~divider: memory_map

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
../../formal/wg_gate_divider_fv.sv
../../formal/wg_gate_pick_fv.sv
