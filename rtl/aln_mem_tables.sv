// Outstanding access tables of the memory port
//
// Reads are kept by ARID and writes by table entry, each with the span of words it touches and the
// requester and tag to answer. Writes that share an AWID form a list in issue order, so a write
// response retires the head of its ID's list. The next free ARID, write entry and AWID are found a
// cycle ahead, together with whether a second ARID and write entry are free. Read data and write responses pass one register stage here and are routed to the
// requester's response buffer.
module aln_mem_tables
  import aln_pkg::*;
  import aln_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input logic                     issue_read_i,
    input logic                     issue_write_i,
    // Only the span, requester and tag of an issued access are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input access_t                  issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     issue_chain_i,
    input logic    [ManIdWidth-1:0] issue_chain_id_i,

    output logic    [   ReadIds-1:0]                 rd_busy_o,
    output span_t   [   ReadIds-1:0]                 rd_span_o,
    output logic    [  WriteMax-1:0]                 wr_busy_o,
    output span_t   [  WriteMax-1:0]                 wr_span_o,
    output logic    [  WriteMax-1:0][ManIdWidth-1:0] wr_id_o,
    output logic                                     rd_id_ready_o,
    output logic                                     rd_id_spare_o,
    output rd_idx_t                                  rd_free_id_o,
    output logic                                     wr_entry_ready_o,
    output logic                                     wr_entry_spare_o,
    output wr_idx_t                                  wr_free_entry_o,
    output logic                                     wr_id_ready_o,
    output logic    [ManIdWidth-1:0]                 wr_free_id_o,

    input  logic [ManIdWidth-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [ManIdWidth-1:0] m_axi_rid_i,
    input  logic [ DataWidth-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    input  logic     [MemRequesters-1:0] rbuf_full_i,
    input  logic     [MemRequesters-1:0] bbuf_full_i,
    output logic                         r_push_o,
    output req_idx_t                     r_requester_o,
    output rbeat_t                       r_beat_o,
    output logic                         b_push_o,
    output req_idx_t                     b_requester_o,
    output bresp_t                       b_resp_o
);

  `include "aln_assert.svh"

  // Only resp[1] tells OKAY from an error
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] unused_resp;
  assign unused_resp = {m_axi_bresp_i[0], m_axi_rresp_i[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Outstanding reads, indexed by ARID
  logic [ReadIds-1:0] rd_busy_q;
  span_t [ReadIds-1:0] rd_span_q;
  req_idx_t [ReadIds-1:0] rd_requester_q;
  logic [ReadIds-1:0][MemTagWidth-1:0] rd_tag_q;

  // Outstanding writes, by table entry, with their AWID and the next write on that AWID
  logic [WriteMax-1:0] wr_busy_q;
  span_t [WriteMax-1:0] wr_span_q;
  req_idx_t [WriteMax-1:0] wr_requester_q;
  logic [WriteMax-1:0][MemTagWidth-1:0] wr_tag_q;
  logic [WriteMax-1:0][ManIdWidth-1:0] wr_id_q;
  wr_idx_t [WriteMax-1:0] wr_next_q;

  // Order of writes on each AWID
  logic [WriteIds-1:0] id_busy_q;
  wr_idx_t [WriteIds-1:0] id_head_q;
  wr_idx_t [WriteIds-1:0] id_tail_q;

  logic rd_id_ready_q, wr_entry_ready_q, wr_id_ready_q;
  logic rd_id_spare_q, wr_entry_spare_q;
  rd_idx_t rd_free_id_q;
  wr_idx_t wr_free_entry_q;
  logic [ManIdWidth-1:0] wr_free_id_q;

  // Read data stage. The requester of a beat is looked up as the beat is taken, which keeps the
  // table read off m_axi_rready_o. The entry cannot change meanwhile, because its ARID stays busy
  // until the last beat has been pushed.
  logic r_valid_q;
  logic [ManIdWidth-1:0] r_id_q;
  logic [DataWidth-1:0] r_data_q;
  logic r_error_q, r_last_q;
  req_idx_t r_requester_q;
  logic r_push, r_retire;
  rd_idx_t r_entry;

  assign r_entry = rd_idx_t'(r_id_q);
  assign r_push = r_valid_q && !rbuf_full_i[r_requester_q];
  assign r_retire = r_push && r_last_q;
  assign m_axi_rready_o = active_i && (!r_valid_q || r_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q     <= 1'b0;
      r_id_q        <= '0;
      r_data_q      <= '0;
      r_error_q     <= 1'b0;
      r_last_q      <= 1'b0;
      r_requester_q <= '0;
    end else if (m_axi_rready_o) begin
      r_valid_q <= m_axi_rvalid_i && active_i;
      if (m_axi_rvalid_i) begin
        r_id_q        <= m_axi_rid_i;
        r_data_q      <= m_axi_rdata_i;
        r_error_q     <= m_axi_rresp_i[1];
        r_last_q      <= m_axi_rlast_i;
        r_requester_q <= rd_requester_q[rd_idx_t'(m_axi_rid_i)];
      end
    end
  end

  assign r_push_o = r_push;
  assign r_requester_o = r_requester_q;
  assign r_beat_o = '{tag: rd_tag_q[r_entry], data: r_data_q, last: r_last_q, error: r_error_q};

  // Write response stage. The entry and requester are looked up as the response is taken. A
  // response retired in the same cycle on the same AWID moves the head to the next write. An issue
  // in that cycle is left out, because no response can be for its write yet.
  logic b_valid_q;
  logic [ManIdWidth-1:0] b_id_q;
  logic b_error_q;
  wr_idx_t b_entry_q, b_entry, b_take_entry;
  req_idx_t b_requester_q;
  logic b_push, b_retire;
  wr_idx_t b_id_idx;

  assign b_id_idx = wr_idx_t'(b_id_q);

  assign b_take_entry = (b_retire && b_id_idx == wr_idx_t'(m_axi_bid_i)) ? wr_next_q[b_entry]
                        : id_head_q[wr_idx_t'(m_axi_bid_i)];
  assign b_entry = b_entry_q;
  assign b_push = b_valid_q && !bbuf_full_i[b_requester_q];
  assign b_retire = b_push;
  assign m_axi_bready_o = active_i && (!b_valid_q || b_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q     <= 1'b0;
      b_id_q        <= '0;
      b_error_q     <= 1'b0;
      b_entry_q     <= '0;
      b_requester_q <= '0;
    end else if (m_axi_bready_o) begin
      b_valid_q <= m_axi_bvalid_i && active_i;
      if (m_axi_bvalid_i) begin
        b_id_q        <= m_axi_bid_i;
        b_error_q     <= m_axi_bresp_i[1];
        b_entry_q     <= b_take_entry;
        b_requester_q <= wr_requester_q[b_take_entry];
      end
    end
  end

  assign b_push_o = b_push;
  assign b_requester_o = b_requester_q;
  assign b_resp_o = '{tag: wr_tag_q[b_entry], error: b_error_q};

  // Read table
  logic [ReadIds-1:0] rd_busy_d;
  logic rd_id_ready_d, rd_id_spare_d;
  rd_idx_t rd_free_id_d;

  always_comb begin
    rd_busy_d = rd_busy_q;
    if (issue_read_i) begin
      rd_busy_d[rd_free_id_q] = 1'b1;
    end
    if (r_retire) begin
      rd_busy_d[r_entry] = 1'b0;
    end
  end

  aln_lowest_free #(
      .Width(ReadIds)
  ) u_rd_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (rd_busy_d),
      .found_o(rd_id_ready_d),
      .index_o(rd_free_id_d),
      .spare_o(rd_id_spare_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q     <= '0;
      rd_id_ready_q <= 1'b0;
      rd_id_spare_q <= 1'b0;
      rd_free_id_q  <= '0;
    end else begin
      rd_busy_q     <= rd_busy_d;
      rd_id_ready_q <= rd_id_ready_d;
      rd_id_spare_q <= rd_id_spare_d;
      rd_free_id_q  <= rd_free_id_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read_i) begin
      rd_span_q[rd_free_id_q]      <= issue_i.span;
      rd_requester_q[rd_free_id_q] <= issue_i.requester;
      rd_tag_q[rd_free_id_q]       <= issue_i.tag;
    end
  end

  // Write table and AWID order. The AWID of an issuing write is formed here from the issue stage's
  // registered chain choice and the free AWID, the same choice as the AW channel's, so the list
  // update starts from flops rather than behind the issue stage's mux.
  logic [ManIdWidth-1:0] iss_awid;
  wr_idx_t iss_id_idx;
  logic [WriteMax-1:0] wr_busy_d;
  logic [WriteIds-1:0] id_busy_d;
  wr_idx_t [WriteIds-1:0] id_head_d, id_tail_d;
  logic wr_entry_ready_d, wr_entry_spare_d, wr_id_ready_d;
  wr_idx_t wr_free_entry_d, wr_free_id_index;
  logic [ManIdWidth-1:0] wr_free_id_d;
  logic link_write;
  wr_idx_t link_entry;

  assign iss_awid   = issue_chain_i ? issue_chain_id_i : wr_free_id_q;
  assign iss_id_idx = wr_idx_t'(iss_awid);

  always_comb begin
    wr_busy_d  = wr_busy_q;
    id_busy_d  = id_busy_q;
    id_head_d  = id_head_q;
    id_tail_d  = id_tail_q;
    link_write = 1'b0;
    link_entry = '0;

    if (b_retire) begin
      wr_busy_d[b_entry] = 1'b0;
      if (id_tail_q[b_id_idx] == b_entry) begin
        id_busy_d[b_id_idx] = 1'b0;
      end else begin
        id_head_d[b_id_idx] = wr_next_q[b_entry];
      end
    end

    if (issue_write_i) begin
      wr_busy_d[wr_free_entry_q] = 1'b1;
      id_tail_d[iss_id_idx]      = wr_free_entry_q;
      id_busy_d[iss_id_idx]      = 1'b1;
      if (!id_busy_q[iss_id_idx] || (b_retire && b_id_idx == iss_id_idx
                                     && id_tail_q[iss_id_idx] == b_entry)) begin
        id_head_d[iss_id_idx] = wr_free_entry_q;
      end else begin
        link_write = 1'b1;
        link_entry = id_tail_q[iss_id_idx];
      end
    end
  end

  aln_lowest_free #(
      .Width(WriteMax)
  ) u_wr_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (wr_busy_d),
      .found_o(wr_entry_ready_d),
      .index_o(wr_free_entry_d),
      .spare_o(wr_entry_spare_d)
  );

  // Only one AWID is taken per cycle
  /* verilator lint_off PINCONNECTEMPTY */
  aln_lowest_free #(
      .Width(WriteIds)
  ) u_id_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (id_busy_d),
      .found_o(wr_id_ready_d),
      .index_o(wr_free_id_index),
      .spare_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wr_free_id_d = ManIdWidth'(wr_free_id_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q        <= '0;
      id_busy_q        <= '0;
      id_head_q        <= '0;
      id_tail_q        <= '0;
      wr_entry_ready_q <= 1'b0;
      wr_entry_spare_q <= 1'b0;
      wr_free_entry_q  <= '0;
      wr_id_ready_q    <= 1'b0;
      wr_free_id_q     <= '0;
    end else begin
      wr_busy_q        <= wr_busy_d;
      id_busy_q        <= id_busy_d;
      id_head_q        <= id_head_d;
      id_tail_q        <= id_tail_d;
      wr_entry_ready_q <= wr_entry_ready_d;
      wr_entry_spare_q <= wr_entry_spare_d;
      wr_free_entry_q  <= wr_free_entry_d;
      wr_id_ready_q    <= wr_id_ready_d;
      wr_free_id_q     <= wr_free_id_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_write_i) begin
      wr_span_q[wr_free_entry_q]      <= issue_i.span;
      wr_requester_q[wr_free_entry_q] <= issue_i.requester;
      wr_tag_q[wr_free_entry_q]       <= issue_i.tag;
      wr_id_q[wr_free_entry_q]        <= iss_awid;
    end
    if (link_write) begin
      wr_next_q[link_entry] <= wr_free_entry_q;
    end
  end

  assign rd_busy_o = rd_busy_q;
  assign rd_span_o = rd_span_q;
  assign wr_busy_o = wr_busy_q;
  assign wr_span_o = wr_span_q;
  assign wr_id_o = wr_id_q;
  assign rd_id_ready_o = rd_id_ready_q;
  assign rd_id_spare_o = rd_id_spare_q;
  assign rd_free_id_o = rd_free_id_q;
  assign wr_entry_ready_o = wr_entry_ready_q;
  assign wr_entry_spare_o = wr_entry_spare_q;
  assign wr_free_entry_o = wr_free_entry_q;
  assign wr_id_ready_o = wr_id_ready_q;
  assign wr_free_id_o = wr_free_id_q;

  `ALN_ASSERT(RidKnown_A, r_valid_q |-> (r_id_q < ManIdWidth'(ReadIds)) && rd_busy_q[r_entry])
  `ALN_ASSERT(
      BidKnown_A,
      b_valid_q |-> (b_id_q < ManIdWidth'(WriteIds)) && id_busy_q[b_id_idx] && wr_busy_q[b_entry] && wr_id_q[b_entry] == b_id_q)
  `ALN_ASSERT(
      BEntryIsHead_A,
      b_valid_q |-> b_entry == id_head_q[b_id_idx] && b_requester_q == wr_requester_q[b_entry])
  `ALN_ASSERT(RRequesterKnown_A, r_valid_q |-> r_requester_q == rd_requester_q[r_entry])
  `ALN_ASSERT(ReadIssueHasId_A, issue_read_i |-> rd_id_ready_q && !rd_busy_q[rd_free_id_q])
  `ALN_ASSERT(WriteIssueHasEntry_A,
              issue_write_i |-> wr_entry_ready_q && !wr_busy_q[wr_free_entry_q])
  `ALN_ASSERT(WriteIdsCover_A, $countones(id_busy_q) <= $countones(wr_busy_q))
  `ALN_ASSERT_KNOWN(AxiReadyKnown_A, {m_axi_rready_o, m_axi_bready_o})

endmodule
