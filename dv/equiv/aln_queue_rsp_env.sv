// Queue manager response stage inside the protocol that the queue manager and the ordering table
// keep, for equivalence runs of its mutants
//
// An entry gets a new access record only after its last one has completed, a memory response comes
// only for an entry with an access out, every response is one beat, and the maintenance unit
// answers only a taken request. Inputs outside these rules are dropped here, so that both designs
// of an equivalence run see the same legal stimulus.
module aln_queue_rsp_env
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input aln_window_t [Domains-1:0][WindowsPerDomain-1:0] window_i,

    input  logic        ctx_we_i,
    input  aln_ot_idx_t ctx_entry_i,
    input  qm_ctx_t     ctx_i,
    output logic        busy_o,

    output logic        done_valid_o,
    output aln_done_t   done_o,
    output logic        err_valid_o,
    output aln_err_t    err_o,
    output logic        buffer_we_o,
    output aln_ot_idx_t buffer_entry_o,
    output aln_gaddr_t  buffer_o,

    output logic           move_valid_o,
    output aln_move_t      move_o,
    input  logic           move_ready_i,
    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

    input  logic         mem_rsp_valid_i,
    input  aln_mem_rsp_t mem_rsp_i,
    output logic         mem_rsp_ready_o
);

  logic [OtEntries-1:0] issued_q;
  logic [OtEntries-1:0] held_q;
  logic maint_wait_q;
  logic ctx_we;
  logic rsp_valid;
  aln_mem_rsp_t rsp;
  logic maint_done;

  // Legal stimulus
  assign ctx_we = ctx_we_i && !held_q[ctx_entry_i];
  assign rsp_valid = mem_rsp_valid_i && issued_q[aln_ot_idx_t'(mem_rsp_i.tag)];
  assign maint_done = maint_done_i && maint_wait_q;

  always_comb begin
    rsp = mem_rsp_i;
    rsp.last = 1'b1;
  end

  // Entries with an access record, and the maintenance handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      held_q       <= '0;
      maint_wait_q <= 1'b0;
    end else begin
      if (rsp_valid && mem_rsp_ready_o) begin
        issued_q[aln_ot_idx_t'(mem_rsp_i.tag)] <= 1'b0;
      end
      if (done_valid_o) begin
        held_q[done_o.entry] <= 1'b0;
      end
      if (ctx_we) begin
        issued_q[ctx_entry_i] <= 1'b1;
        held_q[ctx_entry_i]   <= 1'b1;
      end
      if (maint_valid_o && maint_ready_i) begin
        maint_wait_q <= 1'b1;
      end else if (maint_done) begin
        maint_wait_q <= 1'b0;
      end
    end
  end

  aln_queue_rsp u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_i       (window_i),
      .ctx_we_i       (ctx_we),
      .ctx_entry_i    (ctx_entry_i),
      .ctx_i          (ctx_i),
      .busy_o         (busy_o),
      .done_valid_o   (done_valid_o),
      .done_o         (done_o),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .buffer_we_o    (buffer_we_o),
      .buffer_entry_o (buffer_entry_o),
      .buffer_o       (buffer_o),
      .move_valid_o   (move_valid_o),
      .move_o         (move_o),
      .move_ready_i   (move_ready_i),
      .maint_valid_o  (maint_valid_o),
      .maint_o        (maint_o),
      .maint_ready_i  (maint_ready_i),
      .maint_done_i   (maint_done),
      .mem_rsp_valid_i(rsp_valid),
      .mem_rsp_i      (rsp),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

endmodule
