+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_gate_pkg.sv
rtl/wg_gate_divider.sv
formal/wg_gate_divider_fv.sv
dv/unit/fv_gate_divider/tb_fv_gate_divider.sv
