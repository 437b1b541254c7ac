[tasks]
stall
stall_small
cover

[options]
stall: mode prove
stall: depth 16
stall_small: mode prove
stall_small: depth 16
cover: mode cover
cover: depth 80

[engines]
stall: smtbmc yices
stall_small: smtbmc yices
cover: smtbmc yices

[script]
stall: read_slang -D FORMAL -D SYNTHESIS -D CHARGE_STALL -D HELPERS --top wg_policer_charge_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_policer_pkg.sv wg_crc32.sv wg_crc_walk.sv wg_policer_maint.sv wg_policer_pipe.sv wg_policer.sv wg_policer_charge_fv.sv
stall_small: read_slang -D FORMAL -D SYNTHESIS -D CHARGE_STALL -D HELPERS -G Build=wg_pkg::BUILD_SMALL --top wg_policer_charge_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_policer_pkg.sv wg_crc32.sv wg_crc_walk.sv wg_policer_maint.sv wg_policer_pipe.sv wg_policer.sv wg_policer_charge_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top wg_policer_charge_fv wg_pkg.sv wg_secded_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_policer_pkg.sv wg_crc32.sv wg_crc_walk.sv wg_policer_maint.sv wg_policer_pipe.sv wg_policer.sv wg_policer_charge_fv.sv
hierarchy -top wg_policer_charge_fv
cutpoint w:u_dut.u_cfg_ram.rdata_o w:u_dut.u_cfg_ram.single_o w:u_dut.u_cfg_ram.double_o
cutpoint w:u_dut.u_state_ram.rdata_o w:u_dut.u_state_ram.single_o w:u_dut.u_state_ram.double_o
prep -flatten -top wg_policer_charge_fv
memory_map
opt -fast
splitcells
opt_clean -purge
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_fifo.sv
../../rtl/wg_policer_pkg.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_policer_maint.sv
../../rtl/wg_policer_pipe.sv
../../rtl/wg_policer.sv
../../formal/wg_policer_charge_fv.sv
