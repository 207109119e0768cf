// Single-port RAM testbench over every macro shape, against an array model
module tb_aln_ram_1p;

  localparam int unsigned Cycles = 6000;

  logic clk = 1'b0;
  int   errors = 0;

  always #5 clk = !clk;

  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

  typedef struct packed {
    int width;
    int depth;
  } shape_t;

  // Flops, 64x256 in two columns, 256x256 in rows, 128x64, 2048x39 and 256x32 tiles
  localparam int unsigned Shapes = 6;
  localparam shape_t ShapeTable[Shapes] = '{
      '{8, 16},
      '{512, 64},
      '{100, 600},
      '{48, 300},
      '{20, 3000},
      '{30, 200}
  };

  logic [Shapes-1:0] done;

  for (genvar s = 0; s < Shapes; s++) begin : gen_shape
    localparam int unsigned W = ShapeTable[s].width;
    localparam int unsigned D = ShapeTable[s].depth;
    localparam int unsigned AW = $clog2(D);

    logic req, we;
    logic [AW-1:0] addr;
    logic [W-1:0] wdata, rdata;
    logic [W-1:0] model[D];
    logic [D-1:0] written;

    logic [W-1:0] expected;
    logic check;
    logic [(W+31)/32*32-1:0] random_bits;

    aln_ram_1p #(
        .Width(W),
        .Depth(D)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      done[s] = 1'b0;
      written = '0;
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      check = 1'b0;
      expected = '0;

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        if (check && (rdata !== expected)) begin
          $error("shape %0d: read %h, model %h", s, rdata, expected);
          errors++;
        end

        // Reads only of written words, and a few idle cycles
        req  = ($urandom_range(9) != 0);
        we   = (cycle < D / 2) || ($urandom_range(1) == 0);
        addr = AW'($urandom_range(D - 1));
        if (!we && !written[addr]) begin
          we = 1'b1;
        end
        // Fill whole words, then truncate. Verilator stores all 32 bits of a part-select that
        // runs past the top of wdata, which leaves bits above the width set.
        for (int i = 0; i < W; i += 32) begin
          random_bits[i+:32] = $urandom;
        end
        wdata = random_bits[W-1:0];

        @(posedge clk);
        check = req && !we;
        if (req && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
        if (check) begin
          expected = model[addr];
        end
      end
      done[s] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
