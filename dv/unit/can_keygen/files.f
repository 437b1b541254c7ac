+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_can_keygen.sv
dv/unit/can_keygen/tb_can_keygen.sv
