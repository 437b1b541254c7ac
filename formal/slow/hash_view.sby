[tasks]
prove
read

[options]
mode prove
prove: depth 1
read: depth 7

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
read: read_slang -D FORMAL -D SYNTHESIS -D READ_PATH --top wg_hash_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_hash_pkg.sv wg_hash_func.sv wg_hash_stash.sv wg_hash_lookup.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_report.sv wg_hash_cuckoo.sv wg_hash_maint.sv wg_hash_table.sv wg_hash_view_fv.sv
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
