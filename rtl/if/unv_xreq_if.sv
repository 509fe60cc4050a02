// Segment requests for one data unit or block of a context, in data order per context.
interface unv_xreq_if;
  import unv_pkg::*;

  logic                      valid;
  logic                      ready;
  logic        [  CTX_W-1:0] ctx;
  unv_dir_e                  dir;
  logic                      first;  // first request of the command, walker starts at PRP1
  logic        [CHUNK_W-1:0] chunk;
  logic        [       31:0] byte_off;  // offset of the first data byte in the command's data
  logic        [ XLEN_W-1:0] nbytes;  // data bytes, metadata excluded
  logic        [       31:0] total_bytes;  // data bytes of the whole command
  logic        [HADDR_W-1:0] prp1;
  logic        [HADDR_W-1:0] prp2;
  unv_layout_t               layout;
  logic                      end_valid;  // pulse, the context's completion is released
  logic        [  CTX_W-1:0] end_ctx;
  logic                      list_wait;  // a list or segment read is not yet on AR

  modport cmd(
      output valid, ctx, dir, first, chunk, byte_off, nbytes, total_bytes, prp1, prp2, layout,
      output end_valid, end_ctx,
      input ready, list_wait
  );
  modport xlat(
      input valid, ctx, dir, first, chunk, byte_off, nbytes, total_bytes, prp1, prp2, layout,
      input end_valid, end_ctx,
      output ready, list_wait
  );
endinterface
