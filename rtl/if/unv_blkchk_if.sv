// Read packets opened, pieces landed and blocks checked by the FTL read stream, for the host write side.
interface unv_blkchk_if;
  import unv_pkg::*;

  // Packet took a chunk at its first beat
  logic                   open_valid;
  logic [    CHUNK_W-1:0] open_chunk;

  // 512 B piece taken by the buffer, its PI tuple too at a block end; count is the pieces of
  // the chunk now taken. Host write addresses may leave on it.
  logic                   taken_valid;
  logic [    CHUNK_W-1:0] taken_chunk;
  logic [BLK_IN_UNIT_W:0] taken_count;

  // The same piece in the RAM, which the buffer has reported; count as above. Buffer reads
  // wait for it.
  logic                   land_valid;
  logic [    CHUNK_W-1:0] land_chunk;
  logic [BLK_IN_UNIT_W:0] land_count;

  // Block checked, a cycle or more after its last piece was taken
  logic                   blk_valid;
  logic [      CTX_W-1:0] blk_ctx;
  logic [    CHUNK_W-1:0] blk_chunk;
  logic                   blk_ok;

  modport pi(
      output open_valid, open_chunk, taken_valid, taken_chunk, taken_count, land_valid,
             land_chunk, land_count, blk_valid, blk_ctx, blk_chunk, blk_ok
  );
  modport dma(
      input open_valid, open_chunk, taken_valid, taken_chunk, taken_count, land_valid,
              land_chunk, land_count, blk_valid, blk_ctx, blk_chunk, blk_ok
  );
endinterface
