+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_epoch_ctrl.sv
formal/wg_epoch_ctrl_fv.sv
dv/unit/fv_epoch_ctrl/tb_fv_epoch_ctrl.sv
