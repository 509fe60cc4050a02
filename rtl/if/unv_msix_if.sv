// BAR0 accesses to the MSI-X table and PBA, and the legacy interrupt mask.
interface unv_msix_if;
  import unv_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  logic                   req_write;
  logic                   req_pba;  // PBA, else table
  logic [           11:0] req_offset;  // byte offset, 8-byte aligned
  logic [BAR0_DATA_W-1:0] req_wdata;
  logic [BAR0_STRB_W-1:0] req_wstrb;
  logic                   rsp_valid;  // reads only, in request order
  logic [BAR0_DATA_W-1:0] rsp_rdata;
  logic [           31:0] intm;  // INTMS and INTMC mask state

  modport regs(
      output req_valid, req_write, req_pba, req_offset, req_wdata, req_wstrb, intm,
      input req_ready, rsp_valid, rsp_rdata
  );
  modport irq(
      input req_valid, req_write, req_pba, req_offset, req_wdata, req_wstrb, intm,
      output req_ready, rsp_valid, rsp_rdata
  );
endinterface
