// One one-read one-write register file macro of the kind chosen by the wrapper.
module unv_ram_1r1w_macro
  import unv_ram_pkg::*;
#(
    parameter int KIND = RF_128X64,
    localparam int DEPTH = rf_depth(KIND),
    localparam int WIDTH = rf_width(KIND),
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata
);

  // Every write covers the whole word, so the bit mask is tied high
  localparam logic [WIDTH-1:0] FullMask = '1;

  if (KIND == RF_128X64) begin : g_128x64
    fakeregfile_128x64 macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end else if (KIND == RF_64X64) begin : g_64x64
    fakeregfile_64x64 macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end else begin : g_32x46
    fakeregfile_32x46 macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end

endmodule
