+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_gate_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_rr_arbiter.sv
rtl/wg_gate_divider.sv
rtl/wg_gate_records.sv
rtl/wg_gate_sequencer.sv
rtl/wg_gate_restart.sv
rtl/wg_gate_lookup.sv
rtl/wg_gate_maint.sv
rtl/wg_stream_gate.sv
formal/wg_gate_pick_fv.sv
dv/unit/fv_gate_pick/tb_fv_gate_pick.sv
