// Firmware dword window into the buffer.
interface unv_bufwin_if;
  import unv_pkg::*;

  logic                 valid;
  logic                 ready;
  logic                 we;
  logic [ CHUNK_W+11:0] addr;  // byte address, dword aligned
  logic [FW_DATA_W-1:0] wdata;
  logic                 rsp_valid;  // reads only
  logic [FW_DATA_W-1:0] rsp_rdata;

  modport fw(output valid, we, addr, wdata, input ready, rsp_valid, rsp_rdata);
  modport buf_(input valid, we, addr, wdata, output ready, rsp_valid, rsp_rdata);
endinterface
