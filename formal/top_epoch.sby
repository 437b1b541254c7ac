[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top wg_top_epoch_fv wg_pkg.sv wg_secded_pkg.sv wg_hash_pkg.sv wg_policer_pkg.sv wg_trie_pkg.sv wg_meter_pkg.sv wg_gate_pkg.sv wg_secded_enc.sv wg_secded_dec.sv wg_fakeram_tile.sv wg_ram_1p.sv wg_ecc_ram.sv wg_fifo.sv wg_crc32.sv wg_rst_sync.sv wg_timebase.sv wg_irq.sv wg_eth_parser_finish.sv wg_eth_parser.sv wg_can_keygen.sv wg_calendar.sv wg_epoch_ctrl.sv wg_lookup_ctl.sv wg_crc_walk.sv wg_hash_func.sv wg_hash_lookup.sv wg_hash_cuckoo.sv wg_hash_stash.sv wg_hash_report.sv wg_hash_plan.sv wg_hash_walk.sv wg_hash_maint.sv wg_hash_table.sv wg_acl_best.sv wg_acl_checksum.sv wg_acl_maint.sv wg_acl_scan.sv wg_trie_walk.sv wg_trie_image.sv wg_trie_decide.sv wg_trie_checksum.sv wg_trie_maint.sv wg_trie.sv wg_policer_pipe.sv wg_policer_maint.sv wg_policer.sv wg_meter_product.sv wg_meter_pipe.sv wg_meter_maint.sv wg_flow_meter.sv wg_stream_stage.sv wg_resolve.sv wg_release_queue.sv wg_release.sv wg_rr_arbiter.sv wg_end_verdict.sv wg_frame_end.sv wg_rule_counters.sv wg_filter_maint.sv wg_filter_counters.sv wg_filter_flags.sv wg_stream_filter.sv wg_gate_divider.sv wg_gate_records.sv wg_gate_sequencer.sv wg_gate_restart.sv wg_gate_lookup.sv wg_gate_maint.sv wg_stream_gate.sv wg_log_rec.sv wg_log_master.sv wg_host_pkg.sv wg_host_cmd.sv wg_host_counters.sv wg_host_globals.sv wg_host_test.sv wg_host_walk.sv wg_host_log.sv wg_host_write_channel.sv wg_host_write_decode.sv wg_host_control.sv wg_host_read.sv wg_host_regs.sv wg_top.sv  wg_top_epoch_fv.sv
hierarchy -top wg_top_epoch_fv
cutpoint w:u_dut.req_valid w:u_dut.req w:u_dut.test_valid w:u_dut.test_req w:u_dut.test_view w:u_dut.globals w:u_dut.max_frame w:u_dut.macl_res_valid w:u_dut.macl_res w:u_dut.v4l_res_valid w:u_dut.v4l_res w:u_dut.v6l_res_valid w:u_dut.v6l_res w:u_dut.fdb_res_valid w:u_dut.fdb_res w:u_dut.canrt_res_valid w:u_dut.canrt_res w:u_dut.acl_res_valid w:u_dut.acl_res w:u_dut.trie_res_valid w:u_dut.trie_res w:u_dut.pol_res_valid w:u_dut.pol_res w:u_dut.time_next w:u_dut.act_time w:u_dut.arm w:u_dut.disarm w:u_dut.sync w:u_dut.engines_idle w:u_dut.sync_done w:u_dut.walk_all_done w:u_dut.walk_ok w:u_dut.walk_any_ue w:u_dut.sid_res_valid w:u_dut.sid_res w:u_dut.fcfg w:u_dut.fcfg_ue w:u_dut.gate_res w:u_dut.gate_closed_on_invalid w:u_dut.filter_blocked w:u_dut.gate_closed w:u_dut.mtr_res_valid w:u_dut.mtr_res w:u_dut.mtr_drop_yellow
prep -flatten -top wg_top_epoch_fv
memory_map
opt -fast
opt_clean -purge
async2sync

[files]
../../rtl/wg_assert.svh
../../formal/wg_top_fv_dut.svh
../../rtl/wg_pkg.sv
../../rtl/wg_secded_pkg.sv
../../rtl/wg_hash_pkg.sv
../../rtl/wg_policer_pkg.sv
../../rtl/wg_trie_pkg.sv
../../rtl/wg_meter_pkg.sv
../../rtl/wg_gate_pkg.sv
../../rtl/wg_secded_enc.sv
../../rtl/wg_secded_dec.sv
../../rtl/wg_fakeram_tile.sv
../../rtl/wg_ram_1p.sv
../../rtl/wg_ecc_ram.sv
../../rtl/wg_fifo.sv
../../rtl/wg_crc32.sv
../../rtl/wg_rst_sync.sv
../../rtl/wg_timebase.sv
../../rtl/wg_irq.sv
../../rtl/wg_eth_parser_finish.sv
../../rtl/wg_eth_parser.sv
../../rtl/wg_can_keygen.sv
../../rtl/wg_calendar.sv
../../rtl/wg_epoch_ctrl.sv
../../rtl/wg_lookup_ctl.sv
../../rtl/wg_crc_walk.sv
../../rtl/wg_hash_func.sv
../../rtl/wg_hash_lookup.sv
../../rtl/wg_hash_cuckoo.sv
../../rtl/wg_hash_stash.sv
../../rtl/wg_hash_report.sv
../../rtl/wg_hash_plan.sv
../../rtl/wg_hash_walk.sv
../../rtl/wg_hash_maint.sv
../../rtl/wg_hash_table.sv
../../rtl/wg_acl_best.sv
../../rtl/wg_acl_checksum.sv
../../rtl/wg_acl_maint.sv
../../rtl/wg_acl_scan.sv
../../rtl/wg_trie_walk.sv
../../rtl/wg_trie_image.sv
../../rtl/wg_trie_decide.sv
../../rtl/wg_trie_checksum.sv
../../rtl/wg_trie_maint.sv
../../rtl/wg_trie.sv
../../rtl/wg_policer_pipe.sv
../../rtl/wg_policer_maint.sv
../../rtl/wg_policer.sv
../../rtl/wg_meter_product.sv
../../rtl/wg_meter_pipe.sv
../../rtl/wg_meter_maint.sv
../../rtl/wg_flow_meter.sv
../../rtl/wg_stream_stage.sv
../../rtl/wg_resolve.sv
../../rtl/wg_release_queue.sv
../../rtl/wg_release.sv
../../rtl/wg_rr_arbiter.sv
../../rtl/wg_end_verdict.sv
../../rtl/wg_frame_end.sv
../../rtl/wg_rule_counters.sv
../../rtl/wg_filter_maint.sv
../../rtl/wg_filter_counters.sv
../../rtl/wg_filter_flags.sv
../../rtl/wg_stream_filter.sv
../../rtl/wg_gate_divider.sv
../../rtl/wg_gate_records.sv
../../rtl/wg_gate_sequencer.sv
../../rtl/wg_gate_restart.sv
../../rtl/wg_gate_lookup.sv
../../rtl/wg_gate_maint.sv
../../rtl/wg_stream_gate.sv
../../rtl/wg_log_rec.sv
../../rtl/wg_log_master.sv
../../rtl/wg_host_pkg.sv
../../rtl/wg_host_cmd.sv
../../rtl/wg_host_counters.sv
../../rtl/wg_host_globals.sv
../../rtl/wg_host_test.sv
../../rtl/wg_host_walk.sv
../../rtl/wg_host_log.sv
../../rtl/wg_host_write_channel.sv
../../rtl/wg_host_write_decode.sv
../../rtl/wg_host_control.sv
../../rtl/wg_host_read.sv
../../rtl/wg_host_regs.sv
../../rtl/wg_top.sv
../../formal/wg_top_epoch_fv.sv
