-f rtl/wg_rtl.f
+incdir+rtl
dv/unit/cex_arm_engine/tb_cex_arm_engine.sv
