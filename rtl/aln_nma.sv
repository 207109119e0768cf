// Near-memory messaging engine of one tile
//
// Commands from the local cores enter through the core front end and leave for their home
// tile through the mesh adapter, which loops local homes back without the mesh. At the home,
// admission checks rights and arbitrates, the ordering table serializes each handle and
// dispatches through the descriptor cache to the execute units, and results travel back the
// same way.
module aln_nma
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    // Core AXI subordinate
    input  logic [  SubIdWidth-1:0] s_axi_awid_i,
    input  logic [SubAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic [             2:0] s_axi_awprot_i,
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [            63:0] s_axi_wdata_i,
    input  logic [             7:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    output logic [  SubIdWidth-1:0] s_axi_bid_o,
    output logic [             1:0] s_axi_bresp_o,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    input  logic [  SubIdWidth-1:0] s_axi_arid_i,
    input  logic [SubAddrWidth-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic [             2:0] s_axi_arprot_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic [  SubIdWidth-1:0] s_axi_rid_o,
    output logic [            63:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,

    // Memory AXI manager
    output logic       [ManIdWidth-1:0] m_axi_awid_o,
    output aln_maddr_t                  m_axi_awaddr_o,
    output logic       [           7:0] m_axi_awlen_o,
    output logic       [           2:0] m_axi_awsize_o,
    output logic       [           1:0] m_axi_awburst_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic       [ DataWidth-1:0] m_axi_wdata_o,
    output logic       [ DataBytes-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic       [ManIdWidth-1:0] m_axi_bid_i,
    input  logic       [           1:0] m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    output logic       [ManIdWidth-1:0] m_axi_arid_o,
    output aln_maddr_t                  m_axi_araddr_o,
    output logic       [           7:0] m_axi_arlen_o,
    output logic       [           2:0] m_axi_arsize_o,
    output logic       [           1:0] m_axi_arburst_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic       [ManIdWidth-1:0] m_axi_rid_i,
    input  logic       [ DataWidth-1:0] m_axi_rdata_i,
    input  logic       [           1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,

    // Mesh link, one flit per cycle each way
    output logic                    mesh_tx_valid_o,
    output aln_flit_t               mesh_tx_flit_o,
    input  logic      [VcCount-1:0] mesh_tx_credit_i,
    input  logic                    mesh_rx_valid_i,
    input  aln_flit_t               mesh_rx_flit_i,
    output logic      [VcCount-1:0] mesh_rx_credit_o,
    output logic                    mesh_link_up_o,
    input  logic                    mesh_link_up_i,

    // L2 line maintenance
    output logic        l2_req_valid_o,
    output aln_l2_req_t l2_req_o,
    input  logic        l2_req_ready_i,
    input  logic        l2_ack_valid_i,

    // Interrupts
    output logic [LocalCores-1:0] irq_o
);

  logic                                                 rst_n;

  // Core front end to mesh adapter
  logic             [    CoreSlots-1:0]                 fe_cmd_valid;
  aln_cmd_t         [    CoreSlots-1:0]                 fe_cmd;
  logic             [    CoreSlots-1:0]                 fe_cmd_ready;
  logic                                                 fe_result_valid;
  aln_result_t                                          fe_result;

  // Engine commands of the graph unit
  logic                                                 eng_cmd_valid;
  aln_cmd_t                                             eng_cmd;
  logic                                                 eng_cmd_ready;
  logic                                                 eng_result_valid;
  aln_result_t                                          eng_result;

  // Register access
  logic                                                 reg_req_valid;
  logic                                                 reg_req_write;
  logic             [             15:0]                 reg_req_addr;
  logic             [             63:0]                 reg_req_wdata;
  logic                                                 reg_req_ready;
  logic                                                 reg_rsp_valid;
  logic             [             63:0]                 reg_rsp_rdata;
  logic                                                 reg_rsp_error;

  aln_cfg_t                                             cfg;
  logic             [   LocalCores-1:0][          31:0] cq_head;
  logic             [   LocalCores-1:0][          31:0] cq_tail;
  logic                                                 err_pending;

  // Async completions
  logic                                                 cpl_valid;
  aln_result_t                                          cpl;
  logic                                                 cpl_ready;
  logic             [   LocalCores-1:0][ AsyncTags-1:0] cpl_free;
  logic                                                 wm_drop;

  // Home side of admission
  logic                                                 adm_cmd_valid;
  aln_cmd_t                                             adm_cmd;
  logic                                                 adm_credit_valid;
  aln_core_id_t                                         adm_credit;
  logic                                                 adm_credit_ready;
  logic                                                 adm_result_valid;
  aln_result_t                                          adm_result;
  logic                                                 adm_result_ready;
  logic                                                 adm_alloc_valid;
  aln_cmd_t                                             adm_alloc;
  logic                                                 adm_alloc_ready;
  logic                                                 graph_room;

  // Ordering table occupancy events
  logic                                                 ot_free_valid;
  aln_domain_t                                          ot_free_domain;
  logic                                                 ot_free_engine;
  logic                                                 ot_free_tracked;
  logic                                                 ot_free_take;
  logic                                                 ot_vacate;
  logic                                                 ot_vacate_take;
  aln_domain_t                                          ot_vacate_domain;
  logic                                                 ot_track_room;
  aln_gaddr_t                                           qm_watch_handle;
  aln_track_watch_t                                     ot_watch;
  aln_track_dep_t                                       qm_take_dep;
  aln_entry_deps_t                                      qm_entry_deps;
  logic                                                 ot_fault_valid;
  aln_gaddr_t                                           ot_fault_handle;
  logic                                                 qm_req_valid;
  aln_mem_req_t                                         qm_req;
  logic                                                 qm_req_ready;
  logic                                                 qm_rsp_valid;
  aln_mem_rsp_t                                         qm_rsp;
  logic                                                 qm_rsp_ready;
  logic                                                 ot_park_valid;
  logic                                                 ot_park_first;
  aln_domain_t                                          ot_park_domain;
  logic                                                 ot_unpark_valid;
  aln_domain_t                                          ot_unpark_domain;
  aln_dom_occ_t                                         ot_occupancy;

  // Ordering table results
  logic                                                 ot_result_valid;
  aln_result_t                                          ot_result;
  logic                                                 ot_result_ready;

  // Dispatch
  logic                                                 ot_disp_valid;
  aln_op_t                                              ot_disp;
  logic                                                 ot_disp_ready;
  logic                                                 ot_idle_valid;
  aln_gaddr_t                                           ot_idle_handle;
  logic             [     MissRegs-1:0]                 dc_hold_valid;
  logic             [     MissRegs-1:0][DcSetWidth-1:0] dc_hold_set;

  logic                                                 dc_exec_valid;
  aln_exec_t                                            dc_exec;
  logic                                                 dc_exec_ready;
  logic                                                 atomic_exec_ready;
  logic                                                 queue_exec_ready;
  logic                                                 graph_exec_ready;
  logic                                                 maint_exec_ready;
  aln_unit_e                                            exec_unit;

  // Execute results
  logic                                                 atomic_done_valid;
  aln_done_t                                            atomic_done;
  logic                                                 queue_done_valid;
  aln_done_t                                            queue_done;
  logic                                                 graph_done_valid;
  aln_done_t                                            graph_done;
  logic                                                 maint_done_valid;
  aln_done_t                                            maint_done;
  logic                                                 desc_done_valid;
  aln_done_t                                            desc_done;

  // Payload mover requests and completions
  logic                                                 queue_move_valid;
  aln_move_t                                            queue_move;
  logic                                                 queue_move_ready;
  logic                                                 graph_move_valid;
  aln_graph_job_t                                       graph_move;
  logic                                                 graph_move_ready;
  logic                                                 move_done_valid;
  aln_move_done_t                                       move_done;
  logic                                                 graph_move_done_valid;
  aln_move_done_t                                       graph_move_done;

  logic                                                 expect_valid;
  aln_expect_t                                          expect_req;
  logic                                                 expect_ready;
  logic                                                 expect_done_valid;
  aln_expect_done_t                                     expect_done;

  // Grants and data between the mover and the mesh adapter
  logic                                                 pm_grant_tx_valid;
  aln_grant_t                                           pm_grant_tx;
  logic                                                 pm_grant_tx_ready;
  logic                                                 pm_grant_rx_valid;
  aln_grant_t                                           pm_grant_rx;
  logic                                                 pm_grant_rx_ready;
  logic                                                 graph_grant_valid;
  aln_grant_t                                           graph_grant;
  logic                                                 graph_grant_ready;
  logic                                                 pm_data_tx_hdr_valid;
  aln_data_hdr_t                                        pm_data_tx_hdr;
  logic                                                 pm_data_tx_hdr_ready;
  logic                                                 pm_data_tx_beat_valid;
  aln_data_beat_t                                       pm_data_tx_beat;
  logic                                                 pm_data_tx_beat_ready;
  logic                                                 pm_data_rx_hdr_valid;
  aln_data_hdr_t                                        pm_data_rx_hdr;
  aln_tile_t                                            pm_data_rx_src;
  logic                                                 pm_data_rx_hdr_ready;
  logic                                                 pm_data_rx_beat_valid;
  aln_data_beat_t                                       pm_data_rx_beat;
  logic                                                 pm_data_rx_beat_ready;

  // Line maintenance requests
  logic                                                 graph_maint_valid;
  aln_maint_req_t                                       graph_maint;
  logic                                                 graph_maint_ready;
  logic                                                 graph_maint_done;
  logic                                                 queue_maint_valid;
  aln_maint_req_t                                       queue_maint;
  logic                                                 queue_maint_ready;
  logic                                                 queue_maint_done;

  // Watermark events
  logic                                                 wm_event_valid;
  logic             [ CoreIdxWidth-1:0]                 wm_event_core;
  aln_gaddr_t                                           wm_event_handle;

  // Memory port requesters
  logic             [MemRequesters-1:0]                 mem_req_valid;
  aln_mem_req_t     [MemRequesters-1:0]                 mem_req;
  logic             [MemRequesters-1:0]                 mem_req_ready;
  logic             [MemRequesters-1:0]                 mem_wdata_valid;
  aln_mem_wdata_t   [MemRequesters-1:0]                 mem_wdata;
  logic             [MemRequesters-1:0]                 mem_wdata_ready;
  logic             [MemRequesters-1:0]                 mem_rsp_valid;
  aln_mem_rsp_t     [MemRequesters-1:0]                 mem_rsp;
  logic             [MemRequesters-1:0]                 mem_rsp_ready;

  // Errors and counters
  logic             [   ErrSources-1:0]                 err_valid;
  aln_err_t         [   ErrSources-1:0]                 err;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [   ErrSources-1:0]                 err_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_lost_t                                            err_lost;
  aln_dom_evt_t                                         adm_dom_evt;

  // Reset
  aln_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The tile number is a strap, so we register it once and its compares in every unit start at a
  // clock edge, not behind the port's input delay. It may change only in reset, and the synchronizer
  // keeps the engine in reset for two edges after the input, by which time the register has it.
  aln_tile_t tile_q;

  always_ff @(posedge clk_i) begin
    tile_q <= tile_id_i;
  end

  // Core front end
  aln_core_fe u_core_fe (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tile_id_i          (tile_q),
      .cfg_i              (cfg),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awprot_i     (s_axi_awprot_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arsize_i     (s_axi_arsize_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_arprot_i     (s_axi_arprot_i),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .cmd_valid_o        (fe_cmd_valid),
      .cmd_o              (fe_cmd),
      .cmd_ready_i        (fe_cmd_ready),
      .result_valid_i     (fe_result_valid),
      .result_i           (fe_result),
      .eng_cmd_valid_i    (eng_cmd_valid),
      .eng_cmd_i          (eng_cmd),
      .eng_cmd_ready_o    (eng_cmd_ready),
      .eng_result_valid_o (eng_result_valid),
      .eng_result_o       (eng_result),
      .expect_valid_o     (expect_valid),
      .expect_o           (expect_req),
      .expect_ready_i     (expect_ready),
      .expect_done_valid_i(expect_done_valid),
      .expect_done_i      (expect_done),
      .cpl_valid_o        (cpl_valid),
      .cpl_o              (cpl),
      .cpl_ready_i        (cpl_ready),
      .cpl_free_i         (cpl_free),
      .reg_req_valid_o    (reg_req_valid),
      .reg_req_write_o    (reg_req_write),
      .reg_req_addr_o     (reg_req_addr),
      .reg_req_wdata_o    (reg_req_wdata),
      .reg_req_ready_i    (reg_req_ready),
      .reg_rsp_valid_i    (reg_rsp_valid),
      .reg_rsp_rdata_i    (reg_rsp_rdata),
      .reg_rsp_error_i    (reg_rsp_error),
      .err_valid_o        (err_valid[0]),
      .err_o              (err[0])
  );

  // Mesh adapter
  aln_mesh_adapter u_mesh_adapter (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tile_id_i           (tile_q),
      .mesh_tx_valid_o     (mesh_tx_valid_o),
      .mesh_tx_flit_o      (mesh_tx_flit_o),
      .mesh_tx_credit_i    (mesh_tx_credit_i),
      .mesh_rx_valid_i     (mesh_rx_valid_i),
      .mesh_rx_flit_i      (mesh_rx_flit_i),
      .mesh_rx_credit_o    (mesh_rx_credit_o),
      .mesh_link_up_o      (mesh_link_up_o),
      .mesh_link_up_i      (mesh_link_up_i),
      .fe_cmd_valid_i      (fe_cmd_valid),
      .fe_cmd_i            (fe_cmd),
      .fe_cmd_ready_o      (fe_cmd_ready),
      .fe_result_valid_o   (fe_result_valid),
      .fe_result_o         (fe_result),
      .adm_cmd_valid_o     (adm_cmd_valid),
      .adm_cmd_o           (adm_cmd),
      .adm_credit_valid_i  (adm_credit_valid),
      .adm_credit_i        (adm_credit),
      .adm_credit_ready_o  (adm_credit_ready),
      .adm_result_valid_i  (adm_result_valid),
      .adm_result_i        (adm_result),
      .adm_result_ready_o  (adm_result_ready),
      .ot_result_valid_i   (ot_result_valid),
      .ot_result_i         (ot_result),
      .ot_result_ready_o   (ot_result_ready),
      .grant_tx_valid_i    (pm_grant_tx_valid),
      .grant_tx_i          (pm_grant_tx),
      .grant_tx_ready_o    (pm_grant_tx_ready),
      .grant_rx_valid_o    (pm_grant_rx_valid),
      .grant_rx_o          (pm_grant_rx),
      .grant_rx_ready_i    (pm_grant_rx_ready),
      .eng_grant_valid_o   (graph_grant_valid),
      .eng_grant_o         (graph_grant),
      .eng_grant_ready_i   (graph_grant_ready),
      .data_tx_hdr_valid_i (pm_data_tx_hdr_valid),
      .data_tx_hdr_i       (pm_data_tx_hdr),
      .data_tx_hdr_ready_o (pm_data_tx_hdr_ready),
      .data_tx_beat_valid_i(pm_data_tx_beat_valid),
      .data_tx_beat_i      (pm_data_tx_beat),
      .data_tx_beat_ready_o(pm_data_tx_beat_ready),
      .data_rx_hdr_valid_o (pm_data_rx_hdr_valid),
      .data_rx_hdr_o       (pm_data_rx_hdr),
      .data_rx_src_o       (pm_data_rx_src),
      .data_rx_hdr_ready_i (pm_data_rx_hdr_ready),
      .data_rx_beat_valid_o(pm_data_rx_beat_valid),
      .data_rx_beat_o      (pm_data_rx_beat),
      .data_rx_beat_ready_i(pm_data_rx_beat_ready),
      .err_valid_o         (err_valid[1]),
      .err_o               (err[1]),
      .err_ready_i         (err_ready[1])
  );

  // Admission and protection
  aln_admission u_admission (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tile_id_i      (tile_q),
      .cfg_i          (cfg),
      .cmd_valid_i    (adm_cmd_valid),
      .cmd_i          (adm_cmd),
      .credit_valid_o (adm_credit_valid),
      .credit_o       (adm_credit),
      .credit_ready_i (adm_credit_ready),
      .result_valid_o (adm_result_valid),
      .result_o       (adm_result),
      .result_ready_i (adm_result_ready),
      .alloc_valid_o  (adm_alloc_valid),
      .alloc_o        (adm_alloc),
      .alloc_ready_i  (adm_alloc_ready),
      .free_valid_i   (ot_free_valid),
      .free_domain_i  (ot_free_domain),
      .free_engine_i  (ot_free_engine),
      .free_tracked_i (ot_free_tracked),
      .free_take_i    (ot_free_take),
      .vacate_i       (ot_vacate),
      .vacate_take_i  (ot_vacate_take),
      .vacate_domain_i(ot_vacate_domain),
      .park_valid_i   (ot_park_valid),
      .park_first_i   (ot_park_first),
      .park_domain_i  (ot_park_domain),
      .unpark_valid_i (ot_unpark_valid),
      .unpark_domain_i(ot_unpark_domain),
      .graph_room_i   (graph_room),
      .dom_evt_o      (adm_dom_evt),
      .err_valid_o    (err_valid[2]),
      .err_o          (err[2])
  );

  // Ordering table
  aln_order_table u_order_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .quota_i            (cfg.quota),
      .alloc_valid_i      (adm_alloc_valid),
      .alloc_i            (adm_alloc),
      .alloc_ready_o      (adm_alloc_ready),
      .free_valid_o       (ot_free_valid),
      .free_domain_o      (ot_free_domain),
      .free_engine_o      (ot_free_engine),
      .free_tracked_o     (ot_free_tracked),
      .free_take_o        (ot_free_take),
      .vacate_o           (ot_vacate),
      .vacate_take_o      (ot_vacate_take),
      .vacate_domain_o    (ot_vacate_domain),
      .park_valid_o       (ot_park_valid),
      .park_first_o       (ot_park_first),
      .park_domain_o      (ot_park_domain),
      .unpark_valid_o     (ot_unpark_valid),
      .unpark_domain_o    (ot_unpark_domain),
      .occupancy_o        (ot_occupancy),
      .disp_valid_o       (ot_disp_valid),
      .disp_o             (ot_disp),
      .disp_ready_i       (ot_disp_ready),
      .idle_valid_o       (ot_idle_valid),
      .idle_handle_o      (ot_idle_handle),
      .hold_valid_i       (dc_hold_valid),
      .hold_set_i         (dc_hold_set),
      .atomic_done_valid_i(atomic_done_valid),
      .atomic_done_i      (atomic_done),
      .queue_done_valid_i (queue_done_valid),
      .queue_done_i       (queue_done),
      .graph_done_valid_i (graph_done_valid),
      .graph_done_i       (graph_done),
      .maint_done_valid_i (maint_done_valid),
      .maint_done_i       (maint_done),
      .desc_done_valid_i  (desc_done_valid),
      .desc_done_i        (desc_done),
      .move_done_valid_i  (move_done_valid),
      .move_done_i        (move_done),
      .result_valid_o     (ot_result_valid),
      .result_o           (ot_result),
      .result_ready_i     (ot_result_ready),
      .track_room_o       (ot_track_room),
      .watch_handle_i     (qm_watch_handle),
      .watch_o            (ot_watch),
      .take_dep_i         (qm_take_dep),
      .entry_deps_i       (qm_entry_deps),
      .queue_req_valid_i  (qm_req_valid),
      .queue_req_i        (qm_req),
      .queue_req_ready_o  (qm_req_ready),
      .mem_req_valid_o    (mem_req_valid[MEMREQ_QUEUE]),
      .mem_req_o          (mem_req[MEMREQ_QUEUE]),
      .mem_req_ready_i    (mem_req_ready[MEMREQ_QUEUE]),
      .mem_rsp_valid_i    (mem_rsp_valid[MEMREQ_QUEUE]),
      .mem_rsp_i          (mem_rsp[MEMREQ_QUEUE]),
      .mem_rsp_ready_o    (mem_rsp_ready[MEMREQ_QUEUE]),
      .queue_rsp_valid_o  (qm_rsp_valid),
      .queue_rsp_o        (qm_rsp),
      .queue_rsp_ready_i  (qm_rsp_ready),
      .fault_valid_o      (ot_fault_valid),
      .fault_handle_o     (ot_fault_handle),
      .err_valid_o        (err_valid[10]),
      .err_o              (err[10])
  );

  // Descriptor cache
  aln_desc_cache u_desc_cache (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tile_id_i           (tile_q),
      .disp_valid_i        (ot_disp_valid),
      .disp_i              (ot_disp),
      .disp_ready_o        (ot_disp_ready),
      .idle_valid_i        (ot_idle_valid),
      .idle_handle_i       (ot_idle_handle),
      .track_fault_valid_i (ot_fault_valid),
      .track_fault_handle_i(ot_fault_handle),
      .hold_valid_o        (dc_hold_valid),
      .hold_set_o          (dc_hold_set),
      .exec_valid_o        (dc_exec_valid),
      .exec_o              (dc_exec),
      .exec_ready_i        (dc_exec_ready),
      .atomic_done_valid_i (atomic_done_valid),
      .atomic_done_i       (atomic_done),
      .queue_done_valid_i  (queue_done_valid),
      .queue_done_i        (queue_done),
      .done_valid_o        (desc_done_valid),
      .done_o              (desc_done),
      .mem_req_valid_o     (mem_req_valid[MEMREQ_DESC]),
      .mem_req_o           (mem_req[MEMREQ_DESC]),
      .mem_req_ready_i     (mem_req_ready[MEMREQ_DESC]),
      .mem_wdata_valid_o   (mem_wdata_valid[MEMREQ_DESC]),
      .mem_wdata_o         (mem_wdata[MEMREQ_DESC]),
      .mem_wdata_ready_i   (mem_wdata_ready[MEMREQ_DESC]),
      .mem_rsp_valid_i     (mem_rsp_valid[MEMREQ_DESC]),
      .mem_rsp_i           (mem_rsp[MEMREQ_DESC]),
      .mem_rsp_ready_o     (mem_rsp_ready[MEMREQ_DESC]),
      .err_valid_o         (err_valid[3]),
      .err_o               (err[3])
  );

  // Execute unit select
  assign exec_unit = unit_of(dc_exec.op.cmd.opcode);

  always_comb begin
    unique case (exec_unit)
      UNIT_ATOMIC: dc_exec_ready = atomic_exec_ready;
      UNIT_QUEUE:  dc_exec_ready = queue_exec_ready;
      UNIT_GRAPH:  dc_exec_ready = graph_exec_ready;
      UNIT_MAINT:  dc_exec_ready = maint_exec_ready;
      default:     dc_exec_ready = 1'b0;
    endcase
  end

  // Atomic sequencer
  aln_atomic_seq u_atomic_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .exec_valid_i     (dc_exec_valid && exec_unit == UNIT_ATOMIC),
      .exec_i           (dc_exec),
      .exec_ready_o     (atomic_exec_ready),
      .done_valid_o     (atomic_done_valid),
      .done_o           (atomic_done),
      .mem_req_valid_o  (mem_req_valid[MEMREQ_ATOMIC]),
      .mem_req_o        (mem_req[MEMREQ_ATOMIC]),
      .mem_req_ready_i  (mem_req_ready[MEMREQ_ATOMIC]),
      .mem_wdata_valid_o(mem_wdata_valid[MEMREQ_ATOMIC]),
      .mem_wdata_o      (mem_wdata[MEMREQ_ATOMIC]),
      .mem_wdata_ready_i(mem_wdata_ready[MEMREQ_ATOMIC]),
      .mem_rsp_valid_i  (mem_rsp_valid[MEMREQ_ATOMIC]),
      .mem_rsp_i        (mem_rsp[MEMREQ_ATOMIC]),
      .mem_rsp_ready_o  (mem_rsp_ready[MEMREQ_ATOMIC]),
      .err_valid_o      (err_valid[4]),
      .err_o            (err[4])
  );

  // Queue manager
  aln_queue_mgr u_queue_mgr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .exec_valid_i     (dc_exec_valid && exec_unit == UNIT_QUEUE),
      .exec_i           (dc_exec),
      .exec_ready_o     (queue_exec_ready),
      .done_valid_o     (queue_done_valid),
      .done_o           (queue_done),
      .track_room_i     (ot_track_room),
      .watch_handle_o   (qm_watch_handle),
      .watch_i          (ot_watch),
      .take_dep_o       (qm_take_dep),
      .entry_deps_o     (qm_entry_deps),
      .move_valid_o     (queue_move_valid),
      .move_o           (queue_move),
      .move_ready_i     (queue_move_ready),
      .maint_valid_o    (queue_maint_valid),
      .maint_o          (queue_maint),
      .maint_ready_i    (queue_maint_ready),
      .maint_done_i     (queue_maint_done),
      .wm_valid_o       (wm_event_valid),
      .wm_core_o        (wm_event_core),
      .wm_handle_o      (wm_event_handle),
      .mem_req_valid_o  (qm_req_valid),
      .mem_req_o        (qm_req),
      .mem_req_ready_i  (qm_req_ready),
      .mem_wdata_valid_o(mem_wdata_valid[MEMREQ_QUEUE]),
      .mem_wdata_o      (mem_wdata[MEMREQ_QUEUE]),
      .mem_wdata_ready_i(mem_wdata_ready[MEMREQ_QUEUE]),
      .mem_rsp_valid_i  (qm_rsp_valid),
      .mem_rsp_i        (qm_rsp),
      .mem_rsp_ready_o  (qm_rsp_ready),
      .err_valid_o      (err_valid[5]),
      .err_o            (err[5])
  );

  // Payload mover
  aln_payload_mover u_payload_mover (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tile_id_i           (tile_q),
      .cfg_i               (cfg),
      .queue_move_valid_i  (queue_move_valid),
      .queue_move_i        (queue_move),
      .queue_move_ready_o  (queue_move_ready),
      .graph_move_valid_i  (graph_move_valid),
      .graph_move_i        (graph_move),
      .graph_move_ready_o  (graph_move_ready),
      .move_done_valid_o   (move_done_valid),
      .move_done_o         (move_done),
      .graph_done_valid_o  (graph_move_done_valid),
      .graph_done_o        (graph_move_done),
      .expect_valid_i      (expect_valid),
      .expect_i            (expect_req),
      .expect_ready_o      (expect_ready),
      .expect_done_valid_o (expect_done_valid),
      .expect_done_o       (expect_done),
      .grant_tx_valid_o    (pm_grant_tx_valid),
      .grant_tx_o          (pm_grant_tx),
      .grant_tx_ready_i    (pm_grant_tx_ready),
      .grant_rx_valid_i    (pm_grant_rx_valid),
      .grant_rx_i          (pm_grant_rx),
      .grant_rx_ready_o    (pm_grant_rx_ready),
      .data_tx_hdr_valid_o (pm_data_tx_hdr_valid),
      .data_tx_hdr_o       (pm_data_tx_hdr),
      .data_tx_hdr_ready_i (pm_data_tx_hdr_ready),
      .data_tx_beat_valid_o(pm_data_tx_beat_valid),
      .data_tx_beat_o      (pm_data_tx_beat),
      .data_tx_beat_ready_i(pm_data_tx_beat_ready),
      .data_rx_hdr_valid_i (pm_data_rx_hdr_valid),
      .data_rx_hdr_i       (pm_data_rx_hdr),
      .data_rx_src_i       (pm_data_rx_src),
      .data_rx_hdr_ready_o (pm_data_rx_hdr_ready),
      .data_rx_beat_valid_i(pm_data_rx_beat_valid),
      .data_rx_beat_i      (pm_data_rx_beat),
      .data_rx_beat_ready_o(pm_data_rx_beat_ready),
      .mem_req_valid_o     (mem_req_valid[MEMREQ_MOVER]),
      .mem_req_o           (mem_req[MEMREQ_MOVER]),
      .mem_req_ready_i     (mem_req_ready[MEMREQ_MOVER]),
      .mem_wdata_valid_o   (mem_wdata_valid[MEMREQ_MOVER]),
      .mem_wdata_o         (mem_wdata[MEMREQ_MOVER]),
      .mem_wdata_ready_i   (mem_wdata_ready[MEMREQ_MOVER]),
      .mem_rsp_valid_i     (mem_rsp_valid[MEMREQ_MOVER]),
      .mem_rsp_i           (mem_rsp[MEMREQ_MOVER]),
      .mem_rsp_ready_o     (mem_rsp_ready[MEMREQ_MOVER]),
      .err_valid_o         (err_valid[6]),
      .err_o               (err[6]),
      .err_ready_i         (err_ready[6]),
      .err_lost_o          (err_lost)
  );

  // Graph copy
  aln_graph_copy u_graph_copy (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tile_id_i         (tile_q),
      .cfg_i             (cfg),
      .exec_valid_i      (dc_exec_valid && exec_unit == UNIT_GRAPH),
      .exec_i            (dc_exec),
      .exec_ready_o      (graph_exec_ready),
      .done_valid_o      (graph_done_valid),
      .done_o            (graph_done),
      .room_o            (graph_room),
      .eng_cmd_valid_o   (eng_cmd_valid),
      .eng_cmd_o         (eng_cmd),
      .eng_cmd_ready_i   (eng_cmd_ready),
      .eng_result_valid_i(eng_result_valid),
      .eng_result_i      (eng_result),
      .grant_valid_i     (graph_grant_valid),
      .grant_i           (graph_grant),
      .grant_ready_o     (graph_grant_ready),
      .move_valid_o      (graph_move_valid),
      .move_o            (graph_move),
      .move_ready_i      (graph_move_ready),
      .move_done_valid_i (graph_move_done_valid),
      .move_done_i       (graph_move_done),
      .maint_valid_o     (graph_maint_valid),
      .maint_o           (graph_maint),
      .maint_ready_i     (graph_maint_ready),
      .maint_done_i      (graph_maint_done),
      .mem_req_valid_o   (mem_req_valid[MEMREQ_GRAPH]),
      .mem_req_o         (mem_req[MEMREQ_GRAPH]),
      .mem_req_ready_i   (mem_req_ready[MEMREQ_GRAPH]),
      .mem_wdata_valid_o (mem_wdata_valid[MEMREQ_GRAPH]),
      .mem_wdata_o       (mem_wdata[MEMREQ_GRAPH]),
      .mem_wdata_ready_i (mem_wdata_ready[MEMREQ_GRAPH]),
      .mem_rsp_valid_i   (mem_rsp_valid[MEMREQ_GRAPH]),
      .mem_rsp_i         (mem_rsp[MEMREQ_GRAPH]),
      .mem_rsp_ready_o   (mem_rsp_ready[MEMREQ_GRAPH]),
      .err_valid_o       (err_valid[7]),
      .err_o             (err[7])
  );

  // Near-cache maintenance
  aln_cache_maint u_cache_maint (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .exec_valid_i  (dc_exec_valid && exec_unit == UNIT_MAINT),
      .exec_i        (dc_exec),
      .exec_ready_o  (maint_exec_ready),
      .done_valid_o  (maint_done_valid),
      .done_o        (maint_done),
      .graph_valid_i (graph_maint_valid),
      .graph_i       (graph_maint),
      .graph_ready_o (graph_maint_ready),
      .graph_done_o  (graph_maint_done),
      .queue_valid_i (queue_maint_valid),
      .queue_i       (queue_maint),
      .queue_ready_o (queue_maint_ready),
      .queue_done_o  (queue_maint_done),
      .l2_req_valid_o(l2_req_valid_o),
      .l2_req_o      (l2_req_o),
      .l2_req_ready_i(l2_req_ready_i),
      .l2_ack_valid_i(l2_ack_valid_i)
  );

  // Memory port
  aln_mem_port u_mem_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .req_valid_i    (mem_req_valid),
      .req_i          (mem_req),
      .req_ready_o    (mem_req_ready),
      .wdata_valid_i  (mem_wdata_valid),
      .wdata_i        (mem_wdata),
      .wdata_ready_o  (mem_wdata_ready),
      .rsp_valid_o    (mem_rsp_valid),
      .rsp_o          (mem_rsp),
      .rsp_ready_i    (mem_rsp_ready),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // Completion queues and interrupts
  aln_notify u_notify (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .tile_id_i        (tile_q),
      .cfg_i            (cfg),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .cpl_ready_o      (cpl_ready),
      .cpl_free_o       (cpl_free),
      .wm_valid_i       (wm_event_valid),
      .wm_core_i        (wm_event_core),
      .wm_handle_i      (wm_event_handle),
      .wm_drop_o        (wm_drop),
      .cq_head_i        (cq_head),
      .cq_tail_o        (cq_tail),
      .err_pending_i    (err_pending),
      .err_valid_o      (err_valid[8]),
      .err_o            (err[8]),
      .evt_err_valid_o  (err_valid[9]),
      .evt_err_o        (err[9]),
      .mem_req_valid_o  (mem_req_valid[MEMREQ_NOTIFY]),
      .mem_req_o        (mem_req[MEMREQ_NOTIFY]),
      .mem_req_ready_i  (mem_req_ready[MEMREQ_NOTIFY]),
      .mem_wdata_valid_o(mem_wdata_valid[MEMREQ_NOTIFY]),
      .mem_wdata_o      (mem_wdata[MEMREQ_NOTIFY]),
      .mem_wdata_ready_i(mem_wdata_ready[MEMREQ_NOTIFY]),
      .mem_rsp_valid_i  (mem_rsp_valid[MEMREQ_NOTIFY]),
      .mem_rsp_i        (mem_rsp[MEMREQ_NOTIFY]),
      .mem_rsp_ready_o  (mem_rsp_ready[MEMREQ_NOTIFY]),
      .irq_o            (irq_o)
  );

  // Registers, error log and counters
  aln_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (reg_req_valid),
      .req_write_i  (reg_req_write),
      .req_addr_i   (reg_req_addr),
      .req_wdata_i  (reg_req_wdata),
      .req_ready_o  (reg_req_ready),
      .rsp_valid_o  (reg_rsp_valid),
      .rsp_rdata_o  (reg_rsp_rdata),
      .rsp_error_o  (reg_rsp_error),
      .cfg_o        (cfg),
      .cq_head_o    (cq_head),
      .cq_tail_i    (cq_tail),
      .err_valid_i  (err_valid),
      .err_i        (err),
      .err_ready_o  (err_ready),
      .err_lost_i   (err_lost),
      .err_pending_o(err_pending),
      .wm_drop_i    (wm_drop),
      .dom_evt_i    (adm_dom_evt),
      .occupancy_i  (ot_occupancy)
  );

endmodule
