[tasks]
hold
read
route cover
refuse_repair cover
refuse_write cover
hit cover

[options]
hold: mode prove
hold: depth 1
read: mode prove
read: depth 1
cover: mode cover
cover: vcd off
route: depth 19
route: skip 18
refuse_repair: depth 11
refuse_repair: skip 10
refuse_write: depth 12
refuse_write: skip 11
hit: depth 45
hit: skip 44

[engines]
smtbmc yices

[script]
hold: read_slang -D FORMAL -D SYNTHESIS --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
read: read_slang -D FORMAL -D SYNTHESIS -D READ_PATH --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
route: read_slang -D FORMAL -D SYNTHESIS -D COVER -D COVER_ROUTE --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
refuse_repair: read_slang -D FORMAL -D SYNTHESIS -D COVER --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
refuse_write: read_slang -D FORMAL -D SYNTHESIS -D COVER -D COVER_WRITE --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
hit: read_slang -D FORMAL -D SYNTHESIS -D COVER -D COVER_HIT --top wg_trie_view_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_crc32.sv wg_crc_walk.sv wg_trie_pkg.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_walk.sv wg_trie_maint.sv wg_trie.sv wg_trie_view_fv.sv
prep -top wg_trie_view_fv
hold: cutpoint w:u_dut.walk_node_req w:u_dut.walk_node_addr w:u_dut.walk_entry_req w:u_dut.walk_entry_addr w:u_dut.walk_result_req w:u_dut.walk_result_addr w:u_dut.node_busy w:u_dut.entry_busy w:u_dut.result_busy
read: cutpoint w:u_dut.maint_node_req w:u_dut.maint_node_we w:u_dut.maint_node_addr w:u_dut.node_wdata w:u_dut.maint_entry_req w:u_dut.maint_entry_we w:u_dut.maint_entry_addr w:u_dut.entry_wdata w:u_dut.maint_result_req w:u_dut.maint_result_we w:u_dut.maint_result_addr w:u_dut.result_wdata w:u_dut.root_node w:u_dut.root_valid
cover: setattr -set init 3'b001 w:u_dut.u_maint.state_q
cover: setattr -set init 3'b011 w:u_dut.u_maint.op_q
cover: setattr -set init 1'b1 w:u_dut.u_maint.shadow_q
cover: setattr -set init 1'b1 w:u_dut.u_maint.init_done_o
cover: setattr -set init 3'b111 w:u_dut.u_maint.init_ram_done_q
hit: setattr -set init 24'd1 w:u_dut.u_maint.root_node_q
hit: setattr -set init 4'b0001 w:u_dut.u_maint.root_valid_q
hit: setattr -set init 2'd2 w:probe_pool_q
hit: setattr -set init 8'd7 w:probe_index_q
cover: setundef -zero -init
hit: memory_map
opt_clean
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
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_trie_pkg.sv
../../rtl/wg_trie_image.sv
../../rtl/wg_trie_decide.sv
../../rtl/wg_trie_checksum.sv
../../rtl/wg_trie_walk.sv
../../rtl/wg_trie_maint.sv
../../rtl/wg_trie.sv
../../formal/wg_trie_view_fv.sv
