// Port-level properties of the ordering table proof, bound into the unit bench
module aln_order_table_props
  import aln_pkg::*;
#(
  parameter int unsigned Entries = OtEntries
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        alloc_valid_i,
  input aln_cmd_t    alloc_i,
  input logic        alloc_ready_o,
  input logic        disp_valid_o,
  input aln_op_t     disp_o,
  input logic        disp_ready_i,
  input logic        atomic_done_valid_i,
  input aln_done_t   atomic_done_i,
  input logic        queue_done_valid_i,
  input aln_done_t   queue_done_i,
  input logic        graph_done_valid_i,
  input aln_done_t   graph_done_i,
  input logic        maint_done_valid_i,
  input aln_done_t   maint_done_i,
  input logic        desc_done_valid_i,
  input aln_done_t   desc_done_i,
  input logic        result_valid_o,
  input aln_result_t result_o,
  input logic        result_ready_i
);

  `include "aln_assert.svh"

  typedef struct {
    longint unsigned arrival;
    aln_gaddr_t      handle;
    bit              first_sent;
  } live_t;

  // Commands by source and slot, from allocation to result
  live_t live[int];
  longint unsigned arrivals;
  logic [Entries-1:0] holding_q;
  aln_gaddr_t [Entries-1:0] entry_handle_q;
  logic token_clash, order_break_q;
  logic disp_fire;

  function automatic int command_id(aln_core_id_t src, logic [SlotWidth-1:0] slot);
    return int'({src, slot});
  endfunction

  assign disp_fire = disp_valid_o && disp_ready_i;

  // An entry holds its handle from its dispatch to its next done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if ((atomic_done_valid_i && 32'(atomic_done_i.entry) == e)
            || (queue_done_valid_i && 32'(queue_done_i.entry) == e)
            || (graph_done_valid_i && 32'(graph_done_i.entry) == e)
            || (maint_done_valid_i && 32'(maint_done_i.entry) == e)
            || (desc_done_valid_i && 32'(desc_done_i.entry) == e)) begin
          holding_q[e] <= 1'b0;
        end
      end
      if (disp_fire) begin
        holding_q[disp_o.entry] <= 1'b1;
        entry_handle_q[disp_o.entry] <= disp_o.cmd.handle;
      end
    end
  end

  always_comb begin
    token_clash = 1'b0;
    for (int a = 0; a < Entries; a++) begin
      for (int b = a + 1; b < Entries; b++) begin
        token_clash |= holding_q[a] && holding_q[b] && entry_handle_q[a] == entry_handle_q[b];
      end
    end
  end

  // First phases leave in arrival order per handle, descriptor commands excepted. The check is
  // taken at the edge and flagged a cycle later, because the live list is a simulation array.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live.delete();
      arrivals <= 0;
      order_break_q <= 1'b0;
    end else begin
      order_break_q <= 1'b0;
      if (disp_fire && disp_o.phase == PHASE_FIRST
          && live.exists(command_id(disp_o.cmd.src, disp_o.cmd.slot))) begin
        if (unit_of(disp_o.cmd.opcode) != UNIT_DESC) begin
          foreach (live[id]) begin
            if (live[id].handle == disp_o.cmd.handle && !live[id].first_sent
                && live[id].arrival < live[command_id(disp_o.cmd.src, disp_o.cmd.slot)].arrival) begin
              order_break_q <= 1'b1;
            end
          end
        end
        live[command_id(disp_o.cmd.src, disp_o.cmd.slot)].first_sent = 1'b1;
      end
      if (result_valid_o && result_ready_i) begin
        live.delete(command_id(result_o.dst, result_o.slot));
      end
      if (alloc_valid_i && alloc_ready_o) begin
        live[command_id(alloc_i.src, alloc_i.slot)] = '{arrival: arrivals, handle: alloc_i.handle,
                                                        first_sent: 1'b0};
        arrivals <= arrivals + 1;
      end
    end
  end

  `ALN_ASSERT(OneHolderPerHandle_A, !token_clash)
  `ALN_ASSERT(FirstPhasesInOrder_A, !order_break_q)
  `ALN_ASSERT(NoDispatchWhileHeld_A, disp_fire |-> !holding_q[disp_o.entry])

endmodule

bind aln_order_table aln_order_table_props u_props (.*);
