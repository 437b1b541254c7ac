+incdir+rtl
+incdir+dv/common
rtl/wg_secded_pkg.sv
rtl/wg_secded_enc.sv
rtl/wg_secded_dec.sv
dv/unit/secded/secded_width_check.sv
dv/unit/secded/tb_secded.sv
