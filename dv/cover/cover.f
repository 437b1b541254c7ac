+incdir+rtl
dv/cover/coverage.vlt
dv/cover/wg_acl_best_cov.sv
dv/cover/wg_acl_scan_cov.sv
dv/cover/wg_calendar_cov.sv
dv/cover/wg_can_keygen_cov.sv
dv/cover/wg_epoch_ctrl_cov.sv
dv/cover/wg_eth_parser_cov.sv
dv/cover/wg_eth_parser_finish_cov.sv
dv/cover/wg_filter_flags_cov.sv
dv/cover/wg_flow_meter_cov.sv
dv/cover/wg_frame_end_cov.sv
dv/cover/wg_hash_maint_cov.sv
dv/cover/wg_hash_plan_cov.sv
dv/cover/wg_host_cmd_cov.sv
dv/cover/wg_host_counters_cov.sv
dv/cover/wg_host_write_cov.sv
dv/cover/wg_irq_cov.sv
dv/cover/wg_log_master_cov.sv
dv/cover/wg_lookup_ctl_cov.sv
dv/cover/wg_meter_pipe_cov.sv
dv/cover/wg_policer_cov.sv
dv/cover/wg_policer_pipe_cov.sv
dv/cover/wg_release_cov.sv
dv/cover/wg_rule_counters_cov.sv
dv/cover/wg_stream_filter_cov.sv
dv/cover/wg_stream_gate_cov.sv
dv/cover/wg_stream_stage_cov.sv
dv/cover/wg_top_cov.sv
dv/cover/wg_trie_cov.sv
dv/cover/wg_trie_walk_cov.sv
