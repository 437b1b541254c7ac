+incdir+rtl
+incdir+dv/hash
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_hash_pkg.sv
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
dv/common/wg_tbl_host.sv
dv/model/wg_ref_pkg.sv
dv/hash/hash_env.sv
dv/unit/hash_full/tb_hash_full.sv
