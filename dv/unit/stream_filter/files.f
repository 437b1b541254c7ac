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
rtl/wg_filter_maint.sv
rtl/wg_filter_counters.sv
rtl/wg_filter_flags.sv
rtl/wg_stream_filter.sv
dv/common/wg_tbl_host.sv
dv/unit/stream_filter/tb_stream_filter.sv
