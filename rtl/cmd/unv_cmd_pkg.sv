// Records passed between the stages of the command unit.
package unv_cmd_pkg;
  import unv_pkg::*;

  // Context fields the data path reads back
  typedef struct packed {
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
    unv_layout_t        layout;
    logic [31:0]        total_bytes;
    logic [NLB_W-1:0]   nlb;
  } unv_cmd_data_t;

  // Write-direction command handed to the unit generator after FTL issue
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    unv_cmd_data_t    data;
    logic             pi_en;
    unv_picfg_t       picfg;
  } unv_cmd_wcmd_t;

  // Write unit as the chunk table keeps it for its trip to the FTL
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [BLK_IN_UNIT_W:0] nblk;
    logic                   lba4k;
    logic                   pi_en;
    unv_picfg_t             picfg;      // reference tag of the unit's first block
    logic [NLB_W-1:0]       first_blk;
  } unv_cmd_unit_t;
  // Fused pairs and abort
  localparam int unsigned LOCK_ENTRIES = 4;
  localparam int unsigned LOCK_BUCKETS = 16;
  localparam int unsigned LOCK_REGION_SHIFT = 5;  // 32 blocks a bucket region
  localparam int unsigned WAIT_ENTRIES = 8;
  localparam int unsigned ABORT_TIMEOUT = 65536;  // cycles a slot waits for unfetched commands
  localparam int unsigned PAIR_ENTRIES = 4;
  localparam int unsigned ABORT_SLOTS = 4;

  typedef enum logic [1:0] {
    FUSE_NONE,
    FUSE_FIRST,  // Compare of a formed pair
    FUSE_SECOND  // Write of a formed pair
  } unv_fuse_e;

  typedef enum logic [1:0] {
    WAIT_WRITE,  // Write or Write Zeroes behind an overlapping lock or parked command
    WAIT_LOCK,   // Compare of a pair before its lock entry
    WAIT_DRAIN,  // Compare holding its entry, waiting for earlier writes
    WAIT_PAIR    // Write of a pair, waiting for its Compare's completion
  } unv_wait_e;

  typedef logic [ABORT_SLOTS-1:0] unv_cand_t;  // abort slots a command can still match

  // Candidate bits of a stage, updated as slots arm and finish
  function automatic unv_cand_t cand_update(
      input unv_cand_t cand, input logic [QID_W-1:0] stage_sqid, input unv_cand_t mark,
      input unv_cand_t finish, input logic [ABORT_SLOTS-1:0][QID_W-1:0] sqids);
    unv_cand_t result;
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      result[k] = !finish[k] && (cand[k] || (mark[k] && (stage_sqid == sqids[k])));
    end
    return result;
  endfunction

  // Parameter error locations for the error log
  localparam logic [15:0] ERRLOC_NONE = 16'hFFFF;
  localparam logic [15:0] ERRLOC_NSID = 16'h0004;
  localparam logic [15:0] ERRLOC_PSDT = 16'h0601;
  localparam logic [15:0] ERRLOC_PRINFO = 16'h0233;
  localparam logic [15:0] ERRLOC_NLB = 16'h0030;
  localparam logic [15:0] ERRLOC_FUSE = 16'h0001;
  localparam logic [15:0] ERRLOC_SLBA = 16'h0028;

  // Decoded command between the decode stages
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [QID_W-1:0]  sqid;
    logic [15:0]       cid;
    logic [NSID_W-1:0] nsid;
    logic [LBA_W-1:0]  slba;
    logic [LBA_W-1:0]  elba;         // last block, set by the range stages
    logic [NLB_W-1:0]  nlb;
    unv_ftl_op_e       opc;
    logic              fua;
    logic              pi_en;
    logic              lba4k;
    logic              wdata;        // Write or Compare, host data goes to the FTL
    unv_picfg_t        picfg;
    unv_cmd_data_t     data;
    unv_status_t       status;       // first failing check so far
    logic              range_check;
    logic [LBA_W-1:0]  nsze;
    unv_fuse_e         fuse;
  } unv_cmd_dec_t;

  // Read block report from the PI unit
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
    unv_status_t        status;
    logic [NLB_W-1:0]   pos;     // failing block within the command
  } unv_cmd_blk_t;

endpackage
