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
formal/wg_filter_view_fv.sv
dv/unit/fv_filter_view/tb_fv_filter_view.sv
