// Host memory reads of a client with tags of its own; the data comes back as bus beats.
interface unv_rd_if #(
    parameter int unsigned TAG_W = 5
);
  import unv_pkg::*;

  logic               req_valid;
  logic               req_ready;
  logic [HADDR_W-1:0] req_addr;
  logic [ XLEN_W-1:0] req_len;  // bytes, never across a 4 KiB boundary
  logic [  TAG_W-1:0] req_tag;
  logic               rsp_valid;  // never stalled, the client holds room for every tag
  logic [  TAG_W-1:0] rsp_tag;
  logic [HDATA_W-1:0] rsp_data;  // 32-byte aligned beat as the bus carried it
  logic               rsp_last;
  logic               rsp_err;

  modport client(
      output req_valid, req_addr, req_len, req_tag,
      input req_ready, rsp_valid, rsp_tag, rsp_data, rsp_last, rsp_err
  );
  modport dma(
      input req_valid, req_addr, req_len, req_tag,
      output req_ready, rsp_valid, rsp_tag, rsp_data, rsp_last, rsp_err
  );
endinterface
