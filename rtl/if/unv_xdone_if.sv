// One report a segment request: landed in the buffer, or host writes issued and buffer read.
interface unv_xdone_if;
  import unv_pkg::*;

  logic               valid;
  logic [CTX_W-1:0]   ctx;
  unv_dir_e           dir;
  logic [CHUNK_W-1:0] chunk;
  unv_status_t        status;

  modport dma(output valid, ctx, dir, chunk, status);
  modport cmd(input valid, ctx, dir, chunk, status);
endinterface
