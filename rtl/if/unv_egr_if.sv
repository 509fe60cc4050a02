// Write units sent from their chunk to the FTL write stream, in chunk order.
interface unv_egr_if;
  import unv_pkg::*;

  logic                          valid;
  logic                          ready;
  logic        [      CTX_W-1:0] ctx;
  logic        [    CHUNK_W-1:0] chunk;
  logic        [BLK_IN_UNIT_W:0] nblk;  // blocks in the unit, 1 to 8
  logic                          lba4k;
  logic                          pi_en;  // the stream carries PI tuples
  unv_picfg_t                    picfg;  // reference tag of the unit's first block
  logic        [      NLB_W-1:0] first_blk;  // the unit's first block within the command
  logic                          abandon;  // send one abandon beat for the tag, no data
  logic                          done_valid;  // pulse, packet sent and chunk read
  logic        [      CTX_W-1:0] done_ctx;
  logic        [    CHUNK_W-1:0] done_chunk;
  unv_status_t                   done_status;  // check failed, the packet ended with abandon
  logic        [      NLB_W-1:0] done_pos;  // failing block within the command

  modport cmd(
      output valid, ctx, chunk, nblk, lba4k, pi_en, picfg, first_blk, abandon,
      input ready, done_valid, done_ctx, done_chunk, done_status, done_pos
  );
  modport pi(
      input valid, ctx, chunk, nblk, lba4k, pi_en, picfg, first_blk, abandon,
      output ready, done_valid, done_ctx, done_chunk, done_status, done_pos
  );
endinterface
