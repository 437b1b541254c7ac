+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_epoch_ctrl.sv
dv/unit/epoch_ctrl/tb_epoch_ctrl.sv
