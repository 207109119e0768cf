// Synchronous first-word-fall-through FIFO
//
// data_o shows the oldest entry whenever empty_o is low. Up to 4,096 bits of storage the entries are
// flops. Larger FIFOs keep their entries in a two-port RAM and prefetch the head into a two-entry
// output buffer, so a push reaches data_o after two cycles and a pop every cycle never starves.
// With HeadFlop set, a flop FIFO shifts its entries towards a fixed head register on every pop, so
// data_o comes straight from flops for a reader far away.
module aln_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit HeadFlop = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  `include "aln_assert.svh"

  localparam int unsigned RamThreshold = 4096;
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;
  assign full_o  = (count_q == CountWidth'(Depth));

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  if (HeadFlop && Width * Depth <= RamThreshold) begin : gen_shift

    logic [Depth-1:0][Width-1:0] store_q;

    // Data storage is not reset. A push lands behind the entries that stay.
    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (push && (32'(count_q) - 32'(pop)) == i) begin
          store_q[i] <= data_i;
        end else if (pop && i + 1 < Depth) begin
          store_q[i] <= store_q[i+1];
        end
      end
    end

    assign data_o  = store_q[0];
    assign empty_o = (count_q == '0);

  end else if (Width * Depth <= RamThreshold) begin : gen_flops

    logic [Depth-1:0][Width-1:0] store_q;
    logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    // Data storage is not reset
    always_ff @(posedge clk_i) begin
      if (push) begin
        store_q[wr_ptr_q] <= data_i;
      end
    end

    assign data_o  = store_q[rd_ptr_q];
    assign empty_o = (count_q == '0);

  end else begin : gen_ram

    localparam int unsigned OutEntries = 2;

    logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;
    logic [CountWidth-1:0] ram_count_d, ram_count_q;
    logic [OutEntries-1:0][Width-1:0] out_data_q;
    logic [1:0] out_count_d, out_count_q;
    logic out_head_q, out_tail_q;
    logic read_pending_q;
    logic ram_read, bypass, ram_write;
    logic [Width-1:0] ram_rdata;
    logic out_fill;
    logic [Width-1:0] out_fill_data;

    // Prefetch while the buffer has room for every read in flight
    assign bypass = push && (ram_count_q == '0) && !read_pending_q
                    && ((out_count_q - 2'(pop)) < 2'(OutEntries));
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0)
                      && ((out_count_q + 2'(read_pending_q) - 2'(pop)) < 2'(OutEntries));
    assign out_fill = read_pending_q || bypass;
    assign out_fill_data = read_pending_q ? ram_rdata : data_i;

    always_comb begin
      ram_count_d = ram_count_q;
      if (ram_write && !ram_read) begin
        ram_count_d = ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_d = ram_count_q - 1'b1;
      end
    end

    always_comb begin
      out_count_d = out_count_q;
      if (out_fill && !pop) begin
        out_count_d = out_count_q + 1'b1;
      end else if (pop && !out_fill) begin
        out_count_d = out_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q       <= '0;
        rd_ptr_q       <= '0;
        ram_count_q    <= '0;
        out_count_q    <= '0;
        out_head_q     <= 1'b0;
        out_tail_q     <= 1'b0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        if (out_fill) begin
          out_tail_q <= !out_tail_q;
        end
        if (pop) begin
          out_head_q <= !out_head_q;
        end
        ram_count_q    <= ram_count_d;
        out_count_q    <= out_count_d;
        read_pending_q <= ram_read;
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_fill) begin
        out_data_q[out_tail_q] <= out_fill_data;
      end
    end

    aln_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(data_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    assign data_o  = out_data_q[out_head_q];
    assign empty_o = (out_count_q == '0);

    `ALN_ASSERT(OutBufferBound_A, out_count_q + 2'(read_pending_q) <= 2'(OutEntries))
    `ALN_ASSERT(CountSplit_A,
                count_q == ram_count_q + CountWidth'(out_count_q) + CountWidth'(read_pending_q))

  end

  `ALN_ASSERT(NoPushWhenFull_A, push_i |-> !full_o)
  `ALN_ASSERT(NoPopWhenEmpty_A, pop_i |-> !empty_o)
  `ALN_ASSERT(CountBound_A, count_q <= CountWidth'(Depth))
  `ALN_ASSERT_KNOWN(ControlKnown_A, {push_i, pop_i, full_o, empty_o})
  `ALN_ASSERT_KNOWN(HeadKnown_A, empty_o ? '0 : data_o)
  `ALN_COVER(Full_C, full_o)

endmodule
