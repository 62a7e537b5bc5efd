rtl/pkg/lhn_pkg.sv
rtl/sync/lhn_sync_pkg.sv
rtl/common/lhn_secded_pkg.sv
rtl/common/lhn_secded_enc.sv
rtl/common/lhn_secded_dec.sv
rtl/common/lhn_ffs.sv
rtl/common/lhn_rr_arb.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_ram_1p.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_reset_sync.sv
rtl/ras/lhn_ras_pkg.sv
rtl/ras/lhn_evt_merge.sv
rtl/ingress/lhn_ingress_credit.sv
rtl/ingress/lhn_ingress.sv
rtl/hazard/lhn_hazard.sv
rtl/tracker/lhn_tracker_pkg.sv
rtl/tracker/lhn_tracker_read_fsm.sv
rtl/tracker/lhn_tracker_write_fsm.sv
rtl/tracker/lhn_tracker_gather.sv
rtl/tracker/lhn_tracker_atomic_fsm.sv
rtl/tracker/lhn_tracker_reduce_fsm.sv
rtl/tracker/lhn_tracker_entry.sv
rtl/tracker/lhn_tracker_issue.sv
rtl/tracker/lhn_tracker_ports.sv
rtl/tracker/lhn_tracker_lookup.sv
rtl/tracker/lhn_tracker_din.sv
rtl/tracker/lhn_tracker_watchdog.sv
rtl/tracker/lhn_tracker_block.sv
rtl/tracker/lhn_tracker_events.sv
rtl/tracker/lhn_tracker.sv
rtl/dir/lhn_dir_pkg.sv
rtl/dir/lhn_dir_presence.sv
rtl/dir/lhn_dir_plru.sv
rtl/dir/lhn_dir_ecc.sv
rtl/dir/lhn_dir_decide.sv
rtl/dir/lhn_dir_bcast.sv
rtl/dir/lhn_dir.sv
rtl/snoop/lhn_snoop_owner.sv
rtl/snoop/lhn_snoop_fanout.sv
rtl/snoop/lhn_snoop_answer.sv
rtl/snoop/lhn_snoop_expire.sv
rtl/snoop/lhn_snoop.sv
rtl/victim/lhn_victim.sv
rtl/linebuf/lhn_linebuf_pkg.sv
rtl/linebuf/lhn_linebuf_bank.sv
rtl/linebuf/lhn_linebuf.sv
rtl/alc/lhn_alc_data.sv
rtl/alc/lhn_alc_head.sv
rtl/alc/lhn_alc_issue_pkg.sv
rtl/alc/lhn_alc_alu_input.sv
rtl/alc/lhn_alc_result.sv
rtl/alc/lhn_alc_issue.sv
rtl/alc/lhn_alc_install.sv
rtl/alc/lhn_alc_writeback.sv
rtl/alc/lhn_alc_slots.sv
rtl/alc/lhn_alc_reduce_pkg.sv
rtl/alc/lhn_alc_reduce_operand.sv
rtl/alc/lhn_alc_reduce.sv
rtl/alc/lhn_alc.sv
rtl/axi/lhn_axi_read.sv
rtl/axi/lhn_axi_write.sv
rtl/axi/lhn_axi.sv
rtl/ras/lhn_ras_events.sv
rtl/ras/lhn_ras_reduce.sv
rtl/ras/lhn_ras.sv
rtl/egress/lhn_egress_channel.sv
rtl/egress/lhn_egress.sv
rtl/amo/lhn_amo_add.sv
rtl/amo/lhn_amo_int.sv
rtl/amo/lhn_amo_fminmax.sv
rtl/amo/lhn_amo_fadd.sv
rtl/amo/lhn_amo_alu.sv
rtl/amo/lhn_amo_lanes_word.sv
rtl/amo/lhn_amo_lanes_fadd.sv
rtl/amo/lhn_amo_lanes.sv
rtl/sync/lhn_sync_table.sv
rtl/sync/lhn_sync_head.sv
rtl/sync/lhn_sync_lookup.sv
rtl/sync/lhn_sync_wake.sv
rtl/sync/lhn_sync_decide.sv
rtl/sync/lhn_sync.sv
rtl/lhn_top.sv
