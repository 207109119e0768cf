// Single-port RAM wrapper, read data one cycle after the read
//
// Arrays up to 4,096 bits are flops. Larger arrays become a grid of ASAP7 fakeram macros when
// ALN_ASAP7_MACROS is defined, and a behavioural array otherwise.
module aln_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "aln_assert.svh"

`ifdef ALN_ASAP7_MACROS
  localparam int unsigned MacroThreshold = 4096;
  localparam bit UseMacros = (Width * Depth > MacroThreshold);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro choice: 256-bit words for wide arrays, deep narrow macros otherwise
  localparam int unsigned TileWidth = (Width > 64) ? 256
                                    : (Width > 39) ? 64
                                    : (Depth > 256) ? 39 : 32;
  localparam int unsigned TileDepth = (Width > 64) ? ((Depth <= 64) ? 64 : 256)
                                    : (Width > 39) ? 128
                                    : (Depth > 256) ? 2048 : 256;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (!UseMacros) begin : gen_array

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : gen_macros

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row, read_row_q;
    logic [Columns*TileWidth-1:0] wdata_padded;
    logic [2**RowWidth-1:0][Columns*TileWidth-1:0] row_rdata;

    assign tile_addr = TileAddrWidth'(addr_i);
    assign row = (Rows > 1) ? RowWidth'(addr_i >> TileAddrWidth) : '0;
    assign wdata_padded = (Columns * TileWidth)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_enable;

      assign row_enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (TileWidth == 256 && TileDepth == 64) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (TileWidth == 256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (TileWidth == 64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (TileWidth == 39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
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

  `ALN_ASSERT(AddrInRange_A, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)
  `ALN_ASSERT_KNOWN(ControlKnown_A, req_i, clk_i, 1'b1)
  `ALN_ASSERT_KNOWN(AddrKnown_A, req_i ? addr_i : '0, clk_i, 1'b1)

endmodule
