[tasks]
prove_eth
prove_eth1
prove_can
prove_can3
cover_eth

[options]
prove_eth: mode prove
prove_can: mode prove
prove_eth1: mode prove
prove_can3: mode prove
prove_eth: depth 2
prove_can: depth 2
prove_eth1: depth 2
prove_can3: depth 2
cover_eth: mode cover
cover_eth: depth 140

[engines]
prove_eth: smtbmc bitwuzla
prove_can: smtbmc bitwuzla
prove_eth1: smtbmc bitwuzla
prove_can3: smtbmc bitwuzla
cover_eth: smtbmc yices

[script]
prove_eth: read_slang -D FORMAL -D SYNTHESIS -G WatchPort=0 --top wg_release_fv wg_pkg.sv wg_release_queue.sv wg_release.sv wg_release_fv.sv
cover_eth: read_slang -D FORMAL -D SYNTHESIS -G WatchPort=0 --top wg_release_fv wg_pkg.sv wg_release_queue.sv wg_release.sv wg_release_fv.sv
prove_can: read_slang -D FORMAL -D SYNTHESIS -G WatchPort=2 --top wg_release_fv wg_pkg.sv wg_release_queue.sv wg_release.sv wg_release_fv.sv
prove_eth1: read_slang -D FORMAL -D SYNTHESIS -G WatchPort=1 --top wg_release_fv wg_pkg.sv wg_release_queue.sv wg_release.sv wg_release_fv.sv
prove_can3: read_slang -D FORMAL -D SYNTHESIS -G WatchPort=3 --top wg_release_fv wg_pkg.sv wg_release_queue.sv wg_release.sv wg_release_fv.sv
prep -top wg_release_fv

[files]
../../rtl/wg_assert.svh
../../rtl/wg_pkg.sv
../../rtl/wg_release_queue.sv
../../rtl/wg_release.sv
../../formal/wg_release_fv.sv
