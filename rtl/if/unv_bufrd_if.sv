// Word reads from the buffer or its PI store, answered in order.
interface unv_bufrd_if;
  import unv_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  logic                   req_pi;
  logic [BUF_WADDR_W-1:0] req_addr;
  logic                   rsp_valid;  // never stalled
  logic [    HDATA_W-1:0] rsp_data;

  modport src(output req_valid, req_pi, req_addr, input req_ready, rsp_valid, rsp_data);
  modport buf_(input req_valid, req_pi, req_addr, output req_ready, rsp_valid, rsp_data);
endinterface
