// Host segments of one request, each with its place in the buffer.
interface unv_seg_if;
  import unv_pkg::*;

  logic                          valid;
  logic                          ready;
  logic            [  CTX_W-1:0] ctx;
  unv_dir_e                      dir;
  logic            [HADDR_W-1:0] haddr;
  logic            [ XLEN_W-1:0] len;  // bytes, never across a host page
  unv_seg_target_e               target;
  logic            [CHUNK_W-1:0] chunk;
  logic            [       11:0] boff;  // byte offset in the chunk's data, or in its 64 PI bytes
  logic                          last;  // last segment of the request, or of one piece of it
  logic                          more;  // with last: the request goes on in a later piece
  logic                          err;  // request failed, no transfer, status below
  unv_status_t                   status;
  logic                          h2c_room;  // a host-to-controller request may start
  logic                          c2h_room;  // a controller-to-host request may start
  logic                          fail_valid;  // a data read of this context failed
  logic            [  CTX_W-1:0] fail_ctx;

  modport xlat(
      output valid, ctx, dir, haddr, len, target, chunk, boff, last, more, err, status,
      input ready, h2c_room, c2h_room, fail_valid, fail_ctx
  );
  modport dma(
      input valid, ctx, dir, haddr, len, target, chunk, boff, last, more, err, status,
      output ready, h2c_room, c2h_room, fail_valid, fail_ctx
  );
endinterface
