// Access slots of the memory port's issue stage: the access held in each slot, the overlap of every
// slot with the access being compared, and the access of the slot that issues. The issue stage
// keeps the slots' state and hazards.
module aln_mem_slots
  import aln_pkg::*;
  import aln_mem_pkg::*;
#(
    parameter int unsigned Slots = IssueSlots,
    localparam int unsigned SlotIdxWidth = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       load_i,
    input logic    [SlotIdxWidth-1:0] load_idx_i,
    input access_t                    access_i,

    output logic [Slots-1:0] overlap_o,
    output logic [Slots-1:0] write_o,

    input  logic    [SlotIdxWidth-1:0] read_idx_i,
    output access_t                    read_o
);

  access_t [Slots-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (load_i) begin
      slot_q[load_idx_i] <= access_i;
    end
  end

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      overlap_o[k] = spans_overlap(slot_q[k].span, access_i.span);
      write_o[k]   = slot_q[k].write;
    end
  end

  assign read_o = slot_q[read_idx_i];

endmodule
