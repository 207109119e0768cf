// Two-port RAM wrapper with one read and one write port, read data one cycle after the read
//
// Arrays up to 4,096 bits are flops. Larger arrays become a grid of ASAP7 fakeregfile macros when
// ALN_ASAP7_MACROS is defined, and a behavioural array otherwise. A read of the address written in
// the same cycle is not allowed, because the macros do not define its result.
module aln_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  `include "aln_assert.svh"

`ifdef ALN_ASAP7_MACROS
  localparam int unsigned MacroThreshold = 4096;
  localparam bit UseMacros = (Width * Depth > MacroThreshold);
`else
  localparam bit UseMacros = 1'b0;
`endif

  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 128;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (!UseMacros) begin : gen_array

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else begin : gen_macros

    logic [RowWidth-1:0] write_row, read_row, read_row_q;
    logic [Columns*TileWidth-1:0] wdata_padded;
    logic [2**RowWidth-1:0][Columns*TileWidth-1:0] row_rdata;

    assign write_row = (Rows > 1) ? RowWidth'(waddr_i >> TileAddrWidth) : '0;
    assign read_row = (Rows > 1) ? RowWidth'(raddr_i >> TileAddrWidth) : '0;
    assign wdata_padded = (Columns * TileWidth)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic write_enable, read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(r));
      assign read_enable  = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [TileWidth-1:0] tile_rdata;

        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (TileDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (TileAddrWidth'(waddr_i)),
              .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
              .wmask_in ('1),
              .ren_in   (read_enable),
              .raddr_in (TileAddrWidth'(raddr_i)),
              .rdata_out(tile_rdata)
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (TileAddrWidth'(waddr_i)),
              .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
              .wmask_in ('1),
              .ren_in   (read_enable),
              .raddr_in (TileAddrWidth'(raddr_i)),
              .rdata_out(tile_rdata)
          );
        end
      end
    end

    // Unused row codes read zero, so the row mux has no undefined input
    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : gen_unused_row
      assign row_rdata[r] = '0;
    end

    assign rdata_o = Width'(row_rdata[read_row_q]);

  end

  `ALN_ASSERT(WriteAddrInRange_A, we_i |-> 32'(waddr_i) < Depth, clk_i, 1'b1)
  `ALN_ASSERT(ReadAddrInRange_A, re_i |-> 32'(raddr_i) < Depth, clk_i, 1'b1)
  `ALN_ASSERT(NoReadOfWrittenAddr_A, we_i && re_i |-> waddr_i != raddr_i, clk_i, 1'b1)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {we_i, re_i}, clk_i, 1'b1)

endmodule
