[tasks]
acl acl_kind proofs
hash hash_kind proofs
hash_mac hash_mac_kind proofs
hash_ipv6 hash_ipv6_kind proofs
hash_fdb hash_fdb_kind proofs
hash_can hash_can_kind proofs
trie trie_kind proofs
policer policer_kind proofs
counters counters_kind proofs
acl_cover acl_kind covers
hash_cover hash_kind covers
policer_cover policer_kind covers
counters_cover counters_kind covers

[options]
proofs: mode prove
covers: mode cover
covers: depth 40

[engines]
proofs: abc pdr
covers: smtbmc yices

[script]
acl_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=0 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hash_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=1 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hash_mac_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=1 -G Table=1 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hash_ipv6_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=1 -G Table=3 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hash_fdb_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=1 -G Table=4 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hash_can_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=1 -G Table=5 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
trie_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=2 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
policer_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=3 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
counters_kind: read_slang -D FORMAL -D SYNTHESIS -G Kind=4 --top wg_top_cmd_tables_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_rule_counters.sv wg_top_cmd_tables_fv.sv
hierarchy -top wg_top_cmd_tables_fv
cutpoint w:*.rdata_o w:*.single_o w:*.double_o
prep -flatten -top wg_top_cmd_tables_fv
memory_map
opt -fast
opt_clean -purge
async2sync
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_hash_pkg.sv
../../rtl/wg_policer_pkg.sv
../../rtl/wg_trie_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_fifo.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_hash_func.sv
../../rtl/wg_hash_lookup.sv
../../rtl/wg_hash_cuckoo.sv
../../rtl/wg_hash_stash.sv
../../rtl/wg_hash_report.sv
../../rtl/wg_hash_plan.sv
../../rtl/wg_hash_walk.sv
../../rtl/wg_hash_maint.sv
../../rtl/wg_hash_table.sv
../../rtl/wg_acl_best.sv
../../rtl/wg_acl_checksum.sv
../../rtl/wg_acl_maint.sv
../../rtl/wg_acl_scan.sv
../../rtl/wg_trie_walk.sv
../../rtl/wg_trie_image.sv
../../rtl/wg_trie_decide.sv
../../rtl/wg_trie_checksum.sv
../../rtl/wg_trie_maint.sv
../../rtl/wg_trie.sv
../../rtl/wg_policer_pipe.sv
../../rtl/wg_policer_maint.sv
../../rtl/wg_policer.sv
../../rtl/wg_rule_counters.sv
../../formal/wg_top_cmd_tables_fv.sv
