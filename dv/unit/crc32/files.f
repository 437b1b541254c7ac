+incdir+rtl
rtl/wg_crc32.sv
dv/unit/crc32/tb_crc32.sv
