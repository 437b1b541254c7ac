[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top wg_meter_view_fv wg_pkg.sv wg_meter_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_meter_product.sv wg_meter_pipe.sv wg_meter_maint.sv wg_flow_meter.sv wg_meter_view_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D COVER --top wg_meter_view_fv wg_pkg.sv wg_meter_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_meter_product.sv wg_meter_pipe.sv wg_meter_maint.sv wg_flow_meter.sv wg_meter_view_fv.sv
prep -top wg_meter_view_fv
memory_map

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_meter_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_fifo.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_meter_product.sv
../../rtl/wg_meter_pipe.sv
../../rtl/wg_meter_maint.sv
../../rtl/wg_flow_meter.sv
../../formal/wg_meter_view_fv.sv
