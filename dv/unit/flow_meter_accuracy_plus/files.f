+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_meter_pkg.sv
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
dv/common/wg_tbl_host.sv
dv/unit/flow_meter/tb_flow_meter_bench.sv
dv/unit/flow_meter_accuracy_plus/tb_flow_meter_accuracy_plus.sv
