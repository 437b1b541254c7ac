+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_trie_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_trie_walk.sv
rtl/wg_trie_image.sv
rtl/wg_trie_decide.sv
rtl/wg_trie_checksum.sv
rtl/wg_trie_maint.sv
rtl/wg_trie.sv
dv/common/wg_tbl_host.sv
dv/unit/trie/trie_bench.sv
dv/unit/trie/tb_trie.sv
