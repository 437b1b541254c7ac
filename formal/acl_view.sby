[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_acl_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_acl_view_fv.sv
prep -top wg_acl_view_fv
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
../../rtl/wg_acl_best.sv
../../rtl/wg_acl_checksum.sv
../../rtl/wg_acl_maint.sv
../../rtl/wg_acl_scan.sv
../../formal/wg_acl_view_fv.sv

