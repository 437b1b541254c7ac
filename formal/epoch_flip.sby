[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_epoch_ctrl_fv wg_pkg.sv wg_epoch_ctrl.sv wg_epoch_ctrl_fv.sv
prep -top wg_epoch_ctrl_fv

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_epoch_ctrl.sv
../../formal/wg_epoch_ctrl_fv.sv
