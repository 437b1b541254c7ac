+incdir+rtl
+incdir+dv/common
rtl/wg_pkg.sv
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
rtl/wg_ram_1p.sv
rtl/wg_ecc_ram.sv
dv/unit/ecc_ram/ecc_width_check.sv
dv/unit/ecc_ram/tb_ecc_ram.sv
