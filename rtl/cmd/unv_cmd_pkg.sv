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
    unv_picfg_t             picfg;  // reference tag of the unit's first block
  } unv_cmd_unit_t;

  // Segment request as sent to the translation unit
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic               first;
    logic [CHUNK_W-1:0] chunk;
    logic [31:0]        byte_off;
    logic [XLEN_W-1:0]  nbytes;
    logic [31:0]        total_bytes;
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
    unv_layout_t        layout;
  } unv_cmd_xreq_t;

  // Read block report from the PI unit
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
    unv_status_t        status;
  } unv_cmd_blk_t;

endpackage
