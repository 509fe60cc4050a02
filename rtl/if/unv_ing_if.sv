// Read packets landed from the FTL, reported block by block once checked.
interface unv_ing_if;
  import unv_pkg::*;

  // Check settings of a read context, written before its FTL command leaves
  logic                            cfg_valid;
  logic        [        CTX_W-1:0] cfg_ctx;
  logic                            cfg_lba4k;
  logic        [        NLB_W-1:0] cfg_nlb;
  logic                            cfg_pi_en;
  unv_picfg_t                      cfg_picfg;

  // Packet took a chunk at its first beat
  logic                            open_valid;
  logic        [        CTX_W-1:0] open_ctx;
  logic        [      CHUNK_W-1:0] open_chunk;

  // Blocks landed and checked
  logic                            blk_valid;
  logic                            blk_ready;
  logic        [        CTX_W-1:0] blk_ctx;
  logic        [      CHUNK_W-1:0] blk_chunk;
  logic        [BLK_IN_UNIT_W-1:0] blk_idx;  // block within the unit
  logic                            blk_last;  // last block of the packet
  unv_status_t                     blk_status;
  logic        [        NLB_W-1:0] blk_pos;  // failing block within the command, for the error log

  modport pi(
      input cfg_valid, cfg_ctx, cfg_lba4k, cfg_nlb, cfg_pi_en, cfg_picfg,
      output open_valid, open_ctx, open_chunk,
      output blk_valid, blk_ctx, blk_chunk, blk_idx, blk_last, blk_status, blk_pos,
      input blk_ready
  );
  modport cmd(
      output cfg_valid, cfg_ctx, cfg_lba4k, cfg_nlb, cfg_pi_en, cfg_picfg,
      input open_valid, open_ctx, open_chunk,
      input blk_valid, blk_ctx, blk_chunk, blk_idx, blk_last, blk_status, blk_pos,
      output blk_ready
  );
endinterface
