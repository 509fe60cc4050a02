// Behavioral one-port SRAM shared by the fakeram macro models.
module unv_fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Output holds between reads and is not updated by a write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
