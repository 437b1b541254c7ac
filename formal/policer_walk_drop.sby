[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -G Build=wg_pkg::BUILD_SMALL --top wg_policer_maint wg_pkg.sv wg_policer_pkg.sv wg_crc32.sv wg_crc_walk.sv wg_policer_maint.sv wg_policer_walk_drop_fv.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G Build=wg_pkg::BUILD_FORMAL --top wg_policer_maint wg_pkg.sv wg_policer_pkg.sv wg_crc32.sv wg_crc_walk.sv wg_policer_maint.sv wg_policer_walk_drop_fv.sv
prep -top wg_policer_maint
async2sync

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_policer_pkg.sv
../../rtl/wg_crc32.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_policer_maint.sv
../../formal/wg_policer_walk_drop_fv.sv
