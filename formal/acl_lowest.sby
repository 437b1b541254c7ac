[tasks]
lowest
bank
cover_hit
cover_refuse

[options]
lowest: mode prove
lowest: depth 1
bank: mode prove
bank: depth 1
cover_hit: mode cover
cover_hit: depth 78
cover_hit: skip 74
cover_refuse: mode cover
cover_refuse: depth 45

[engines]
lowest: smtbmc bitwuzla
bank: smtbmc bitwuzla
cover_hit: smtbmc yices
cover_refuse: smtbmc boolector

[script]
lowest: read_slang -D FORMAL -D SYNTHESIS -D LOWEST_MATCH --top wg_acl_scan_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_acl_scan_fv.sv
bank: read_slang -D FORMAL -D SYNTHESIS -D ACTIVE_BANK --top wg_acl_scan_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_acl_scan_fv.sv
cover_hit: read_slang -D FORMAL -D SYNTHESIS -D COVER_HIT --top wg_acl_scan_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_acl_scan_fv.sv
cover_refuse: read_slang -D FORMAL -D SYNTHESIS -D COVER_REFUSE --top wg_acl_scan_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_acl_scan_fv.sv
prep -top wg_acl_scan_fv
lowest: memory_map
bank: memory_map
cover_hit: memory_map
cover_hit: setundef -zero -init
cover_refuse: memory_map
cover_refuse: setundef -zero -init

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
../../formal/wg_acl_scan_fv.sv
