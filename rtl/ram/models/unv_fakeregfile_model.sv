// Behavioral one-read one-write register file shared by the fakeregfile macro models.
module unv_fakeregfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A read and a write to one address on a shared clock edge return the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // A set mask bit writes that bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
