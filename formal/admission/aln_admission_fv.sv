// Proof harness for the admission arbiter at the tiny size
module aln_admission_fv
  import aln_pkg::*;
(
    input logic                                       clk_i,
    input logic        [Domains-1:0][WeightWidth-1:0] weight_i,
    input logic        [Domains-1:0][ QuotaWidth-1:0] quota_i,
    input logic                                       set_valid_i,
    input logic        [        1:0]                  set_index_i,
    input logic        [        1:0]                  set_class_i,
    input logic                                       set_graph_i,
    input logic                                       set_take_i,
    input logic                                       graph_room_i,
    input logic                                       start_allow_i,
    input logic                                       free_valid_i,
    input aln_domain_t                                free_domain_i,
    input logic                                       free_engine_i,
    input logic                                       free_take_i,
    input logic                                       park_valid_i,
    input aln_domain_t                                park_domain_i,
    input logic                                       unpark_valid_i,
    input aln_domain_t                                unpark_domain_i,
    input logic        [Domains-1:0][            2:0] part_i
);

  localparam int unsigned Sources = 3;
  localparam int unsigned TableEntries = 4;
  localparam int unsigned Classes = Domains + 1;

  logic rst_n;
  logic init_q = 1'b1;

  // Reset for the first cycle
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [1:0] inflight;
  logic commit_stage, grant_valid;
  logic [1:0] grant_index;
  logic [Domains-1:0] grant_evt, waiting, active;

  aln_admission_arb #(
      .Sources     (Sources),
      .NumDomains  (Domains),
      .TableEntries(TableEntries),
      .GroupSize   (2),
      .TakeLimit   (2)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .weight_i       (weight_i),
      .quota_i        (quota_i),
      .set_valid_i    (set_valid_i),
      .set_index_i    (set_index_i),
      .set_class_i    (set_class_i),
      .set_graph_i    (set_graph_i),
      .set_take_i     (set_take_i),
      .graph_room_i   (graph_room_i),
      .start_allow_i  (start_allow_i),
      .free_valid_i   (free_valid_i),
      .free_domain_i  (free_domain_i),
      .free_engine_i  (free_engine_i),
      .free_tracked_i (1'b0),
      .free_take_i    (free_take_i),
      .vacate_i       (1'b0),
      .vacate_take_i  (1'b0),
      .vacate_domain_i('0),
      .part_i         (part_i),
      .park_valid_i   (park_valid_i),
      .park_domain_i  (park_domain_i),
      .unpark_valid_i (unpark_valid_i),
      .unpark_domain_i(unpark_domain_i),
      .inflight_o     (inflight),
      .commit_stage_o (commit_stage),
      .grant_valid_o  (grant_valid),
      .grant_index_o  (grant_index),
      .grant_evt_o    (grant_evt),
      .waiting_o      (waiting),
      .active_o       (active)
  );

  // Environment: one command per source until its grant, frees and parks of granted entries
  logic [Sources-1:0] held_q;
  logic [Sources-1:0][1:0] class_q;
  logic [Sources-1:0] take_q;
  logic [Classes-1:0][2:0] owned_q;
  logic [Domains-1:0][2:0] owned_take_q;
  logic [Domains-1:0][2:0] parked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      held_q       <= '0;
      owned_q      <= '0;
      owned_take_q <= '0;
      parked_q     <= '0;
    end else begin
      if (set_valid_i) begin
        held_q[set_index_i]  <= 1'b1;
        class_q[set_index_i] <= set_class_i;
        take_q[set_index_i]  <= set_take_i;
      end
      if (grant_valid) begin
        held_q[grant_index] <= 1'b0;
      end
      for (int unsigned c = 0; c < Classes; c++) begin
        owned_q[c] <= owned_q[c] + 3'(grant_valid && class_q[grant_index] == 2'(c))
            - 3'(free_valid_i && (free_engine_i ? c == Domains : (!free_engine_i
                                                                && free_domain_i == 4'(c))));
      end
      for (int unsigned d = 0; d < Domains; d++) begin
        owned_take_q[d] <= owned_take_q[d]
            + 3'(grant_valid && take_q[grant_index] && class_q[grant_index] == 2'(d))
            - 3'(free_valid_i && !free_engine_i && free_take_i && free_domain_i == 4'(d));
        parked_q[d] <= parked_q[d] + 3'(park_valid_i && park_domain_i == 4'(d))
            - 3'(unpark_valid_i && unpark_domain_i == 4'(d));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (set_valid_i) begin
        assume (set_index_i < 2'(Sources));
        assume (!held_q[set_index_i]);
        assume (set_class_i <= 2'(Domains));
        assume (!(set_take_i && set_class_i == 2'(Domains)));
      end
      if (free_valid_i && free_take_i) begin
        assume (!free_engine_i);
        assume (owned_take_q[free_domain_i] != '0);
      end
      if (free_valid_i && !free_engine_i && !free_take_i) begin
        assume (owned_q[free_domain_i] > owned_take_q[free_domain_i]);
      end
      if (free_valid_i) begin
        if (free_engine_i) begin
          assume (owned_q[Domains] != '0);
        end else begin
          assume (free_domain_i < 4'(Domains));
          assume (owned_q[free_domain_i] > 3'(parked_q[free_domain_i]));
        end
      end
      if (park_valid_i) begin
        assume (park_domain_i < 4'(Domains));
        assume (3'(parked_q[park_domain_i]) < owned_q[park_domain_i]);
        assume (!(free_valid_i && !free_engine_i && free_domain_i == park_domain_i));
      end
      if (unpark_valid_i) begin
        assume (unpark_domain_i < 4'(Domains));
        assume (parked_q[unpark_domain_i] != '0);
        assume (!(park_valid_i && park_domain_i == unpark_domain_i));
      end
    end
  end

  // Configuration holds still
  logic [Domains-1:0][WeightWidth-1:0] weight_q;
  logic [Domains-1:0][ QuotaWidth-1:0] quota_q;

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
    quota_q  <= quota_i;
    if (!init_q) begin
      assume (weight_i == weight_q);
      assume (quota_i == quota_q);
    end
`ifdef ALN_FV_GAP
    // The gap proof takes weights up to 3, which keeps its counters short
    for (int unsigned d = 0; d < Domains; d++) assume (weight_i[d] <= 4'd3);
`endif
  end

`ifdef ALN_FV_GAP_COVER
  // Longest grant gap reached, run by hand from measure/ because the searches take many minutes
  logic [7:0] longest_gap;

  always_comb begin
    longest_gap = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (u_arb.gap_q[c] > longest_gap) longest_gap = u_arb.gap_q[c];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      gap_of_three : cover (longest_gap == 8'd3);
      gap_of_four : cover (longest_gap == 8'd4);
    end
  end
`endif

endmodule
