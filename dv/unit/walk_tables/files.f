+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_trie_pkg.sv
rtl/wg_hash_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_hash_func.sv
rtl/wg_hash_lookup.sv
rtl/wg_hash_cuckoo.sv
rtl/wg_hash_stash.sv
rtl/wg_hash_report.sv
rtl/wg_hash_plan.sv
rtl/wg_hash_walk.sv
rtl/wg_hash_maint.sv
rtl/wg_hash_table.sv
rtl/wg_acl_best.sv
rtl/wg_acl_checksum.sv
rtl/wg_acl_maint.sv
rtl/wg_acl_scan.sv
rtl/wg_trie_walk.sv
rtl/wg_trie_image.sv
rtl/wg_trie_decide.sv
rtl/wg_trie_checksum.sv
rtl/wg_trie_maint.sv
rtl/wg_trie.sv
dv/common/wg_tbl_host.sv
dv/unit/walk_tables/tb_walk_tables.sv
