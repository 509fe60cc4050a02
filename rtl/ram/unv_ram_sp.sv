// One-port synchronous RAM with registered read data.
module unv_ram_sp
  import unv_ram_pkg::*;
#(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit MACROS = MacrosDefault,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  localparam bit UseMacros = MACROS && (DEPTH * WIDTH > FlopBitsMax);

  // Read data is valid the cycle after a read and holds until the next read.
  // A write does not change it, in either build.

  if (!UseMacros) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int Kind = pick_sp(DEPTH, WIDTH);
    localparam int TileDepth = sp_depth(Kind);
    localparam int TileWidth = sp_width(Kind);
    localparam int Rows = ceil_div(DEPTH, TileDepth);
    localparam int Cols = ceil_div(WIDTH, TileWidth);
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_row[2**RowWidth];
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_read;

    assign wdata_wide = (Cols * TileWidth)'(wdata);

    // ADDRESS SPLIT
    if (Rows > 1) begin : g_rows
      assign tile_addr = addr[TileAddrWidth-1:0];
      assign row = addr[ADDR_WIDTH-1:TileAddrWidth];

      // Output row select follows the last read, like the macro outputs
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          row_read <= row;
        end
      end
    end else begin : g_one_row
      assign tile_addr = TileAddrWidth'(addr);
      assign row = '0;
      assign row_read = '0;
    end

    // TILES
    // Rows past the last tile read as zero, so the output select never leaves the array
    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_empty_row
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        unv_ram_sp_macro #(
            .KIND(Kind)
        ) tile (
            .clk(clk),
            .ce(ce && (row == RowWidth'(r))),
            .we(we),
            .addr(tile_addr),
            .wdata(wdata_wide[c*TileWidth+:TileWidth]),
            .rdata(rdata_row[r][c*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata = rdata_row[row_read][WIDTH-1:0];

  end

endmodule
