[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_host_cmd_fv wg_pkg.sv wg_host_cmd.sv wg_host_cmd_fv.sv
prep -top wg_host_cmd_fv

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_host_cmd.sv
../../formal/wg_host_cmd_fv.sv
