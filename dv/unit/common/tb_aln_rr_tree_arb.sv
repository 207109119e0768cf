// Pipelined round-robin arbiter testbench against a flat pointer model
//
// Requesters hold their requests until granted. Every grant must equal the flat round-robin
// choice over the previous cycle's requests, and no cycle may go without a grant that the
// model says was due.
module tb_aln_rr_tree_arb;

  localparam int unsigned Cycles = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   errors = 0;

  always #5 clk = !clk;

  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

  typedef struct packed {
    int width;
    int group_size;
  } shape_t;

  localparam int unsigned Shapes = 3;
  localparam shape_t ShapeTable[Shapes] = '{'{1152, 32}, '{37, 8}, '{5, 8}};

  logic [Shapes-1:0] done;

  for (genvar s = 0; s < Shapes; s++) begin : gen_shape
    localparam int unsigned W = ShapeTable[s].width;
    localparam int unsigned G = ShapeTable[s].group_size;
    localparam int unsigned IW = $clog2(W);

    logic [W-1:0] req, req_prev;
    logic grant_valid, advance, advance_prev;
    logic [IW-1:0] grant_idx;
    int last;
    int grants;

    aln_rr_tree_arb #(
        .Width(W),
        .GroupSize(G)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .req_i        (req),
        .grant_valid_o(grant_valid),
        .grant_idx_o  (grant_idx),
        .advance_i    (advance)
    );

    function automatic int model_grant(logic [W-1:0] requests, int after);
      for (int k = 1; k <= W; k++) begin
        int index = (after + k) % W;
        if (requests[index]) begin
          return index;
        end
      end
      return -1;
    endfunction

    initial begin
      int percent;
      int expected;

      done[s] = 1'b0;
      req = '0;
      req_prev = '0;
      advance = 1'b0;
      advance_prev = 1'b0;
      last = W - 1;
      grants = 0;
      @(posedge rst_n);

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        // Sparse, medium and dense request phases
        case ((cycle / 1000) % 3)
          0: percent = 1;
          1: percent = 10;
          default: percent = 60;
        endcase

        @(negedge clk);
        expected = model_grant(req_prev, last);
        if (advance_prev) begin
          if (grant_valid) begin
            $error("shape %0d: grant on the cycle after an advance", s);
            errors++;
          end
        end else if (grant_valid !== (expected >= 0)) begin
          $error("shape %0d: grant valid %b, model %0d", s, grant_valid, expected);
          errors++;
        end else if (grant_valid && (int'(grant_idx) != expected)) begin
          $error("shape %0d: grant %0d after %0d, model %0d", s, grant_idx, last, expected);
          errors++;
        end

        // Take most grants, and clear the granted request
        advance = grant_valid && ($urandom_range(3) != 0);
        if (advance) begin
          last = grant_idx;
          req[grant_idx] = 1'b0;
          grants++;
        end
        for (int i = 0; i < W; i++) begin
          if (!(advance && (i == int'(grant_idx))) && ($urandom_range(999) < percent * 10)) begin
            req[i] = 1'b1;
          end
        end

        @(posedge clk);
        req_prev = req;
        advance_prev = advance;
      end

      if (grants < Cycles / 4) begin
        $error("shape %0d: only %0d grants", s, grants);
        errors++;
      end
      done[s] = 1'b1;
    end
  end

  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
