// FIFO testbench, flop, shifting head and RAM storage against a queue model
module tb_aln_fifo;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   errors = 0;

  always #5 clk = !clk;

  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

  // One checker block per FIFO shape
  typedef struct packed {
    int width;
    int depth;
    bit head_flop;
  } shape_t;

  localparam int unsigned Shapes = 6;
  localparam shape_t ShapeTable[Shapes] = '{
      '{16, 5, 1'b0},
      '{8, 1, 1'b0},
      '{64, 100, 1'b0},
      '{16, 2, 1'b1},
      '{16, 5, 1'b1},
      '{8, 1, 1'b1}
  };

  logic [Shapes-1:0] done;

  for (genvar s = 0; s < Shapes; s++) begin : gen_shape
    localparam int unsigned W = ShapeTable[s].width;
    localparam int unsigned D = ShapeTable[s].depth;
    localparam int unsigned CW = $clog2(D + 1);

    logic push, pop, full, empty;
    logic [W-1:0] wdata, rdata;
    logic [CW-1:0] count;
    logic [W-1:0] model[$];
    int pops;

    aln_fifo #(
        .Width(W),
        .Depth(D),
        .HeadFlop(ShapeTable[s].head_flop)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (push),
        .data_i (wdata),
        .full_o (full),
        .pop_i  (pop),
        .data_o (rdata),
        .empty_o(empty),
        .count_o(count)
    );

    initial begin
      int push_percent;
      int pop_percent;
      int stream_pops;

      done[s] = 1'b0;
      push = 1'b0;
      pop = 1'b0;
      wdata = '0;
      pops = 0;
      @(posedge rst_n);

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        // Traffic phases: filling, draining, balanced and streaming
        if (cycle % 1000 == 0) begin
          case ((cycle / 1000) % 4)
            0: begin
              push_percent = 80;
              pop_percent  = 30;
            end
            1: begin
              push_percent = 30;
              pop_percent  = 80;
            end
            2: begin
              push_percent = 50;
              pop_percent  = 50;
            end
            default: begin
              push_percent = 100;
              pop_percent  = 100;
            end
          endcase
          stream_pops = pops;
        end

        @(negedge clk);
        push  = !full && ($urandom_range(99) < push_percent);
        pop   = !empty && ($urandom_range(99) < pop_percent);
        wdata = W'({$urandom, $urandom});

        if (count != CW'(model.size())) begin
          $error("shape %0d: count %0d, model %0d", s, count, model.size());
          errors++;
        end
        if (full != (model.size() == D)) begin
          $error("shape %0d: full %0b with %0d entries", s, full, model.size());
          errors++;
        end
        if (!empty && (model.size() == 0 || rdata !== model[0])) begin
          $error("shape %0d: head %h, model %h", s, rdata, (model.size() > 0) ? model[0] : '0);
          errors++;
        end
        if (empty && (model.size() > 0) && (D * W <= 4096)) begin
          $error("shape %0d: empty with %0d entries", s, model.size());
          errors++;
        end

        @(posedge clk);
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(wdata);
        end

        // A streaming FIFO with entries must pop on nearly every cycle
        if ((cycle % 1000 == 999) && ((cycle / 1000) % 4 == 3) && (D > 2)
            && (pops - stream_pops < 990)) begin
          $error("shape %0d: %0d pops in a streaming phase", s, pops - stream_pops);
          errors++;
        end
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
