// Reads of a queue's base address and vector from the queue context RAM.
interface unv_qbase_if;
  import unv_pkg::*;

  logic               req_valid;
  logic               req_ready;
  logic [  QID_W-1:0] req_qid;
  logic               rsp_valid;  // in request order, never stalled
  logic [HADDR_W-1:0] rsp_base;

  modport client(output req_valid, req_qid, input req_ready, rsp_valid, rsp_base);
  modport doorbell(input req_valid, req_qid, output req_ready, rsp_valid, rsp_base);
endinterface
