// Link credit properties of the mesh adapter proof, bound into the unit bench
//
// The partner's view is kept from the adapter's own ports, as in the proof: the flits it may still
// send us, and our flits that it has not yet returned a credit for. After reset and after a fall
// of its link-up the partner has forgotten both and owes us its whole buffer. The bench's link can
// deliver credits before it shows the link up, so credits are counted while the link is down. The
// adapter clears its credits two cycles after a fall, through its synchronizer, and in those two
// cycles the flits and credits it sends reach a partner in reset and are not counted.
module aln_mesh_credit_props
  import aln_pkg::*;
#(
  parameter int unsigned CountWidth = 6,
  parameter int unsigned LinkCreditWidth = $clog2(RxBufferFlits + 1)
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input logic                                      mesh_tx_valid_o,
  input aln_flit_t                                 mesh_tx_flit_o,
  input logic      [VcCount-1:0]                   mesh_tx_credit_i,
  input logic                                      mesh_rx_valid_i,
  input aln_flit_t                                 mesh_rx_flit_i,
  input logic      [VcCount-1:0]                   mesh_rx_credit_o,
  input logic                                      mesh_link_up_i,
  input logic      [VcCount-1:0][LinkCreditWidth-1:0] link_credit
);

  `include "aln_assert.svh"

  logic [VcCount-1:0][CountWidth-1:0] may_send_q, owes_q;
  logic past_valid_q, link_up_q, link_fall, lag;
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
      may_send_q   <= '0;
      owes_q       <= '0;
      past_valid_q <= 1'b0;
      link_up_q    <= 1'b0;
    end else if (link_fall) begin
      may_send_q <= '0;
      owes_q     <= {VcCount{CountWidth'(RxBufferFlits)}};
      link_up_q  <= 1'b0;
    end else if (!lag) begin
      link_up_q <= mesh_link_up_i;
      past_valid_q <= 1'b1;
      for (int c = 0; c < VcCount; c++) begin
        may_send_q[c] <= may_send_q[c] + CountWidth'(mesh_rx_credit_o[c])
                         - CountWidth'(mesh_rx_valid_i && mesh_rx_flit_i.vc == aln_vc_e'(c));
        owes_q[c] <= owes_q[c] + CountWidth'(RxBufferFlits) * CountWidth'(!past_valid_q)
                     + CountWidth'(mesh_tx_valid_o && mesh_tx_flit_o.vc == aln_vc_e'(c))
                     - CountWidth'(mesh_tx_credit_i[c]);
      end
    end
  end

  for (genvar c = 0; c < VcCount; c++) begin : gen_class
    `ALN_ASSERT(PartnerMaySendRange_A, past_valid_q |-> 32'(may_send_q[c]) <= RxBufferFlits)
    `ALN_ASSERT(PartnerOwesRange_A, past_valid_q |-> 32'(owes_q[c]) <= RxBufferFlits)
    `ALN_ASSERT(CreditsAgree_A,
                past_valid_q && !lag |-> 32'(owes_q[c]) + 32'(link_credit[c])
                + 32'(mesh_tx_valid_o && mesh_tx_flit_o.vc == aln_vc_e'(c)) == RxBufferFlits)
    `ALN_ASSERT(NoCreditInLag_A, lag |-> !mesh_tx_credit_i[c])
  end

  // A partner stays down until the adapter has cleared its credits
  `ALN_ASSERT(DownThroughLag_A, lag |-> !mesh_link_up_i)

endmodule

bind aln_mesh_adapter aln_mesh_credit_props u_credit_props (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .mesh_tx_valid_o (mesh_tx_valid_o),
  .mesh_tx_flit_o  (mesh_tx_flit_o),
  .mesh_tx_credit_i(mesh_tx_credit_i),
  .mesh_rx_valid_i (mesh_rx_valid_i),
  .mesh_rx_flit_i  (mesh_rx_flit_i),
  .mesh_rx_credit_o(mesh_rx_credit_o),
  .mesh_link_up_i  (mesh_link_up_i),
  .link_credit     (u_tx.link_credit_q)
);
