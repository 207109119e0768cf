# Engine units at 575 MHz, times in ps. A unit's ports face registers of other units on the same
# clock tree, so port delays count from a virtual clock that layout keeps aligned with the tree.
set clock_period 1739
set clock_uncertainty 30

# Port budgets as fractions of the period (syn/README.rst, Port budgets). Every link between two
# units gets an output delay at its driver and an input delay at its receiver that add up to 1.05
# of the period, which leaves 0.05 of the period plus the uncertainty for the wire between them.
set budget_in 0.50
set budget_out 0.55
set budget_near 0.30
set budget_far 0.75
set budget_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_io -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk clk_io}]

# Ports on a path from an input to an output of their own unit (near), and the ports of other
# units that face them (far), for the top-level units and the parts laid out alone. A near input
# and a near output leave the path 0.40 of the period. The two tables are printed by
# pnr/port_classes.py with the parts of PNR_UNITS as its arguments.
set near_ports {
  aln_admission {
    dom_evt_o park_domain_i park_first_i
  }
  aln_core_fe {
    expect_ready_i reg_req_wdata_o reg_rsp_valid_i
  }
  aln_core_fe_write {
    expect_ready_i reg_req_wdata_o reg_rsp_valid_i s_axi_wdata_i s_axi_wready_o
  }
  aln_desc_banks {
    drain_way_i fwd_loc_i fwd_pend_i fwd_valid_i install_any_i install_go_o install_loc_i
    snap_loc_i snap_pend_i snap_read_go_o
  }
  aln_desc_forward {
    atomic_done_i atomic_done_valid_i ent_loc_i ex_handle_i fault_valid_o fwd_handle_o
    queue_done_i queue_done_valid_i tag_handle_i write_loc_o write_valid_o
  }
  aln_desc_lookup {
    desc_idle_i disp_ready_o drain_way_i exec_entry_o exec_line_o exec_push_o fwd_loc_i
    fwd_new_i fwd_pend_i fwd_valid_i install_any_i install_loc_i miss_room_i pin_valid_o
    replay_op_i replay_push_o replay_valid_i s2_desc_ok_o snap_loc_i snap_pend_i victim_block_i
    write_credit_i
  }
  aln_desc_miss {
    fill_req_ready_o fill_req_valid_i mem_req_ready_i wb_req_ready_o wb_req_valid_i
  }
  aln_desc_ops {
    drop_valid_o error_any_i error_grant_o ex_dirty_i ex_faulted_i ex_pinned_i ex_valid_i
    ex_wb_i job_loc_o job_take_o tag_dirty_i tag_valid_i tag_wb_i victim_room_o
    wb_rsp_ctx_bits_i wb_rsp_ctx_o wb_rsp_error_i wb_rsp_valid_i
  }
  aln_desc_tags {
    fwd_loc_i fwd_pend_i fwd_valid_i miss_set_i miss_state_i s1_set_i s1_valid_i s2_set_i
    s2_valid_i victim_extra_o victim_hold_o victim_reserve_o victim_set_o victim_way_o
    victim_writeback_o
  }
  aln_graph_copy {
    cfg_i eng_cmd_o grant_i grant_ready_o tile_id_i
  }
  aln_mem_issue {
    ar_count_i aw_count_i issue_o order_push_o order_requester_o rd_id_ready_i rd_id_spare_i
    slot_read_i worder_count_i wr_entry_ready_i wr_entry_spare_i
  }
  aln_mem_port {
    req_i req_ready_o req_valid_i
  }
  aln_mem_slots {
    access_i overlap_o read_idx_i read_o
  }
  aln_mem_tables {
    active_i b_push_o bbuf_full_i m_axi_bready_o m_axi_rready_o r_push_o rbuf_full_i
  }
  aln_mesh_adapter {
    adm_credit_i adm_credit_ready_o adm_result_i adm_result_ready_o adm_result_valid_i
    data_rx_beat_o data_rx_beat_ready_i data_rx_beat_valid_o data_rx_hdr_o data_rx_hdr_ready_i
    data_rx_hdr_valid_o data_rx_src_o data_tx_beat_i data_tx_beat_ready_o data_tx_beat_valid_i
    data_tx_hdr_i data_tx_hdr_ready_o data_tx_hdr_valid_i err_ready_i err_valid_o fe_cmd_i
    fe_cmd_ready_o fe_cmd_valid_i grant_tx_i grant_tx_ready_o grant_tx_valid_i ot_result_i
    ot_result_ready_o ot_result_valid_i tile_id_i
  }
  aln_mover_sink_log {
    err_ready_i err_valid_o rsp_error_o rsp_valid_o rsp_xfer_o wr_rsp_i wr_rsp_valid_i
  }
  aln_mover_sink_track {
    arrival_valid_o decision_full_i decision_push_o drop_valid_o hdr_ready_o look_xfer_i
    notice_valid_o recv_i tile_id_i xfer_base_o xfer_opcode_o xfer_src_o
  }
  aln_mover_sink_write {
    alloc_o id_valid_i wr_req_ready_i
  }
  aln_notify {
    cfg_i cpl_i cpl_ready_o err_pending_i
  }
  aln_order_table {
    mem_req_o mem_req_ready_i mem_req_valid_o mem_rsp_i mem_rsp_ready_o mem_rsp_valid_i
    queue_req_i queue_req_ready_o queue_req_valid_i queue_rsp_o queue_rsp_ready_i
    queue_rsp_valid_o watch_handle_i watch_o
  }
  aln_order_track {
    hold_handle_i hold_hit_o probe_handle_i probe_hit_o req_i req_o req_ready_i req_ready_o
    req_valid_i req_valid_o rsp_i rsp_o rsp_ready_i rsp_ready_o rsp_valid_i rsp_valid_o
    watch_handle_i watch_o
  }
  aln_order_wait {
    engine_idx_o engine_status_o engine_valid_o engine_wake_o older_col_i park_commit_o
    park_req_i parked_i
  }
  aln_payload_mover {
    cfg_i err_ready_i err_valid_o grant_rx_i grant_rx_ready_o grant_rx_valid_i graph_move_i
    graph_move_ready_o graph_move_valid_i queue_move_i queue_move_ready_o queue_move_valid_i
  }
  aln_queue_mgr {
    exec_ready_o track_room_i watch_i
  }
}
set far_ports {
  aln_admission {
    credit_o credit_ready_i result_o result_ready_i result_valid_o
  }
  aln_atomic_seq {
    mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_core_fe {
    cmd_o cmd_ready_i cmd_valid_o cpl_o cpl_ready_i eng_cmd_i
  }
  aln_core_fe_read {
    cpl_o cpl_ready_i
  }
  aln_desc_cache {
    mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_desc_forward {
    drain_way_o drop_valid_i exec_entry_i exec_line_i exec_push_i fwd_loc_o fwd_new_o fwd_pend_o
    fwd_valid_o victim_extra_i victim_reserve_i victim_set_i victim_way_i write_credit_o
  }
  aln_desc_lookup {
    ent_loc_o fwd_handle_i install_go_i s1_set_o s1_valid_o s2_set_o s2_valid_o
  }
  aln_desc_miss {
    mem_req_o mem_req_valid_o wb_rsp_ctx_o wb_rsp_error_o wb_rsp_valid_o
  }
  aln_desc_miss_regs {
    error_any_o error_grant_i fill_req_ready_i fill_req_valid_o install_any_o install_go_i
    miss_op_o miss_room_o miss_set_o miss_state_o replay_push_i replay_valid_o victim_extra_i
    victim_hold_i victim_reserve_i victim_room_i victim_set_i victim_way_i victim_writeback_i
  }
  aln_desc_ops {
    desc_state_o s2_desc_ok_i snap_ctx_o snap_read_go_i victim_set_i victim_way_i
    victim_writeback_i wb_req_ready_i wb_req_valid_o
  }
  aln_desc_tags {
    drop_valid_i ex_dirty_o ex_faulted_o ex_handle_o ex_pinned_o ex_valid_o ex_wb_o
    fault_valid_i install_go_i job_loc_i job_take_i pin_valid_i snap_clear_i tag_dirty_o
    tag_handle_o tag_valid_o tag_wb_o victim_block_o victim_room_i wb_rsp_loc_i write_loc_i
    write_valid_i
  }
  aln_graph_copy {
    mem_req_o mem_req_ready_i mem_req_valid_o move_o move_ready_i move_valid_o
  }
  aln_mem_issue {
    grant_i slot_access_o slot_overlap_i slot_read_idx_o
  }
  aln_mem_port {
    rsp_o rsp_ready_i rsp_valid_o
  }
  aln_mem_tables {
    issue_i rd_id_ready_o rd_id_spare_o wr_entry_ready_o wr_entry_spare_o
  }
  aln_mesh_adapter {
    eng_grant_o eng_grant_ready_i grant_rx_o grant_rx_ready_i grant_rx_valid_o
  }
  aln_mover_sink_log {
    alloc_i drop_valid_i id_valid_o look_xfer_o xfer_base_i xfer_opcode_i xfer_src_i
  }
  aln_mover_sink_track {
    hdr_i hdr_src_i rsp_error_i rsp_valid_i rsp_xfer_i
  }
  aln_mover_sink_write {
    beat_i decision_full_o decision_push_i
  }
  aln_notify {
    mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_order_table {
    park_domain_o park_first_o result_o result_ready_i result_valid_o track_room_o
  }
  aln_order_track {
    room_o
  }
  aln_order_wait {
    alloc_i
  }
  aln_payload_mover {
    data_rx_beat_i data_rx_beat_ready_o data_rx_beat_valid_i data_rx_hdr_i data_rx_hdr_ready_o
    data_rx_hdr_valid_i data_rx_src_i data_tx_beat_o data_tx_beat_ready_i data_tx_beat_valid_o
    data_tx_hdr_o data_tx_hdr_ready_i data_tx_hdr_valid_o expect_ready_o grant_tx_o
    grant_tx_ready_i grant_tx_valid_o mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_queue_mgr {
    mem_req_o mem_req_ready_i mem_req_valid_o mem_rsp_i mem_rsp_ready_o mem_rsp_valid_i move_o
    move_ready_i move_valid_o watch_handle_o
  }
  aln_regs {
    cfg_o dom_evt_i err_pending_o err_ready_o err_valid_i req_wdata_i rsp_valid_o
  }
}


# Links between two near ports, which do not compose
#   aln_mem_port.req_ready_o to aln_order_table.mem_req_ready_i
#   aln_mem_slots.read_o to aln_mem_issue.slot_read_i
#   aln_order_table.mem_req_o to aln_mem_port.req_i
#   aln_order_table.mem_req_valid_o to aln_mem_port.req_valid_i
#   aln_order_table.watch_o to aln_queue_mgr.watch_i
#   aln_order_wait.park_commit_o to aln_order_result.hold_i
#   aln_rr_arb.grant_o to aln_onehot_index.onehot_i

# One of the two tools returns the design's name, the other the design
set design [current_design]
if {![string match aln_* $design]} {
  set design [get_name $design]
}

# Ports of this unit named in a table, inputs or outputs by their suffix
proc unit_ports {table design suffix} {
  set found {}
  if {[dict exists $table $design]} {
    foreach name [dict get $table $design] {
      if {[string match "*$suffix" $name]} {
        set found [concat $found [get_ports -quiet [list $name "$name\[*\]"]]]
      }
    }
  }
  return $found
}

proc input_budget {ports fraction} {
  global clock_period budget_min
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$fraction * $clock_period}] -clock clk_io $ports
    set_input_delay -min $budget_min -clock clk_io $ports
  }
}

proc output_budget {ports fraction} {
  global clock_period budget_min
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$fraction * $clock_period}] -clock clk_io $ports
    set_output_delay -min $budget_min -clock clk_io $ports
  }
}

# Every port first, then the exceptions of this unit
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
input_budget $data_inputs $budget_in
output_budget [all_outputs] $budget_out
input_budget [unit_ports $far_ports $design _i] $budget_far
output_budget [unit_ports $far_ports $design _o] $budget_far
input_budget [unit_ports $near_ports $design _i] $budget_near
output_budget [unit_ports $near_ports $design _o] $budget_near

# The reset comes from the second flop of the synchronizer in the top, which drives only the reset
# tree, so it is a near input, and units may gate their outputs with it
input_budget [get_ports rst_ni] $budget_near

# Ports are driven and loaded as by a neighbour's port buffer
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The reset net has no buffers until placement has sized it, so the reset port is left untimed
# until then. The clock tree step takes this exception back (pnr/time_reset.tcl), and recovery
# and removal are timed from there on.
set_false_path -from [get_ports rst_ni]
