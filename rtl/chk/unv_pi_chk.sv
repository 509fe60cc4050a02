// Stream, queue and chunk checks for the FTL data streams.
module unv_pi_chk
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,            // the unit's own clear
    input logic                   discard,          // the unit's own copy of the FTL abort
    input logic                   quiesce,
    input logic                   pi_busy,
    // buffer ports
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic                   rd_pi,
    input logic [BUF_WADDR_W-1:0] rd_addr,
    input logic                   rd_rsp,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic                   wr_pi,
    input logic [BUF_WADDR_W-1:0] wr_addr,
    input logic [    HSTRB_W-1:0] wr_be,
    input logic                   pi_rd_valid,
    input logic                   pi_rd_ready,
    input logic                   pi_rd_pi,
    input logic [BUF_WADDR_W-1:0] pi_rd_addr,
    input logic                   pi_wr_valid,
    input logic                   pi_wr_ready,
    input logic                   pi_wr_pi,
    input logic [BUF_WADDR_W-1:0] pi_wr_addr,
    input logic [    HSTRB_W-1:0] pi_wr_be,
    // egress queues
    input logic [$clog2(DEPTH):0] tag_count,
    input logic [$clog2(DEPTH):0] data_count,
    // FTL write stream
    input logic                   wr_tvalid,
    input logic                   wr_tready,
    input logic [      CTX_W-1:0] wr_tid,
    input logic [FTL_TUSER_W-1:0] wr_tuser,
    input logic                   wr_tlast,
    input logic [    HDATA_W-1:0] wr_tdata,
    // FTL read stream and chunks
    input logic                   rd_tvalid,
    input logic                   rd_tready,
    input logic                   rd_tlast,
    input logic                   rd_tblk_end,
    input logic                   open,
    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input logic                   free_valid,
    // block reports
    input logic                   blk_valid,
    input logic                   blk_ready,
    input logic [      CTX_W-1:0] blk_ctx,
    input logic [    CHUNK_W-1:0] blk_chunk,
    input logic                   egr_ready,
    input logic                   reftag_wrap,      // a block end carries out of the low byte
    input logic [           31:8] reftag_upper,
    input logic [           31:8] reftag_upper_inc
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // BUFFER REQUESTS HOLD UNTIL TAKEN
  a_rd_hold :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable({rd_pi, rd_addr}))
  else $error("egr_rd request changed before it was taken");

  a_wr_hold :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable({wr_pi, wr_addr, wr_be}))
  else $error("ing_wr request changed before it was taken");

  a_pi_rd_hold :
  assert property (pi_rd_valid && !pi_rd_ready |=> pi_rd_valid && $stable(pi_rd_addr))
  else $error("egr_pi_rd request changed before it was taken");

  a_pi_wr_hold :
  assert property (pi_wr_valid && !pi_wr_ready |=> pi_wr_valid && $stable({pi_wr_addr, pi_wr_be}))
  else $error("ing_pi_wr request changed before it was taken");

  // Data words on the stream ports, tuples on the PI ports
  a_port_targets :
  assert property ((rd_valid |-> !rd_pi) and (wr_valid |-> !wr_pi) and
                   (pi_rd_valid |-> pi_rd_pi) and (pi_wr_valid |-> pi_wr_pi))
  else $error("a buffer request went to the wrong store");

  a_wr_full_words :
  assert property (wr_valid |-> wr_be == '1)
  else $error("ingress data write is not a full word");

  a_pi_wr_whole :
  assert property (pi_wr_valid |-> pi_wr_be == '1)
  else $error("ingress tuple write is not a whole PI word");

  a_quiet_in_clear :
  assert property (disable iff (!rst_n) clear |-> !(rd_valid || wr_valid || pi_rd_valid ||
                                                    pi_wr_valid || blk_valid))
  else $error("a buffer request was made during clear");

  // EGRESS QUEUES
  a_tag_bound :
  assert property (int'(tag_count) <= DEPTH)
  else $error("egress tag queue overflow");

  a_data_bound :
  assert property (data_count <= tag_count)
  else $error("egress read data without a tag");

  a_rsp_room :
  assert property (rd_rsp |-> int'(data_count) < DEPTH)
  else $error("egress read data with no room");

  // FTL WRITE STREAM
  a_tvalid_hold :
  assert property (wr_tvalid && !wr_tready |=> wr_tvalid && $stable(
      {wr_tid, wr_tuser, wr_tlast, wr_tdata}
  ))
  else $error("FTL write beat changed before it was taken");

  a_abandon_last :
  assert property (wr_tvalid && wr_tuser[TUSER_ABANDON] |-> wr_tlast)
  else $error("abandon beat without tlast");

  logic             in_packet;
  logic [CTX_W-1:0] packet_tid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_packet <= 1'b0;
    end else if (wr_tvalid && wr_tready) begin
      in_packet  <= !wr_tlast;
      packet_tid <= wr_tid;
    end
  end

  a_packet_contiguous :
  assert property (wr_tvalid && in_packet |-> wr_tid == packet_tid)
  else $error("FTL write packet of tag %0d interrupted by tag %0d", packet_tid, wr_tid);

  // A first beat offered before the drain is held, as AXI4-Stream requires, and no other
  // packet starts once it has begun
  a_drain_no_new_packet :
  assert property (quiesce && $past(
      quiesce
  ) && wr_tvalid && !in_packet |-> $past(
      wr_tvalid && !wr_tready
  ))
  else $error("FTL write packet offered during quiesce");

  a_busy_tracks :
  assert property (pi_busy == (in_packet || wr_tvalid))
  else $error("pi_busy does not follow the offered beat and the open FTL write packet");

  a_egr_no_take_in_clear :
  assert property (disable iff (!rst_n) clear |-> !egr_ready)
  else $error("an egress unit was taken during clear");

  // The upper bits' increment is made a cycle ahead and must be current when it is used
  a_reftag_upper_current :
  assert property (reftag_wrap |-> reftag_upper_inc == reftag_upper + 24'd1)
  else $error("reference tag carry used a stale increment");

  // FTL READ STREAM
  a_chunk_first :
  assert property (rd_tvalid && rd_tready && !discard |-> open)
  else $error("FTL read beat taken without a chunk");

  // The stream closes in the unit's clear, which follows rst_n too, and the top gates the
  // ready with rst_n itself
  a_closed_in_clear :
  assert property (disable iff (!rst_n) clear |-> !rd_tready && !alloc_valid)
  else $error("FTL read beat or chunk taken during clear");

  a_discard_takes :
  assert property (discard |-> rd_tready)
  else $error("FTL read beat held during ftl_discard");

  a_discard_no_chunk :
  assert property (discard |-> !(alloc_valid && alloc_ready))
  else $error("chunk taken during ftl_discard");

  // Beats of the read packet taken so far, up to 31
  logic [4:0] rd_beats;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_beats <= '0;
    end else if (rd_tvalid && rd_tready && !discard) begin
      rd_beats <= rd_tlast ? '0 : ((rd_beats == 5'd31) ? rd_beats : rd_beats + 5'd1);
    end
  end

  // A read packet shorter than its unit is ended by the hardware with an error
  c_rd_packet_short :
  cover property (rd_tvalid && rd_tready && !discard && rd_tlast && !rd_tblk_end && rd_beats < 5'd15);

  a_never_frees :
  assert property (!free_valid)
  else $error("unv_pi freed a chunk");

  a_alloc_hold :
  assert property (disable iff (!rst_n || clear || discard)
                   alloc_valid && !alloc_ready |=> alloc_valid)
  else $error("chunk request withdrawn");

  // BLOCK REPORTS
  a_blk_hold :
  assert property (blk_valid && !blk_ready |=> blk_valid && $stable({blk_ctx, blk_chunk}))
  else $error("block report changed before it was taken");

endmodule
