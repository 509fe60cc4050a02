// One one-port SRAM macro of the kind chosen by the wrapper.
module unv_ram_sp_macro
  import unv_ram_pkg::*;
#(
    parameter int KIND = SP_256X256,
    localparam int DEPTH = sp_depth(KIND),
    localparam int WIDTH = sp_width(KIND),
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  if (KIND == SP_256X256) begin : g_256x256
    fakeram7_256x256 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_64X256) begin : g_64x256
    fakeram7_64x256 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_256X128) begin : g_256x128
    fakeram_256x128 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_256X64) begin : g_256x64
    fakeram_256x64 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_256X32) begin : g_256x32
    fakeram7_256x32 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_128X64) begin : g_128x64
    fakeram7_128x64 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (KIND == SP_2048X39) begin : g_2048x39
    fakeram7_2048x39 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else begin : g_512x8
    fakeram_512x8 macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end

endmodule
