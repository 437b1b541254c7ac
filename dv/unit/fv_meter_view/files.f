+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_meter_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_fifo.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_meter_product.sv
rtl/wg_meter_pipe.sv
rtl/wg_meter_maint.sv
rtl/wg_flow_meter.sv
formal/wg_meter_view_fv.sv
dv/unit/fv_meter_view/tb_fv_meter_view.sv
