// Single-beat host writes (CQE, MSI or MSI-X) on the ordered write ID.
interface unv_hwr_if;
  import unv_pkg::*;

  logic               valid;
  logic               ready;  // accepted in event order with data writes
  logic [HADDR_W-1:0] addr;
  logic [      127:0] data;  // first byte in bits 7:0
  logic [        4:0] len;  // bytes, 4 or 16, never across 32 bytes
  logic               beat_done;  // pulse, this client's W beat left

  modport client(output valid, addr, data, len, input ready, beat_done);
  modport dma(input valid, addr, data, len, output ready, beat_done);
endinterface
