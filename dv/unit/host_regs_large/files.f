+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_host_pkg.sv
rtl/wg_crc32.sv
rtl/wg_crc_walk.sv
rtl/wg_host_write_channel.sv
rtl/wg_host_write_decode.sv
rtl/wg_host_control.sv
rtl/wg_host_read.sv
rtl/wg_host_cmd.sv
rtl/wg_host_globals.sv
rtl/wg_host_test.sv
rtl/wg_host_walk.sv
rtl/wg_host_counters.sv
rtl/wg_host_log.sv
rtl/wg_host_regs.sv
rtl/wg_irq.sv
dv/unit/host_regs/tb_host_regs_bench.sv
dv/unit/host_regs_large/tb_host_regs_large.sv
