[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 100

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G NarrowData=1 --top wg_calendar_fv wg_pkg.sv wg_calendar.sv wg_calendar_fv.sv
prep -top wg_calendar_fv

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_calendar.sv
../../formal/wg_calendar_fv.sv
