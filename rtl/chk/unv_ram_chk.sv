// Address range and control checks for the RAM wrappers.
module unv_ram_chk #(
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    input logic                  clk,
    input logic                  read,
    input logic [ADDR_WIDTH-1:0] read_addr,
    input logic                  write,
    input logic [ADDR_WIDTH-1:0] write_addr
);

  // The wrapper has no reset, so checks start once both controls have been known at a clock
  // edge, and one cycle later, since the users' reset takes effect only at that first edge.
  bit known;
  bit armed;

  always_ff @(posedge clk) begin
    if (!$isunknown({read, write})) begin
      known <= 1'b1;
    end
    armed <= known;
  end

  // CONTROL KNOWN
  a_control_known :
  assert property (@(posedge clk) armed |-> !$isunknown({read, write}))
  else $error("RAM control is unknown");

  // ADDRESSES
  a_read_addr_known :
  assert property (@(posedge clk) disable iff (!armed) read |-> !$isunknown(read_addr))
  else $error("RAM read address is unknown");

  a_write_addr_known :
  assert property (@(posedge clk) disable iff (!armed) write |-> !$isunknown(write_addr))
  else $error("RAM write address is unknown");

  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!armed) read |-> int'(read_addr) < DEPTH)
  else $error("RAM read address %0d is past depth %0d", read_addr, DEPTH);

  a_write_addr_range :
  assert property (@(posedge clk) disable iff (!armed) write |-> int'(write_addr) < DEPTH)
  else $error("RAM write address %0d is past depth %0d", write_addr, DEPTH);

endmodule

bind unv_ram_sp unv_ram_chk #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) ram_chk (
    .clk(clk),
    .read(ce && !we),
    .read_addr(addr),
    .write(ce && we),
    .write_addr(addr)
);

bind unv_ram_1r1w unv_ram_chk #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) ram_chk (
    .clk(clk),
    .read(re),
    .read_addr(raddr),
    .write(we),
    .write_addr(waddr)
);
