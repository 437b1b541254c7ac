+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_irq.sv
dv/unit/irq/tb_irq.sv
