+define+WG_METER_SCENARIOS
+define+WG_STREAM_INTEGRITY_SCENARIOS
-f dv/top/tb_top_large.f
