// Weighted round-robin arbiter testbench
//
// With every requester busy, each window of one round (the sum of the weights) must hold exactly
// weight grants per requester. Under random requests and advances the grants must match a credit
// model of the round rules.
module tb_aln_wrr_arb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Width = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   errors = 0;

  logic [Width-1:0] req, grant, expected;
  logic [Width-1:0][3:0] weight;
  logic advance;

  // Model state
  int last;
  int credit[Width];

  always #5 clk = !clk;

  initial begin
    #(10 * (2 * Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

  aln_wrr_arb #(
      .Width(Width)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .weight_i (weight),
      .grant_o  (grant),
      .advance_i(advance)
  );

  function automatic int effective(int unsigned w);
    return (w == 0) ? 1 : w;
  endfunction

  // Returns the model grant and the credits after it is taken
  function automatic int model_grant(logic [Width-1:0] requests, ref int credits[Width]);
    bit any_credit = 1'b0;
    for (int i = 0; i < Width; i++) begin
      if (requests[i] && credits[i] > 0) begin
        any_credit = 1'b1;
      end
    end
    if (!any_credit) begin
      for (int i = 0; i < Width; i++) begin
        credits[i] = effective(weight[i]);
      end
    end
    for (int k = 1; k <= Width; k++) begin
      int index = (last + k) % Width;
      if (requests[index] && credits[index] > 0) begin
        credits[index]--;
        return index;
      end
    end
    return -1;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    last  = Width - 1;
    for (int i = 0; i < Width; i++) begin
      credit[i] = 0;
    end
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  initial begin
    int counts[Width];
    int round;
    int total;

    req = '0;
    advance = 1'b0;
    weight = '0;

    // Saturation: exact shares per round for several weight sets
    for (int set = 0; set < 8; set++) begin
      for (int i = 0; i < Width; i++) begin
        weight[i] = (set == 0) ? 4'(1 << i) : 4'($urandom_range(15));
      end
      #1 reset_dut();
      round = 0;
      for (int i = 0; i < Width; i++) begin
        round += effective(weight[i]);
        counts[i] = 0;
      end
      total = 0;
      for (int n = 0; n < 10 * round; n++) begin
        @(negedge clk);
        req = '1;
        advance = 1'b1;
        #1;
        for (int i = 0; i < Width; i++) begin
          counts[i] += grant[i];
        end
        total++;
        if (total == round) begin
          for (int i = 0; i < Width; i++) begin
            if (counts[i] != effective(weight[i])) begin
              $error("weights %h: requester %0d got %0d of %0d grants", weight, i, counts[i],
                     round);
              errors++;
            end
            counts[i] = 0;
          end
          total = 0;
        end
      end
    end

    // Random traffic against the credit model
    #1 reset_dut();
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int scratch[Width];
      int index;

      @(negedge clk);
      if (cycle % 1000 == 0) begin
        for (int i = 0; i < Width; i++) begin
          weight[i] = 4'($urandom_range(15));
        end
      end
      for (int i = 0; i < Width; i++) begin
        req[i] = ($urandom_range(2) != 0);
      end
      advance = ($urandom_range(4) != 0);
      #1;
      scratch = credit;
      index = model_grant(req, scratch);
      expected = (index < 0) ? '0 : (Width'(1) << index);
      if (grant !== expected) begin
        $error("req %b: grant %b, model %b", req, grant, expected);
        errors++;
      end
      if (advance && index >= 0) begin
        credit = scratch;
        last   = index;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
