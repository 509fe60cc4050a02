// Handshake, chunk and completion checks of the command unit.
module unv_cmd_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    localparam int unsigned NumChunks = 1 << CHUNK_W,
    localparam int unsigned FreeCountW = $clog2(NUM_CTX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic ftl_discard,
    input logic quiesce,

    // Ports
    input logic                     sqe_valid,
    input logic                     sqe_ready,
    input logic                     mbox_valid,
    input logic                     mbox_ready,
    input logic [        CTX_W-1:0] mbox_ctx,
    input logic                     ftl_cmd_valid,
    input logic                     ftl_cmd_ready,
    input logic [        CTX_W-1:0] ftl_cmd_tag,
    input logic [       NSID_W-1:0] ftl_cmd_nsid,
    input logic [        LBA_W-1:0] ftl_cmd_slba,
    input logic [    FTL_OPC_W-1:0] ftl_cmd_opc,
    input logic                     ftl_cpl_valid,
    input logic                     ftl_cpl_ready,
    input logic                     ftl_cpl_take,
    input logic                     ctx_free,
    input logic                     cfg_valid,
    input logic                     open_ctx_valid,
    input logic                     pre_valid,
    input logic                     fwxfer_done_valid,
    input logic                     errlog_valid,
    input logic                     flush_done,
    input logic                     xreq_valid,
    input logic                     xreq_ready,
    input logic [        CTX_W-1:0] xreq_ctx,
    input logic [      CHUNK_W-1:0] xreq_chunk,
    input logic [             31:0] xreq_byte_off,
    input logic [       XLEN_W-1:0] xreq_nbytes,
    input logic                     xdone_valid,
    input logic [      CHUNK_W-1:0] xdone_chunk,
    input logic                     alloc_valid,
    input logic                     alloc_ready,
    input logic [      CHUNK_W-1:0] alloc_chunk,
    input logic                     free_valid,
    input logic [      CHUNK_W-1:0] free_chunk,
    input logic                     egr_valid,
    input logic                     egr_ready,
    input logic [        CTX_W-1:0] egr_ctx,
    input logic [      CHUNK_W-1:0] egr_chunk,
    input logic                     egr_abandon,
    input logic [  BLK_IN_UNIT_W:0] egr_nblk,
    input logic                     egr_done_valid,
    input logic [      CHUNK_W-1:0] egr_done_chunk,
    input logic                     open_valid,
    input logic [      CHUNK_W-1:0] open_chunk,
    input logic                     blk_valid,
    input logic                     blk_ready,
    input logic [      CHUNK_W-1:0] blk_chunk,
    input logic [BLK_IN_UNIT_W-1:0] blk_idx,
    input logic                     issued_valid,
    input logic [        CTX_W-1:0] issued_ctx,
    input logic [      CHUNK_W-1:0] issued_chunk,
    input logic                     cplreq_valid,
    input logic                     cplreq_ready,
    input logic [        CTX_W-1:0] cplreq_ctx,
    input logic [             15:0] cplreq_cid,
    input logic                     fwxfer_valid,
    input logic                     fwxfer_ready,
    input logic                     fwcpl_valid,
    input logic                     fwcpl_ready,
    input logic                     shutdown,
    input logic                     sqe_pending,        // SQEs granted and not yet delivered

    // Internal state
    input logic [     FreeCountW-1:0] free_stored,
    input logic [                1:0] pref_count,
    input logic [      NumChunks-1:0] ch_held,
    input logic [      NumChunks-1:0] ch_read,
    input logic [      NumChunks-1:0] ch_landed,
    input logic [          CTX_W-1:0] ch_ctx           [NumChunks],
    input logic [          NLB_W-1:0] egr_first_blk,
    input logic                       release_take,
    input logic [        CHUNK_W-1:0] release_chunk,
    input logic                       gate_open,
    input logic [          CTX_W-1:0] gate_ctx,
    input logic [        NUM_CTX-1:0] gate_sent,
    input logic                       gate_pending,
    input logic [$clog2(NUM_CTX)-1:0] gate_pending_ctx,
    input logic                       fwxfer_busy,
    input logic                       fw_release,
    input logic                       walk_end_valid,
    input logic [          CTX_W-1:0] walk_end_ctx,
    input logic                       list_wait,
    input logic                       new_ctx_valid,
    input logic [          CTX_W-1:0] new_ctx,
    input logic                       new_ctx_uncounted,
    input logic                       flush_take
);

  logic active;
  assign active = rst_n && !clear;

  // HANDSHAKES
  a_mbox_hold :
  assert property (@(posedge clk) disable iff (!active)
      mbox_valid && !mbox_ready |=> mbox_valid && $stable(
      mbox_ctx
  ))
  else $error("mailbox entry dropped or changed before it was taken");

  a_ftl_cmd_hold :
  assert property (@(posedge clk) disable iff (!active)
      ftl_cmd_valid && !ftl_cmd_ready |=> ftl_cmd_valid
          && $stable(
      {ftl_cmd_tag, ftl_cmd_nsid, ftl_cmd_slba, ftl_cmd_opc}
  ))
  else $error("FTL command dropped or changed before it was taken");

  a_xreq_hold :
  assert property (@(posedge clk) disable iff (!active)
      xreq_valid && !xreq_ready |=> xreq_valid
          && $stable(
      {xreq_ctx, xreq_chunk, xreq_byte_off, xreq_nbytes}
  ))
  else $error("segment request dropped or changed before it was taken");

  a_egr_hold :
  assert property (@(posedge clk) disable iff (!active)
      egr_valid && !egr_ready |=> egr_valid && $stable(
      {egr_ctx, egr_chunk, egr_abandon, egr_nblk}
  ))
  else $error("egress unit dropped or changed before it was taken");

  a_cplreq_hold :
  assert property (@(posedge clk) disable iff (!active)
      cplreq_valid && !cplreq_ready |=> cplreq_valid && $stable(
      {cplreq_ctx, cplreq_cid}
  ))
  else $error("completion request dropped or changed before it was taken");

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!active) alloc_valid && !alloc_ready |=> alloc_valid)
  else $error("chunk request withdrawn before a grant");

  // CLEAR
  // The unit's own clear flop marks the clear cycles, and every port is closed in each of them
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !(ftl_cmd_valid || mbox_valid
      || xreq_valid || egr_valid || cplreq_valid || alloc_valid || free_valid || sqe_ready
      || blk_ready || fwxfer_ready || fwcpl_ready || ftl_cpl_ready || ctx_free || cfg_valid
      || open_ctx_valid || pre_valid || fwxfer_done_valid || errlog_valid || flush_done))
  else $error("a port is active during clear");

  a_clear_reopen :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && $past(
      clear
  ) |-> ftl_cpl_ready && blk_ready && sqe_ready && fwcpl_ready)
  else $error("a port stays closed in the first cycle after the clear");

  a_quiesce_no_ftl :
  assert property (@(posedge clk) disable iff (!active)
      quiesce && !ftl_cmd_valid |=> !ftl_cmd_valid)
  else $error("FTL command issued during quiesce");

  // From the cycle after the discard rises until the cycle after it falls, every beat is
  // taken and none is kept
  logic discard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= ftl_discard;
    end
  end

  a_discard_takes_all :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q |-> ftl_cpl_ready)
  else $error("FTL completion not taken during the FTL abort");

  a_discard_drops :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q |-> !ftl_cpl_take)
  else $error("FTL completion kept during the FTL abort");

  a_cpl_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_cpl_take |-> ftl_cpl_valid && ftl_cpl_ready)
  else $error("FTL completion kept without a handshake");

  // REQUEST FIELDS
  a_xreq_length :
  assert property (@(posedge clk) disable iff (!active)
      xreq_valid |-> xreq_nbytes != '0 && xreq_nbytes <= XLEN_W'(CHUNK_BYTES))
  else $error("segment request of %0d bytes", xreq_nbytes);

  a_abandon_no_chunk :
  assert property (@(posedge clk) disable iff (!active)
      egr_valid && egr_abandon |-> egr_chunk == FW_CHUNK)
  else $error("abandon beat names a data chunk");

  a_egr_landed :
  assert property (@(posedge clk) disable iff (!active)
      egr_valid && !egr_abandon |-> ch_held[egr_chunk] && !ch_read[egr_chunk]
          && ch_landed[egr_chunk])
  else $error("egress of chunk %0d that is not a landed write unit", egr_chunk);

  a_egr_nblk :
  assert property (@(posedge clk) disable iff (!active)
      egr_valid && !egr_abandon |-> egr_nblk != '0 && egr_nblk <= (BLK_IN_UNIT_W + 1)'(8))
  else $error("egress unit of %0d blocks", egr_nblk);

  // CHUNKS
  a_grant_not_fw :
  assert property (@(posedge clk) disable iff (!active)
      alloc_valid && alloc_ready |-> alloc_chunk != FW_CHUNK && !ch_held[alloc_chunk])
  else $error("chunk %0d granted while held or reserved", alloc_chunk);

  a_xdone_held :
  assert property (@(posedge clk) disable iff (!active)
      xdone_valid && xdone_chunk != FW_CHUNK |-> ch_held[xdone_chunk])
  else $error("host transfer report for chunk %0d that is not held", xdone_chunk);

  a_open_free :
  assert property (@(posedge clk) disable iff (!active)
      open_valid |-> open_chunk != FW_CHUNK && !ch_held[open_chunk])
  else $error("read packet opened on chunk %0d, which is held", open_chunk);

  a_blk_held :
  assert property (@(posedge clk) disable iff (!active)
      blk_valid |-> ch_held[blk_chunk] && ch_read[blk_chunk])
  else $error("read block report for chunk %0d that is not an open read unit", blk_chunk);

  a_issued_held :
  assert property (@(posedge clk) disable iff (!active)
      issued_valid && issued_chunk != FW_CHUNK |-> ch_held[issued_chunk] && ch_read[issued_chunk]
          && ch_ctx[issued_chunk] == issued_ctx)
  else
    $error(
        "writes issued for chunk %0d, which is not a read unit of context %0d",
        issued_chunk,
        issued_ctx
    );

  a_egr_done_held :
  assert property (@(posedge clk) disable iff (!active)
      egr_done_valid && egr_done_chunk != FW_CHUNK |-> ch_held[egr_done_chunk])
  else $error("egress done for chunk %0d that is not held", egr_done_chunk);

  a_release_held :
  assert property (@(posedge clk) disable iff (!active)
      release_take |-> ch_held[release_chunk] ##1 free_valid && free_chunk == $past(
      release_chunk
  ))
  else $error("chunk release out of step with the free port");

  // EGRESS ORDER
  // Units of one context reach unv_pi in block order with none left out, from the FTL command
  // on, whatever other contexts send between them
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  logic [NUM_CTX-1:0] egr_known;
  logic [  NLB_W-1:0] egr_expect[NUM_CTX];

  always_ff @(posedge clk) begin
    if (!active) begin
      egr_known <= '0;
    end else begin
      if (ftl_cmd_valid && ftl_cmd_ready) begin
        egr_known[CtxAddrW'(ftl_cmd_tag)]  <= 1'b1;
        egr_expect[CtxAddrW'(ftl_cmd_tag)] <= '0;
      end
      if (egr_valid && egr_ready && !egr_abandon) begin
        egr_expect[CtxAddrW'(egr_ctx)] <= egr_first_blk + NLB_W'(egr_nblk);
      end
    end
  end

  a_egr_block_order :
  assert property (@(posedge clk) disable iff (!active)
      egr_valid && !egr_abandon && egr_known[CtxAddrW'(egr_ctx)]
      |-> egr_first_blk == egr_expect[CtxAddrW'(egr_ctx)])
  else
    $error(
        "egress unit of context %0d starts at block %0d, expected %0d",
        egr_ctx,
        egr_first_blk,
        egr_expect[CtxAddrW'(egr_ctx)]
    );

  // CONTEXTS
  a_free_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_stored <= FreeCountW'(NUM_CTX) && pref_count <= 2'd2)
  else $error("free list holds more contexts than exist");

  // A release reaches gate_sent a cycle late, so the pending one counts as sent
  logic [$clog2(NUM_CTX)-1:0] gate_addr;

  assign gate_addr = gate_ctx[$clog2(NUM_CTX)-1:0];

  a_one_completion :
  assert property (@(posedge clk) disable iff (!active) gate_open |->
      !gate_sent[gate_addr] && !(gate_pending && gate_pending_ctx == gate_addr))
  else $error("second completion for context %0d", gate_ctx);

  a_fwcpl_after_xfer :
  assert property (@(posedge clk) disable iff (!active) fw_release |-> !fwxfer_busy)
  else $error("firmware completion released while a transfer is open");

  // SHUTDOWN FLUSH
  // Every SQE taken from fetch is owed until its command asks for its completion, except an
  // Asynchronous Event Request, which leaves the count when it is allocated.
  localparam int unsigned OwedW = $clog2(NUM_CTX + 1) + 1;

  logic [NUM_CTX-1:0] aer_held;
  logic [  OwedW-1:0] owed;
  logic               sqe_take;
  logic               owed_done;
  logic               aer_alloc;

  assign sqe_take  = sqe_valid && sqe_ready;
  assign aer_alloc = new_ctx_valid && new_ctx_uncounted;
  assign owed_done = cplreq_valid && cplreq_ready && !aer_held[cplreq_ctx[$clog2(NUM_CTX)-1:0]];

  always_ff @(posedge clk) begin
    if (!active) begin
      owed <= '0;
      aer_held <= '0;
    end else begin
      owed <= owed + OwedW'(sqe_take) - OwedW'(aer_alloc) - OwedW'(owed_done);
      if (cplreq_valid && cplreq_ready) begin
        aer_held[cplreq_ctx[$clog2(NUM_CTX)-1:0]] <= 1'b0;
      end
      if (aer_alloc) begin
        aer_held[new_ctx[$clog2(NUM_CTX)-1:0]] <= 1'b1;
      end
    end
  end

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!active)
      owed + OwedW'(sqe_take) >= OwedW'(aer_alloc) + OwedW'(owed_done))
  else $error("more commands finished than SQEs were taken");

  a_flush_after_commands :
  assert property (@(posedge clk) disable iff (!active) flush_take |-> shutdown && owed == '0)
  else $error("shutdown flush taken with %0d commands unfinished", owed);

  a_flush_after_fetch :
  assert property (@(posedge clk) disable iff (!active) flush_take |-> !sqe_pending)
  else $error("shutdown flush taken while SQEs granted before the shutdown are undelivered");

  // COVERAGE
  c_abandon :
  cover property (@(posedge clk) disable iff (!active) egr_valid && egr_ready && egr_abandon);

  c_read_block :
  cover property (@(posedge clk) disable iff (!active) blk_valid && blk_ready);

  c_read_eighth_block :
  cover property (@(posedge clk) disable iff (!active) blk_valid && blk_idx == BLK_IN_UNIT_W'(7));

  c_fw_transfer :
  cover property (@(posedge clk) disable iff (!active) fwxfer_valid && fwxfer_ready);

  c_fw_completion :
  cover property (@(posedge clk) disable iff (!active) fwcpl_valid && fwcpl_ready && fwxfer_busy);

  c_sqe :
  cover property (@(posedge clk) disable iff (!active) sqe_valid && sqe_ready);

  // WALK END
  // Translation is told the end of every context before its completion request, and no
  // completion request is released while a list or segment read waits for the AR channel.
  logic [NUM_CTX-1:0] walk_ended;
  logic cplreq_open;  // the port was free or taken in the last cycle
  logic list_wait_q;

  always_ff @(posedge clk) begin
    cplreq_open <= !cplreq_valid || cplreq_ready;
    list_wait_q <= list_wait;
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      walk_ended <= '0;
    end else begin
      if (cplreq_valid && cplreq_ready) begin
        walk_ended[CtxAddrW'(cplreq_ctx)] <= 1'b0;
      end
      if (walk_end_valid) begin
        walk_ended[CtxAddrW'(walk_end_ctx)] <= 1'b1;
      end
    end
  end

  a_end_before_cpl :
  assert property (@(posedge clk) disable iff (!active) cplreq_valid |-> walk_ended[CtxAddrW'(cplreq_ctx)])
  else $error("completion request of ctx %0d before its walk end", cplreq_ctx);

  a_cpl_behind_lists :
  assert property (@(posedge clk) disable iff (!active)
      cplreq_valid && cplreq_open |-> !list_wait_q)
  else $error("completion request released while a list read waits for AR");

endmodule
