[tasks]
hold_none hold_write hold_copy hold_clear: check
init engine sequencer pipe started words flight cand: check
match after written kick moved copy clear_none clear_rest home: check
read
cover

[options]
~cover: mode prove
cover: mode cover
check: depth 1
read: depth 5
cover: depth 20

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
hold_none: read_slang -D FORMAL -D SYNTHESIS -D CHECK=0 -D WRITE_KINDS=1 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
hold_write: read_slang -D FORMAL -D SYNTHESIS -D CHECK=0 -D WRITE_KINDS=2 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
hold_copy: read_slang -D FORMAL -D SYNTHESIS -D CHECK=0 -D WRITE_KINDS=4 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
hold_clear: read_slang -D FORMAL -D SYNTHESIS -D CHECK=0 -D WRITE_KINDS=8 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
init: read_slang -D FORMAL -D SYNTHESIS -D CHECK=1 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
engine: read_slang -D FORMAL -D SYNTHESIS -D CHECK=2 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
sequencer: read_slang -D FORMAL -D SYNTHESIS -D CHECK=3 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
pipe: read_slang -D FORMAL -D SYNTHESIS -D CHECK=4 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
started: read_slang -D FORMAL -D SYNTHESIS -D CHECK=5 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
words: read_slang -D FORMAL -D SYNTHESIS -D CHECK=6 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
flight: read_slang -D FORMAL -D SYNTHESIS -D CHECK=7 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
cand: read_slang -D FORMAL -D SYNTHESIS -D CHECK=8 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
match: read_slang -D FORMAL -D SYNTHESIS -D CHECK=9 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
after: read_slang -D FORMAL -D SYNTHESIS -D CHECK=10 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
written: read_slang -D FORMAL -D SYNTHESIS -D CHECK=11 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
kick: read_slang -D FORMAL -D SYNTHESIS -D CHECK=12 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
moved: read_slang -D FORMAL -D SYNTHESIS -D CHECK=13 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
copy: read_slang -D FORMAL -D SYNTHESIS -D CHECK=14 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
clear_none: read_slang -D FORMAL -D SYNTHESIS -D CHECK=15 -D WRITE_KINDS=1 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
clear_rest: read_slang -D FORMAL -D SYNTHESIS -D CHECK=15 -D WRITE_KINDS=14 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
home: read_slang -D FORMAL -D SYNTHESIS -D CHECK=16 -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
read: read_slang -D FORMAL -D SYNTHESIS -D READ_PATH -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D COVER -G KeyW=wg_pkg::StreamKeyW -G ResW=wg_pkg::FilterW -G Buckets=wg_pkg::CfgFormal.stream_buckets --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
prep -top wg_hash_view_fv
memory_map

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_hash_pkg.sv
../../rtl/wg_hash_func.sv
../../rtl/wg_hash_stash.sv
../../rtl/wg_hash_lookup.sv
../../rtl/wg_hash_plan.sv
../../rtl/wg_hash_walk.sv
../../rtl/wg_hash_report.sv
../../rtl/wg_hash_cuckoo.sv
../../rtl/wg_hash_maint.sv
../../rtl/wg_hash_table.sv
../../formal/wg_hash_view_fv.sv
