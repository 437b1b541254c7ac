+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_acl_best.sv
rtl/wg_acl_checksum.sv
rtl/wg_acl_maint.sv
rtl/wg_acl_scan.sv
dv/common/wg_tbl_host.sv
dv/unit/acl_scan/tb_acl_scan_bench.sv
dv/unit/acl_scan/tb_acl_scan.sv
