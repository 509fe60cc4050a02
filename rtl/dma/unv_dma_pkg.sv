// Records passed between the stages of the host write side.
package unv_dma_pkg;
  import unv_pkg::*;

  // Write address of one burst
  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [7:0]         len;
  } unv_dma_aw_t;

  // W beats of one piece: buffer words shifted into host lanes, or one CQE or interrupt beat.
  // A piece that does not close its burst hands a partial last beat to the next piece.
  typedef struct packed {
    logic         single;
    logic         irq;
    logic         flush;      // ends a joined burst whose next piece was dropped
    logic         close;      // last piece of its burst
    logic [127:0] data;
    logic [4:0]   bytes;
    logic [4:0]   host_lane;
    logic [4:0]   src_lane;
    logic [4:0]   end_lane;
    logic [7:0]   last_beat;
    logic [7:0]   last_word;
  } unv_dma_w_t;

  // Buffer reads of one burst, and the request report that follows its last one
  typedef struct packed {
    logic                   words;      // buffer reads to make, else only the report
    logic                   pi;
    logic [BUF_WADDR_W-1:0] addr;
    logic [7:0]             last_word;
    logic                   done;
    logic [CTX_W-1:0]       ctx;
    logic [CHUNK_W-1:0]     chunk;
    unv_status_t            status;
    logic [BLK_IN_UNIT_W:0] need;       // pieces of the chunk landed before the reads
  } unv_dma_r_t;

endpackage
