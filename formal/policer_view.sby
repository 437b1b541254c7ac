[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_policer_view_fv wg_pkg.sv wg_policer_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_crc_walk.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_policer_view_fv.sv
prep -top wg_policer_view_fv
memory_map

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_policer_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_fifo.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_policer_pipe.sv
../../rtl/wg_policer_maint.sv
../../rtl/wg_policer.sv
../../formal/wg_policer_view_fv.sv
