// Word writes into the buffer or its PI store; a partial word is merged inside unv_buf.
interface unv_bufwr_if;
  import unv_pkg::*;

  logic                   valid;
  logic                   ready;
  logic                   pi;  // PI store, else chunk data
  logic [BUF_WADDR_W-1:0] addr;  // word address, PI store uses the low PI_WADDR_W bits
  logic [    HDATA_W-1:0] data;
  logic [    HSTRB_W-1:0] be;
  logic [ BUF_DONE_W-1:0] done;  // taken writes now in the RAM, oldest first

  modport src(output valid, pi, addr, data, be, input ready, done);
  modport buf_(input valid, pi, addr, data, be, output ready, done);
endinterface
