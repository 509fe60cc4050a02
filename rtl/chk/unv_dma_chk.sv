// AXI, buffer port and ordering rules of the host DMA.
module unv_dma_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned NUM_SLOTS = 16,  // read requests in flight
    localparam int unsigned SlotW = $clog2(NUM_SLOTS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   hold_new,
    input logic                   dma_busy,
    input logic [      HID_W-1:0] arid,
    input logic [    HADDR_W-1:0] araddr,
    input logic [            7:0] arlen,
    input logic                   arvalid,
    input logic                   arready,
    input logic [      HID_W-1:0] rid,
    input logic                   rlast,
    input logic                   rvalid,
    input logic                   rready,
    input logic [      MPS_W-1:0] max_payload,
    input logic [    HADDR_W-1:0] awaddr,
    input logic [            7:0] awlen,
    input logic                   awvalid,
    input logic                   awready,
    input logic [    HDATA_W-1:0] wdata,
    input logic [    HSTRB_W-1:0] wstrb,
    input logic                   wlast,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   bvalid,
    input logic                   bready,
    input logic                   land_valid,
    input logic                   land_ready,
    input logic                   land_pi,
    input logic [BUF_WADDR_W-1:0] land_addr,
    input logic [    HSTRB_W-1:0] land_be,
    input logic                   src_req_valid,
    input logic                   src_req_ready,
    input logic [BUF_WADDR_W-1:0] src_req_addr,
    input logic                   src_rsp_valid,
    input logic                   seg_valid,
    input logic                   seg_ready,
    input logic                   seg_err,
    input logic [    HADDR_W-1:0] seg_haddr,
    input logic [     XLEN_W-1:0] seg_len,
    input logic                   seg_h2c,
    input logic [            5:0] rd_seg_count,
    input logic [            5:0] wr_seg_count,

    // Client ports closed by the clear
    input logic fetch_ready,
    input logic list_ready,
    input logic fetch_rsp_valid,
    input logic list_rsp_valid,
    input logic irq_ready,
    input logic xdone_valid,
    input logic fail_valid,

    // Read units
    input logic                   piece_valid,
    input logic [BLK_IN_UNIT_W:0] piece_count,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic                   rel_drop,
    input logic [    HADDR_W-1:0] rel_haddr,
    input logic [     XLEN_W-1:0] rel_len,
    input logic                   rel_last,
    input logic                   rel_more,
    input logic                   cqe_valid,
    input logic                   cqe_ready,
    input logic                   cur_pieces,
    input logic                   issued_valid,
    input logic                   fetch_held,
    input logic                   fetch_open,
    input logic                   list_held,      // a list read taken and not yet on AR
    input logic [      SlotW-1:0] ring_head,
    input logic [  NUM_SLOTS-1:0] head_mask,
    input logic                   rd_active,
    input logic [     XLEN_W-1:0] rd_new_base,
    input logic [     XLEN_W-1:0] rd_mrrs,
    input logic [            4:0] rd_host_lane,
    input logic [            4:0] rd_buf_lane,
    input logic                   wr_active,
    input logic [            6:0] wr_start_beat,
    input logic [            7:0] wr_mps_beats,
    input logic [            7:0] wr_new_limit,
    input logic                   rd_acc_valid,
    input logic [            4:0] rd_acc_lane,
    input logic [           12:0] rd_acc_bytes,
    input logic [           12:0] rd_acc_tail,
    input logic                   rd_same_page,
    input logic [   HADDR_W-1:12] rd_cur_page,
    input logic [   HADDR_W-1:12] rd_acc_page
);

  logic active;
  assign active = rst_n && !clear;

  // THE CLEAR AT THE PORTS
  // The clear is the unit's own flop. Every ready and valid is low in its cycles, and the
  // readies that need no room are high again in the first cycle after it.
  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !(seg_ready || rready ||
      bready || fetch_ready || list_ready || cqe_ready || irq_ready || land_valid ||
      src_req_valid || fetch_rsp_valid || list_rsp_valid || xdone_valid || issued_valid ||
      fail_valid))
  else $error("a ready or valid is high during the clear");

  a_clear_reopen :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && $past(
      clear
  ) |-> seg_ready && rready && fetch_ready && list_ready && cqe_ready && irq_ready)
  else $error("a ready is low in the first cycle after the clear");

  // SEGMENT PORT SHARED READY
  // The one ready covers both queues, so a full queue also holds segments of the other
  // direction. The cycles lost that way are counted and printed at the end.
  int unsigned seg_held_by_other;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_held_by_other <= 0;
    end else if (!clear && seg_valid && !seg_ready &&
                 ((seg_h2c ? rd_seg_count : wr_seg_count) < 6'd32)) begin
      seg_held_by_other <= seg_held_by_other + 1;
    end
  end

  final begin
    $display("dma_chk: segment port held %0d cycles by the other direction's full queue",
             seg_held_by_other);
  end

  // AXI HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else $error("AR changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen}
  ))
  else $error("AW changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed before it was taken");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (13'(araddr[11:5]) + 13'(arlen)) < 13'd128)
  else $error("AR %h of %0d beats crosses 4 KiB", araddr, arlen + 1);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> (13'(awaddr[11:5]) + 13'(awlen)) < 13'd128)
  else $error("AW %h of %0d beats crosses 4 KiB", awaddr, awlen + 1);

  // A write runs from its first byte to the end of its last beat
  a_aw_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> ((14'(awlen) + 14'd1) * 14'd32 - 14'(awaddr[4:0])) <=
      (14'd128 << ((max_payload > 3'd5) ? 3'd5 : max_payload)))
  else $error("AW %h of %0d beats is longer than the max payload size", awaddr, awlen + 1);

  // No new address while quiesced or with bus mastering off
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_new && (!arvalid || arready) |=> !arvalid)
  else $error("AR issued while held");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_new && (!awvalid || awready) |=> !awvalid)
  else $error("AW issued while held");

  // READ IDS
  logic [255:0] id_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open <= '0;
    end else begin
      if (rvalid && rready && rlast) begin
        id_open[rid] <= 1'b0;
      end
      if (arvalid && arready) begin
        id_open[arid] <= 1'b1;
      end
    end
  end

  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (int'(arid) < NUM_RTAGS) ||
      (arid[HID_W-1:FTAG_W] == ARID_FETCH_BASE[HID_W-1:FTAG_W]) ||
      (arid[HID_W-1:LTAG_W] == ARID_LIST_BASE[HID_W-1:LTAG_W]))
  else $error("ARID %h outside every range", arid);

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> !id_open[arid])
  else $error("ARID %h reused while outstanding", arid);

  // WRITE BURSTS: W never runs ahead of AW, WLAST closes each burst
  logic [8:0] aw_bursts[$];
  logic [8:0] w_beats;
  int unsigned aw_count;
  int unsigned w_bursts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_bursts.delete();
      w_beats  <= '0;
      aw_count <= 0;
      w_bursts <= 0;
    end else begin
      if (awvalid && awready) begin
        aw_bursts.push_back(9'(awlen) + 9'd1);
        aw_count <= aw_count + 1;
      end
      if (wvalid && wready) begin
        if (aw_bursts.size() == 0) begin
          $error("W beat with no AW sent");
        end else begin
          if (wlast != (w_beats + 9'd1 == aw_bursts[0])) begin
            $error("WLAST misplaced in a burst of %0d beats", aw_bursts[0]);
          end
          if (wlast) begin
            void'(aw_bursts.pop_front());
            w_beats  <= '0;
            w_bursts <= w_bursts + 1;
          end else begin
            w_beats <= w_beats + 9'd1;
          end
        end
      end
    end
  end

  // Every B answers a write whose address has left
  int unsigned b_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_count <= 0;
    end else if (bvalid && bready) begin
      b_count <= b_count + 1;
    end
  end

  a_b_open :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> aw_count > b_count)
  else $error("write response with no write outstanding");

  // BUFFER PORTS
  a_land_hold :
  assert property (@(posedge clk) disable iff (!active)
      land_valid && !land_ready |=> land_valid && $stable(
      {land_pi, land_addr, land_be}
  ))
  else $error("buffer write changed before it was taken");

  a_land_bytes :
  assert property (@(posedge clk) disable iff (!active) land_valid |-> land_be != '0)
  else $error("buffer write with no byte enabled");

  a_src_hold :
  assert property (@(posedge clk) disable iff (!active)
      src_req_valid && !src_req_ready |=> src_req_valid && $stable(
      src_req_addr
  ))
  else $error("buffer read changed before it was taken");

  int src_open;

  always_ff @(posedge clk) begin
    if (!active) begin
      src_open <= 0;
    end else begin
      src_open <= src_open + int'(src_req_valid && src_req_ready) - int'(src_rsp_valid);
    end
  end

  a_src_rsp :
  assert property (@(posedge clk) disable iff (!active) src_rsp_valid |-> src_open > 0)
  else $error("buffer read data with no read open");

  // SEGMENTS AND DRAIN
  a_seg_page :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && seg_ready && !seg_err |-> (13'(seg_haddr[11:0]) + 13'(seg_len)) <= 13'd4096)
  else $error("segment %h of %0d bytes crosses a host page", seg_haddr, seg_len);

  // READ UNITS
  a_land_count :
  assert property (@(posedge clk) disable iff (!active)
      piece_valid |-> piece_count != '0 && piece_count <= (BLK_IN_UNIT_W + 1)'(8))
  else $error("landing strobe with %0d pieces landed", piece_count);

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!active)
      rel_valid && !rel_ready && !rel_drop |=> rel_valid)
  else $error("released part withdrawn before the splitter took it");

  a_rel_part :
  assert property (@(posedge clk) disable iff (!active)
      rel_valid && !rel_drop |-> (13'(rel_haddr[11:0]) + 13'(rel_len)) <= 13'd4096)
  else $error("released part %h of %0d bytes crosses a host page", rel_haddr, rel_len);

  // A read's CQE may only enter the ordered queue behind every piece of its data
  a_cqe_behind_pieces :
  assert property (@(posedge clk) disable iff (!active) cqe_valid && cqe_ready |-> !cur_pieces)
  else $error("CQE taken while the splitter holds data pieces");

  a_issued_on_last :
  assert property (@(posedge clk) disable iff (!active)
      rel_valid && rel_ready && rel_last |=> issued_valid == !$past(
      rel_more
  ))
  else $error("read unit's last segment taken without its issue report, or a piece with one");

  // REGISTER COPIES
  // unv_xlat counts a list read as on AR once the port is ready again
  a_list_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |-> list_ready == !list_held)
  else $error("list port ready while a taken read is not on AR");

  a_fetch_open_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |-> fetch_open == !fetch_held)
  else $error("fetch ready copy differs from the held flag");

  a_head_mask :
  assert property (@(posedge clk) disable iff (!rst_n) head_mask == ~((NUM_SLOTS'(1) << ring_head) - NUM_SLOTS'(1)))
  else $error("report search mask %h does not start at ring head %0d", head_mask, ring_head);

  // The read splitter steps a new read's budget from the lanes' difference alone
  a_new_base :
  assert property (@(posedge clk) disable iff (!active) rd_active |-> rd_new_base ==
      rd_mrrs - XLEN_W'({rd_host_lane > rd_buf_lane, rd_buf_lane}))
  else $error("read splitter's new-read budget %0d does not match its lanes", rd_new_base);

  a_acc_tail :
  assert property (@(posedge clk) disable iff (!active) rd_acc_valid |-> rd_acc_tail ==
      13'(rd_acc_lane) + rd_acc_bytes - 13'd1)
  else $error("open read's last byte %0d does not match its start and length", rd_acc_tail);

  a_same_page :
  assert property (@(posedge clk) disable iff (!active) rd_active && rd_acc_valid |->
      rd_same_page == (rd_cur_page == rd_acc_page))
  else $error("read splitter's page flag does not match the open read");

  // The write splitter steps a new burst's room with the address
  a_new_limit :
  assert property (@(posedge clk) disable iff (!active) wr_active |-> wr_new_limit == (
      (8'(wr_start_beat) + wr_mps_beats > 8'd128) ? 8'd128 : 8'(wr_start_beat) + wr_mps_beats))
  else $error("write splitter's new-burst limit %0d does not match its address", wr_new_limit);

  a_idle_means_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !dma_busy && !$past(
      arvalid
  ) |-> id_open == '0)
  else $error("dma_busy low with reads outstanding");

endmodule
