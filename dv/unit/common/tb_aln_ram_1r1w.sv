// Two-port RAM testbench over every macro shape, against an array model
module tb_aln_ram_1r1w;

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

  // Flops, 64x64 tiles in two columns, 128x64 tiles in a grid
  localparam int unsigned Shapes = 3;
  localparam shape_t ShapeTable[Shapes] = '{'{64, 64}, '{80, 64}, '{100, 300}};

  logic [Shapes-1:0] done;

  for (genvar s = 0; s < Shapes; s++) begin : gen_shape
    localparam int unsigned W = ShapeTable[s].width;
    localparam int unsigned D = ShapeTable[s].depth;
    localparam int unsigned AW = $clog2(D);

    logic we, re;
    logic [AW-1:0] waddr, raddr;
    logic [W-1:0] wdata, rdata;
    logic [W-1:0] model[D];
    logic [D-1:0] written;

    aln_ram_1r1w #(
        .Width(W),
        .Depth(D)
    ) u_dut (
        .clk_i  (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    initial begin
      logic [W-1:0] expected;
      logic check;

      done[s] = 1'b0;
      written = '0;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      check = 1'b0;
      expected = '0;

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        if (check && (rdata !== expected)) begin
          $error("shape %0d: read %h, model %h", s, rdata, expected);
          errors++;
        end

        we = (cycle < D) || ($urandom_range(2) != 0);
        waddr = AW'($urandom_range(D - 1));
        raddr = AW'($urandom_range(D - 1));
        re = written[raddr] && ($urandom_range(4) != 0);
        if (re && we && (raddr == waddr)) begin
          we = 1'b0;
        end
        for (int i = 0; i < W; i += 32) begin
          wdata[i+:32] = $urandom;
        end

        @(posedge clk);
        check = re;
        if (re) begin
          expected = model[raddr];
        end
        if (we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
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
