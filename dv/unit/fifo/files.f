+incdir+rtl
+incdir+dv/common
rtl/wg_fifo.sv
dv/unit/fifo/fifo_depth_check.sv
dv/unit/fifo/tb_fifo.sv
