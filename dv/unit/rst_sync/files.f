+incdir+rtl
rtl/wg_rst_sync.sv
dv/unit/rst_sync/tb_rst_sync.sv
