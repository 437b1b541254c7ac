+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_fakeram_tile.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
rtl/wg_rule_counters.sv
dv/common/wg_tbl_host.sv
dv/unit/rule_counters/tb_rule_counters.sv
