+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_stream_stage.sv
dv/unit/stream_stage/stream_stage_bench.sv
dv/unit/stream_stage/tb_stream_stage.sv
