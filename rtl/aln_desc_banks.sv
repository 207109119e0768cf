// Line banks of the descriptor cache
//
// Each way keeps its lines in its own single-port bank. In a cycle a bank serves, in this order, a
// forwarding entry that drains to it, a fill that installs a line, the read of a writeback
// snapshot, and the dispatch read of the hit stage. The spare line buffer sits beside the banks
// and takes its fills and drains the same way.
module aln_desc_banks
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [        DcWays-1:0]                  drain_way_i,
    input logic      [        DcWays-1:0][FwdIdxWidth-1:0] drain_idx_i,
    input logic                                            drain_extra_i,
    input logic      [   FwdIdxWidth-1:0]                  drain_extra_idx_i,
    input logic      [ForwardEntries-1:0]                  fwd_valid_i,
    input logic      [ForwardEntries-1:0]                  fwd_pend_i,
    input loc_t      [ForwardEntries-1:0]                  fwd_loc_i,
    input aln_line_t [ForwardEntries-1:0]                  fwd_line_i,

    input  logic      install_any_i,
    input  loc_t      install_loc_i,
    input  aln_line_t install_line_i,
    output logic      install_go_o,

    input  logic snap_pend_i,
    input  loc_t snap_loc_i,
    output logic snap_read_go_o,

    input logic                  read_req_i,
    input logic [DcSetWidth-1:0] read_set_i,
    input logic [  WayWidth-1:0] read_way_i,

    output aln_line_t [DcWays-1:0] bank_rdata_o,
    output aln_line_t              ex_line_o
);

  `include "aln_assert.svh"

  logic [DcWays-1:0] bank_req;
  logic [DcWays-1:0] bank_we;
  logic [DcWays-1:0][DcSetWidth-1:0] bank_addr;
  aln_line_t [DcWays-1:0] bank_wdata;
  logic install_bank;
  logic snap_bank;
  logic read_ok;
  aln_line_t ex_line_q;

  // Bank choice of each request
  assign install_go_o = install_go_of(
      drain_way_i, install_any_i, install_loc_i.extra, install_loc_i.way
  );
  assign install_bank = install_go_o && !install_loc_i.extra;
  assign snap_read_go_o = snap_go_of(
      drain_way_i,
      install_any_i,
      install_loc_i.extra,
      install_loc_i.way,
      snap_pend_i,
      snap_loc_i,
      fwd_valid_i,
      fwd_pend_i,
      fwd_loc_i
  );
  assign snap_bank = snap_read_go_o && !snap_loc_i.extra;

  // The lookup makes the same choice for its own advance, and it may leave a granted read
  // untaken when its stage 3 is full. The read then changes nothing.
  assign read_ok = read_req_i && read_free_of(
      drain_way_i,
      install_any_i,
      install_loc_i.extra,
      install_loc_i.way,
      snap_pend_i,
      snap_loc_i,
      fwd_valid_i,
      fwd_pend_i,
      fwd_loc_i,
      read_way_i
  );

  // Bank ports
  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      bank_req[w]   = 1'b0;
      bank_we[w]    = 1'b0;
      bank_addr[w]  = read_set_i;
      bank_wdata[w] = fwd_line_i[drain_idx_i[w]];
      if (drain_way_i[w]) begin
        bank_req[w]  = 1'b1;
        bank_we[w]   = 1'b1;
        bank_addr[w] = fwd_loc_i[drain_idx_i[w]].set;
      end else if (install_bank && install_loc_i.way == WayWidth'(w)) begin
        bank_req[w]   = 1'b1;
        bank_we[w]    = 1'b1;
        bank_addr[w]  = install_loc_i.set;
        bank_wdata[w] = install_line_i;
      end else if (snap_bank && snap_loc_i.way == WayWidth'(w)) begin
        bank_req[w]  = 1'b1;
        bank_addr[w] = snap_loc_i.set;
      end else if (read_ok && read_way_i == WayWidth'(w)) begin
        bank_req[w]  = 1'b1;
        bank_addr[w] = read_set_i;
      end
    end
  end

  for (genvar w = 0; w < DcWays; w++) begin : gen_bank
    aln_ram_1p #(
        .Width(LineBits),
        .Depth(DcSets)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[w]),
        .we_i   (bank_we[w]),
        .addr_i (bank_addr[w]),
        .wdata_i(bank_wdata[w]),
        .rdata_o(bank_rdata_o[w])
    );
  end

  // Spare line data
  always_ff @(posedge clk_i) begin
    if (install_go_o && install_loc_i.extra) begin
      ex_line_q <= install_line_i;
    end else if (drain_extra_i) begin
      ex_line_q <= fwd_line_i[drain_extra_idx_i];
    end
  end

  assign ex_line_o = ex_line_q;

  `ALN_ASSERT(OneBankUse_A, !(read_ok && drain_way_i[read_way_i]))

endmodule
