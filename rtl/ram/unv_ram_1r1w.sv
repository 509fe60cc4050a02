// RAM with one read port and one write port usable in the same cycle.
module unv_ram_1r1w
  import unv_ram_pkg::*;
#(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter bit MACROS = MacrosDefault,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata
);

  localparam bit UseMacros = MACROS && (DEPTH * WIDTH > FlopBitsMax);

  // A read of the address written in the same cycle returns the old word.

  if (!UseMacros) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros

    localparam int Kind = pick_rf(DEPTH, WIDTH);
    localparam int TileDepth = rf_depth(Kind);
    localparam int TileWidth = rf_width(Kind);
    localparam int Rows = ceil_div(DEPTH, TileDepth);
    localparam int Cols = ceil_div(WIDTH, TileWidth);
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_row[2**RowWidth];
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;

    assign wdata_wide = (Cols * TileWidth)'(wdata);

    // ADDRESS SPLIT
    if (Rows > 1) begin : g_rows
      assign tile_raddr = raddr[TileAddrWidth-1:0];
      assign tile_waddr = waddr[TileAddrWidth-1:0];
      assign read_row   = raddr[ADDR_WIDTH-1:TileAddrWidth];
      assign write_row  = waddr[ADDR_WIDTH-1:TileAddrWidth];

      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end
    end else begin : g_one_row
      assign tile_raddr = TileAddrWidth'(raddr);
      assign tile_waddr = TileAddrWidth'(waddr);
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_row_q = '0;
    end

    // TILES
    // Rows past the last tile read as zero, so the output select never leaves the array
    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_empty_row
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        unv_ram_1r1w_macro #(
            .KIND(Kind)
        ) tile (
            .clk(clk),
            .re(re && (read_row == RowWidth'(r))),
            .raddr(tile_raddr),
            .rdata(rdata_row[r][c*TileWidth+:TileWidth]),
            .we(we && (write_row == RowWidth'(r))),
            .waddr(tile_waddr),
            .wdata(wdata_wide[c*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata = rdata_row[read_row_q][WIDTH-1:0];

  end

endmodule
