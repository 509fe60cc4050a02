// One buffer bank: word reads, full writes and read-merge-write of partial words.
module unv_buf_bank
  import unv_pkg::*;
#(
    parameter  int unsigned DEPTH = 1024,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               op_valid,
    input  logic               op_write,
    input  logic               op_partial,      // some byte enables clear
    input  logic [  AddrW-1:0] op_addr,
    input  logic [HSTRB_W-1:0] op_be,           // the cycle after the op
    input  logic [HDATA_W-1:0] op_wdata,        // the cycle after the op
    output logic               busy,            // write-back slot, grant nothing this cycle
    output logic [        2:0] merge_valid,
    output logic [  AddrW-1:0] merge_addr [3],
    output logic [HDATA_W-1:0] rdata
);

  // ACCESS STAGE
  logic               ram_ce;
  logic               ram_we;
  logic [  AddrW-1:0] ram_addr;
  logic [HDATA_W-1:0] ram_wdata;
  logic [HDATA_W-1:0] ram_rdata;
  logic               write_back;
  logic [HDATA_W-1:0] merged_word;

  // Partial writes travel beside the read for three cycles. Their data comes a cycle after
  // the op, so the data stages start at the second.
  logic [        2:0] rmw_valid;
  logic [  AddrW-1:0] rmw_addr    [  3];
  logic [HDATA_W-1:0] rmw_wdata   [1:2];
  logic [HSTRB_W-1:0] rmw_be      [1:2];
  logic               partial;
  logic [HDATA_W-1:0] bit_mask;
  logic [HDATA_W-1:0] merged;

  assign partial = op_write && op_partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_ce     <= 1'b0;
      rmw_valid  <= '0;
      write_back <= 1'b0;
    end else begin
      ram_ce     <= op_valid || rmw_valid[2];
      rmw_valid  <= {rmw_valid[1:0], op_valid && partial};
      write_back <= rmw_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_valid[2]) begin
      ram_we      <= 1'b1;
      ram_addr    <= rmw_addr[2];
      merged_word <= merged;
    end else begin
      ram_we   <= op_write && !partial;
      ram_addr <= op_addr;
    end
    rmw_addr[0]  <= op_addr;
    rmw_addr[1]  <= rmw_addr[0];
    rmw_addr[2]  <= rmw_addr[1];
    rmw_wdata[1] <= op_wdata;
    rmw_be[1]    <= op_be;
    rmw_wdata[2] <= rmw_wdata[1];
    rmw_be[2]    <= rmw_be[1];
  end

  // The write data reaches the RAM from flops through this mux in the access cycle
  assign ram_wdata = write_back ? merged_word : op_wdata;

  unv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HDATA_W)
  ) ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ DATA REGISTER
  always_ff @(posedge clk) begin
    rdata <= ram_rdata;
  end

  // MERGE
  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      bit_mask[lane*8+:8] = {8{rmw_be[2][lane]}};
    end
    merged = (rdata & ~bit_mask) | (rmw_wdata[2] & bit_mask);
  end

  assign busy = rmw_valid[2];
  assign merge_valid = rmw_valid;
  assign merge_addr = rmw_addr;

endmodule
