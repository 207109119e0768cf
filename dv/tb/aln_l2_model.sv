// L2 of one tile as seen by the engine's line commands
`include "aln_assert.svh"
module aln_l2_model
  import aln_pkg::*;
  import aln_tb_pkg::*;
#(
  parameter int unsigned Tile = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         req_valid_i,
  input  aln_l2_req_t  req_i,
  output logic         req_ready_o,
  output logic         ack_valid_o
);

  typedef struct {
    aln_l2_req_t req;
    longint unsigned due;
    int id;
  } pending_t;

  pending_t pending[$];
  longint unsigned now;
  bit reseeded;
  int writebacks;
  int invalidates;

  // Acknowledge in order after a random delay; a writeback lands in memory before its ack
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      req_ready_o <= 1'b0;
      ack_valid_o <= 1'b0;
      now = 0;
    end else begin
      pending_t entry;
      aln_gaddr_t line;
      if (!reseeded && g_seed != 0) begin
        process::self().srandom(g_seed * 31 + 500 + Tile);
        reseeded = 1'b1;
      end
      now = now + 1;
      ack_valid_o <= 1'b0;
      if (req_valid_i && req_ready_o) begin
        entry.req = req_i;
        entry.due = now + longint'($urandom_range(20, 1));
        line = gaddr(Tile, longint'(req_i.line) << LineOffsetWidth) >> LineOffsetWidth;
        entry.id = aln_tests_pkg::l2_accept(Tile, req_i.op, line);
        pending.push_back(entry);
      end
      if (pending.size() > 0 && pending[0].due <= now && !g_l2_hold[Tile]) begin
        entry = pending.pop_front();
        line = gaddr(Tile, longint'(entry.req.line) << LineOffsetWidth) >> LineOffsetWidth;
        if (entry.req.op inside {L2_WRITEBACK, L2_WB_INV}) begin
          writebacks++;
          if (g_l2_dirty.exists(line)) begin
            for (int i = 0; i < LineBytes; i++) begin
              g_mem[(line << LineOffsetWidth) + aln_gaddr_t'(i)] = g_l2_dirty[line][8*i+:8];
            end
            g_l2_dirty.delete(line);
          end
        end
        if (entry.req.op inside {L2_INVALIDATE, L2_WB_INV}) begin
          invalidates++;
          g_l2_dirty.delete(line);
        end
        aln_tests_pkg::l2_ack(entry.id);
        ack_valid_o <= 1'b1;
      end
      req_ready_o <= ($urandom_range(99) < g_ready_percent);
    end
  end

  `ALN_ASSERT_KNOWN(L2ReqValidKnown_A, req_valid_i)
  `ALN_ASSERT(L2ReqOp_A, req_valid_i |-> req_i.op != 2'b00)
  L2ResetIdle_A: assert property (@(posedge clk_i) !rst_ni |-> !req_valid_i)
    else $error("L2 request in reset");

endmodule
