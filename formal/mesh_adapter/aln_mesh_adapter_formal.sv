// Mesh adapter with a link partner that keeps to the credit protocol
module aln_mesh_adapter_formal
  import aln_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [  VcCount-1:0] mesh_tx_credit_i,
    input logic                           mesh_rx_valid_i,
    input aln_flit_t                      mesh_rx_flit_i,
    input logic                           mesh_link_up_i,
    input logic           [CoreSlots-1:0] fe_cmd_valid_i,
    input aln_cmd_t       [CoreSlots-1:0] fe_cmd_i,
    input logic                           adm_credit_valid_i,
    input aln_core_id_t                   adm_credit_i,
    input logic                           adm_result_valid_i,
    input aln_result_t                    adm_result_i,
    input logic                           ot_result_valid_i,
    input aln_result_t                    ot_result_i,
    input logic                           grant_tx_valid_i,
    input aln_grant_t                     grant_tx_i,
    input logic                           grant_rx_ready_i,
    input logic                           eng_grant_ready_i,
    input logic                           data_tx_hdr_valid_i,
    input aln_data_hdr_t                  data_tx_hdr_i,
    input logic                           data_tx_beat_valid_i,
    input aln_data_beat_t                 data_tx_beat_i,
    input logic                           data_rx_hdr_ready_i,
    input logic                           data_rx_beat_ready_i,
    input logic                           err_ready_i
);

  localparam int unsigned CountWidth = 6;

  logic mesh_tx_valid, mesh_link_up;
  aln_flit_t mesh_tx_flit;
  logic [VcCount-1:0] mesh_rx_credit;
  logic [VcCount-1:0][CountWidth-1:0] partner_may_send_q, partner_owes_q;
  logic past_valid_q;

  aln_mesh_adapter u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tile_id_i           ('0),
      .mesh_tx_valid_o     (mesh_tx_valid),
      .mesh_tx_flit_o      (mesh_tx_flit),
      .mesh_tx_credit_i    (mesh_tx_credit_i),
      .mesh_rx_valid_i     (mesh_rx_valid_i),
      .mesh_rx_flit_i      (mesh_rx_flit_i),
      .mesh_rx_credit_o    (mesh_rx_credit),
      .mesh_link_up_o      (mesh_link_up),
      .mesh_link_up_i      (mesh_link_up_i),
      .fe_cmd_valid_i      (fe_cmd_valid_i),
      .fe_cmd_i            (fe_cmd_i),
      .fe_cmd_ready_o      (),
      .fe_result_valid_o   (),
      .fe_result_o         (),
      .adm_cmd_valid_o     (),
      .adm_cmd_o           (),
      .adm_credit_valid_i  (adm_credit_valid_i),
      .adm_credit_i        (adm_credit_i),
      .adm_credit_ready_o  (),
      .adm_result_valid_i  (adm_result_valid_i),
      .adm_result_i        (adm_result_i),
      .adm_result_ready_o  (),
      .ot_result_valid_i   (ot_result_valid_i),
      .ot_result_i         (ot_result_i),
      .ot_result_ready_o   (),
      .grant_tx_valid_i    (grant_tx_valid_i),
      .grant_tx_i          (grant_tx_i),
      .grant_tx_ready_o    (),
      .grant_rx_valid_o    (),
      .grant_rx_o          (),
      .grant_rx_ready_i    (grant_rx_ready_i),
      .eng_grant_valid_o   (),
      .eng_grant_o         (),
      .eng_grant_ready_i   (eng_grant_ready_i),
      .data_tx_hdr_valid_i (data_tx_hdr_valid_i),
      .data_tx_hdr_i       (data_tx_hdr_i),
      .data_tx_hdr_ready_o (),
      .data_tx_beat_valid_i(data_tx_beat_valid_i),
      .data_tx_beat_i      (data_tx_beat_i),
      .data_tx_beat_ready_o(),
      .data_rx_hdr_valid_o (),
      .data_rx_hdr_o       (),
      .data_rx_src_o       (),
      .data_rx_hdr_ready_i (data_rx_hdr_ready_i),
      .data_rx_beat_valid_o(),
      .data_rx_beat_o      (),
      .data_rx_beat_ready_i(data_rx_beat_ready_i),
      .err_valid_o         (),
      .err_o               (),
      .err_ready_i         (err_ready_i)
  );

  // Proofs start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  // Partner bookkeeping: credits it holds for us, and flits of ours it has not yet freed. After
  // reset and after a fall of its link-up the partner has forgotten both and owes us its full
  // buffer. Its credits may reach us before its link-up does. The adapter clears its credits two
  // cycles after the fall, through its synchronizer, and in those two cycles (lag) the partner
  // stays in reset, so what the adapter sends then is lost and not counted.
  logic link_up_q, link_fall, lag;
  logic [1:0] fall_q;

  assign link_fall = link_up_q && !mesh_link_up_i;
  assign lag = |fall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fall_q <= '0;
    end else begin
      fall_q <= {fall_q[0], link_fall};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_may_send_q <= '0;
      partner_owes_q     <= '0;
      past_valid_q       <= 1'b0;
      link_up_q          <= 1'b0;
    end else if (link_fall) begin
      partner_may_send_q <= '0;
      partner_owes_q     <= {VcCount{CountWidth'(RxBufferFlits)}};
      link_up_q          <= 1'b0;
    end else if (!lag) begin
      past_valid_q <= 1'b1;
      link_up_q    <= mesh_link_up_i;
      for (int c = 0; c < VcCount; c++) begin
        partner_may_send_q[c] <= partner_may_send_q[c] + CountWidth'(mesh_rx_credit[c])
                                 - CountWidth'(mesh_rx_valid_i && mesh_rx_flit_i.vc == aln_vc_e'(c));
        partner_owes_q[c] <= partner_owes_q[c] + CountWidth'(RxBufferFlits)
                             * CountWidth'(!past_valid_q)
                             + CountWidth'(mesh_tx_valid && mesh_tx_flit.vc == aln_vc_e'(c))
                             - CountWidth'(mesh_tx_credit_i[c]);
      end
    end
  end

  always_comb begin
    assume (!mesh_rx_valid_i || mesh_rx_flit_i.vc != 2'd3);
    for (int c = 0; c < VcCount; c++) begin
      if (mesh_rx_valid_i && mesh_rx_flit_i.vc == aln_vc_e'(c)) begin
        assume (mesh_link_up_i && partner_may_send_q[c] != '0);
      end
      if (mesh_tx_credit_i[c]) begin
        assume (past_valid_q && !link_fall && !lag && partner_owes_q[c] != '0);
      end
    end
    if (lag) begin
      assume (!mesh_link_up_i);
    end
  end

  // The partner's view and ours agree on every credit
  always_comb begin
    if (rst_ni && past_valid_q && !lag) begin
      for (int c = 0; c < VcCount; c++) begin
        assert (32'(partner_may_send_q[c]) <= RxBufferFlits);
        assert (32'(partner_owes_q[c]) <= RxBufferFlits);
        // A flit in the output register has left the counter but is not yet owed
        assert (32'(partner_owes_q[c]) + 32'(u_dut.u_tx.link_credit_q[c])
                + 32'(mesh_tx_valid && mesh_tx_flit.vc == aln_vc_e'(c)) == RxBufferFlits);
      end
    end
  end

  // Both ends reach a full credit count on every class within the bound
  logic all_full;

  always_comb begin
    all_full = 1'b1;
    for (int c = 0; c < VcCount; c++) begin
      if (32'(partner_may_send_q[c]) != RxBufferFlits
          || 32'(u_dut.u_tx.link_credit_q[c]) != RxBufferFlits) begin
        all_full = 1'b0;
      end
    end
    if (rst_ni) begin
      cover (all_full);
    end
  end

endmodule
