+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_policer_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_fifo.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_policer_pipe.sv
rtl/wg_policer_maint.sv
rtl/wg_policer.sv
dv/common/wg_tbl_host.sv
dv/unit/policer/tb_policer_bench.sv
dv/unit/policer_accuracy_minus/tb_policer_accuracy_minus.sv
