// Reports of segment requests: landed in the buffer, or host writes issued and buffer read.
interface unv_xdone_if;
  import unv_pkg::*;

  // Request finished: landed (host to controller), or every buffer read made
  logic                      valid;
  logic        [  CTX_W-1:0] ctx;
  unv_dir_e                  dir;
  logic        [CHUNK_W-1:0] chunk;
  unv_status_t               status;

  // Read unit whose every host write address has entered the ordered write queue
  logic                      issued_valid;
  logic        [  CTX_W-1:0] issued_ctx;
  logic        [CHUNK_W-1:0] issued_chunk;
  logic                      issued_drained;  // segments dropped, no host write made

  // A new command took the context, so earlier failures of it are forgotten
  logic                      open_valid;
  logic        [  CTX_W-1:0] open_ctx;

  modport dma(
      output valid, ctx, dir, chunk, status, issued_valid, issued_ctx, issued_chunk, issued_drained,
      input open_valid, open_ctx
  );
  modport cmd(
      input valid, ctx, dir, chunk, status, issued_valid, issued_ctx, issued_chunk, issued_drained,
      output open_valid, open_ctx
  );
endinterface
