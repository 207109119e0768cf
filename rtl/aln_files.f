+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_desc_pkg.sv
rtl/aln_queue_pkg.sv
rtl/aln_mover_pkg.sv
rtl/aln_core_fe_pkg.sv
rtl/aln_mem_pkg.sv
rtl/aln_atomic_pkg.sv
rtl/aln_graph_pkg.sv
rtl/common/aln_rst_sync.sv
rtl/common/aln_sync.sv
rtl/common/aln_fifo.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_rr_tree_arb.sv
rtl/common/aln_wrr_arb.sv
rtl/common/aln_lowest_free.sv
rtl/common/aln_onehot_index.sv
rtl/common/aln_ram_1p.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_mesh_tx.sv
rtl/aln_mesh_rx_log.sv
rtl/aln_mesh_rx.sv
rtl/aln_mesh_adapter.sv
rtl/aln_core_fe_write.sv
rtl/aln_core_fe_read.sv
rtl/aln_core_fe.sv
rtl/aln_admission_check.sv
rtl/aln_admission_arb.sv
rtl/aln_admission.sv
rtl/aln_order_join.sv
rtl/aln_order_sched.sv
rtl/aln_order_wait.sv
rtl/aln_order_track.sv
rtl/aln_order_result.sv
rtl/aln_order_events.sv
rtl/aln_order_hold.sv
rtl/aln_order_table.sv
rtl/aln_desc_miss.sv
rtl/aln_desc_miss_regs.sv
rtl/aln_desc_banks.sv
rtl/aln_desc_tags.sv
rtl/aln_desc_forward.sv
rtl/aln_desc_ops.sv
rtl/aln_desc_lookup.sv
rtl/aln_desc_cache.sv
rtl/aln_atomic_decide.sv
rtl/aln_atomic_seq.sv
rtl/aln_queue_rsp.sv
rtl/aln_queue_decide.sv
rtl/aln_queue_mgr_watch.sv
rtl/aln_queue_mgr.sv
rtl/aln_mover_share.sv
rtl/aln_mover_grant.sv
rtl/aln_mover_sink_log.sv
rtl/aln_mover_sink_write.sv
rtl/aln_mover_sink_track.sv
rtl/aln_mover_sink.sv
rtl/aln_mover_pick.sv
rtl/aln_mover_stream.sv
rtl/aln_payload_mover.sv
rtl/aln_graph_layout.sv
rtl/aln_graph_hash.sv
rtl/aln_graph_visit.sv
rtl/aln_graph_list.sv
rtl/aln_graph_pack.sv
rtl/aln_graph_port.sv
rtl/aln_graph_body.sv
rtl/aln_graph_head.sv
rtl/aln_graph_type.sv
rtl/aln_graph_control.sv
rtl/aln_graph_walk.sv
rtl/aln_graph_copy.sv
rtl/aln_cache_maint.sv
rtl/aln_mem_tables.sv
rtl/aln_mem_slots.sv
rtl/aln_mem_issue.sv
rtl/aln_mem_port.sv
rtl/aln_notify.sv
rtl/aln_regs.sv
rtl/aln_nma.sv
