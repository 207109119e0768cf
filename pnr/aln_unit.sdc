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
# units that face them (far). A near input and a near output leave the path 0.40 of the period.
# The two tables are printed by pnr/port_classes.py.
set near_ports {
  aln_admission {
    dom_evt_o park_domain_i park_first_i
  }
  aln_core_fe {
    cmd_o cmd_ready_i cmd_valid_o eng_cmd_i eng_cmd_ready_o eng_cmd_valid_i expect_ready_i
    reg_req_wdata_o reg_rsp_valid_i
  }
  aln_graph_copy {
    cfg_i eng_cmd_o grant_i grant_ready_o tile_id_i
  }
  aln_mem_port {
    req_i req_ready_o req_valid_i
  }
  aln_mesh_adapter {
    adm_credit_i adm_credit_ready_o adm_result_i adm_result_ready_o adm_result_valid_i
    data_rx_beat_o data_rx_beat_ready_i data_rx_beat_valid_o data_rx_hdr_o data_rx_hdr_ready_i
    data_rx_hdr_valid_o data_rx_src_o data_tx_beat_i data_tx_beat_ready_o data_tx_beat_valid_i
    data_tx_hdr_i data_tx_hdr_ready_o data_tx_hdr_valid_i eng_grant_ready_i err_ready_i
    err_valid_o fe_cmd_i fe_cmd_ready_o fe_cmd_valid_i grant_rx_ready_i grant_tx_i
    grant_tx_ready_o grant_tx_valid_i ot_result_i ot_result_ready_o ot_result_valid_i tile_id_i
  }
  aln_notify {
    cfg_i cpl_i cpl_ready_o err_pending_i
  }
  aln_order_table {
    mem_req_o mem_req_ready_i mem_req_valid_o mem_rsp_i mem_rsp_ready_o mem_rsp_valid_i
    queue_req_i queue_req_ready_o queue_req_valid_i queue_rsp_o queue_rsp_ready_i
    queue_rsp_valid_o watch_handle_i watch_o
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
    cpl_o cpl_ready_i
  }
  aln_desc_cache {
    mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_graph_copy {
    eng_cmd_ready_i eng_cmd_valid_o mem_req_o mem_req_ready_i mem_req_valid_o move_o
    move_ready_i move_valid_o
  }
  aln_mem_port {
    rsp_o rsp_ready_i rsp_valid_o
  }
  aln_mesh_adapter {
    eng_grant_o grant_rx_o grant_rx_valid_o
  }
  aln_notify {
    mem_req_o mem_req_ready_i mem_req_valid_o
  }
  aln_order_table {
    park_domain_o park_first_o result_o result_ready_i result_valid_o track_room_o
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


# The two tools return the design or its name
set design [current_design]
catch {set design [get_name $design]}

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
