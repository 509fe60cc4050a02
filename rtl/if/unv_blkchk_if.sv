// Read packets opened and blocks checked by the FTL read stream, for the host write side.
interface unv_blkchk_if;
  import unv_pkg::*;

  // Packet took a chunk at its first beat
  logic                     open_valid;
  logic [CHUNK_W-1:0]       open_chunk;

  // Block landed and checked; count is the 512 B pieces of the chunk now checked
  logic                     blk_valid;
  logic [CTX_W-1:0]         blk_ctx;
  logic [CHUNK_W-1:0]       blk_chunk;
  logic [BLK_IN_UNIT_W:0]   blk_count;
  logic                     blk_ok;

  modport pi(output open_valid, open_chunk, blk_valid, blk_ctx, blk_chunk, blk_count,
             blk_ok);
  modport dma(input open_valid, open_chunk, blk_valid, blk_ctx, blk_chunk, blk_count,
              blk_ok);
endinterface
