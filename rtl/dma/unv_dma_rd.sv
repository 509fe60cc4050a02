// Host read side: data tags, the AR channel shared with fetch and list reads, and read data routing.
module unv_dma_rd
  import unv_pkg::*;
#(
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned NUM_SLOTS = 16    // requests in flight, a power of two
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             hold_new,     // quiesce or bus mastering off
    input logic [MPS_W-1:0] max_read_req,

    // SEGMENTS, HOST TO CONTROLLER
    input  logic                          seg_valid,
    output logic                          seg_ready,
    input  logic            [  CTX_W-1:0] seg_ctx,
    input  logic            [HADDR_W-1:0] seg_haddr,
    input  logic            [ XLEN_W-1:0] seg_len,
    input  unv_seg_target_e               seg_target,
    input  logic            [CHUNK_W-1:0] seg_chunk,
    input  logic            [       11:0] seg_boff,
    input  logic                          seg_last,
    input  logic                          seg_err,
    input  unv_status_t                   seg_status,

    // REQUEST DONE
    output logic                      done_valid,
    input  logic                      done_ready,
    output logic        [  CTX_W-1:0] done_ctx,
    output logic        [CHUNK_W-1:0] done_chunk,
    output unv_status_t               done_status,

    // CLIENT READS
    unv_rd_if.dma fetch_rd,
    unv_rd_if.dma list_rd,

    // AXI READ CHANNELS
    output logic [  HID_W-1:0] arid,
    output logic [HADDR_W-1:0] araddr,
    output logic [        7:0] arlen,
    output logic               arvalid,
    input  logic               arready,
    input  logic [  HID_W-1:0] rid,
    input  logic [HDATA_W-1:0] rdata,
    input  logic [        1:0] rresp,
    input  logic               rlast,
    input  logic               rvalid,
    output logic               rready,

    // BUFFER WRITES
    output logic                   land_valid,
    input  logic                   land_ready,
    output logic                   land_pi,
    output logic [BUF_WADDR_W-1:0] land_addr,
    output logic [    HDATA_W-1:0] land_data,
    output logic [    HSTRB_W-1:0] land_be,

    output logic busy
);

  localparam int unsigned TagW = (NUM_RTAGS > 1) ? $clog2(NUM_RTAGS) : 1;
  localparam int unsigned SlotW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned LandDepth = 8;
  localparam int unsigned JoinMax = 4;  // pieces in one read

  // REQUEST RING
  logic [SlotW-1:0] ring_head;
  logic [SlotW-1:0] ring_tail;
  logic [SlotW:0] ring_count;
  logic [7:0] slot_tags[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_closed;
  logic [NUM_SLOTS-1:0] slot_reported;
  logic [SlotW-1:0] done_slot;  // slot of the report offered
  logic [NUM_SLOTS-1:0] slot_read_err;
  logic [NUM_SLOTS-1:0] slot_xlat_err;
  unv_status_t slot_status[NUM_SLOTS];
  logic [CTX_W-1:0] slot_ctx[NUM_SLOTS];
  logic [CHUNK_W-1:0] slot_chunk[NUM_SLOTS];
  logic open_request;  // the tail slot holds the request now being split

  logic ring_full;
  assign ring_full = (ring_count == (SlotW + 1)'(NUM_SLOTS));

  // SEGMENT SPLITTER
  logic [HADDR_W-1:0] cur_haddr;
  logic [12:0] cur_page_left;  // bytes to the end of the host page, kept beside the address
  logic [XLEN_W-1:0] cur_left;
  logic [11:0] cur_boff;
  logic cur_active;
  logic [XLEN_W-1:0] mrrs_bytes;
  logic [XLEN_W-1:0] piece_len;
  logic [XLEN_W-1:0] to_page_end;
  logic seg_take;
  logic seg_start;
  logic issue;
  logic piece_final;
  logic tag_available;
  logic [TagW-1:0] tag_next;
  logic ar_fifo_full;

  // The endpoint sizes change only while the bus is idle, so they are taken a cycle late
  always_ff @(posedge clk) begin
    mrrs_bytes <= XLEN_W'(13'd128 << ((max_read_req > 3'd5) ? 3'd5 : max_read_req));
  end
  assign to_page_end = XLEN_W'(cur_page_left);

  // OPEN READ: host-contiguous pieces join one read up to the max read request size
  logic acc_valid;
  logic [HADDR_W-1:0] acc_addr;
  logic [12:0] acc_bytes;
  logic [12:0] acc_end;  // page offset after the last byte
  // A read is as long on the bus as from its first byte to the end of its last beat, so its
  // budget counts the start's offset in its beat as well. The budget left, and the part of it
  // that ends on a whole buffer word, are kept in registers and stepped with each piece, which
  // keeps the subtractions off the join decision. The buffer offset of that word end does not
  // move while pieces join, since offset and budget change by the same length.
  logic [XLEN_W-1:0] acc_room;
  logic [XLEN_W:0] acc_cut;  // budget to the last whole buffer word, below zero when none
  logic cut_ok;
  logic [TagW-1:0] acc_first;
  logic [TagW-1:0] acc_last;
  logic [2:0] acc_count;
  logic contiguous;
  logic [XLEN_W-1:0] join_len;
  logic can_join;
  logic [XLEN_W-1:0] new_len;

  assign contiguous = acc_valid && (cur_haddr[HADDR_W-1:12] == acc_addr[HADDR_W-1:12]) &&
      (13'(cur_haddr[11:0]) == acc_end) && (acc_count != 3'(JoinMax));

  // Every cut falls on a buffer word, so pieces never share a word
  assign cut_ok = !acc_cut[XLEN_W] && (acc_cut != '0);

  always_comb begin
    if (cur_left <= acc_room) begin
      join_len = cur_left;
    end else if (cut_ok) begin
      join_len = acc_cut[XLEN_W-1:0];
    end else begin
      join_len = '0;
    end
    if (to_page_end < join_len) begin
      join_len = to_page_end;
    end
    new_len = mrrs_bytes - XLEN_W'(cur_boff[4:0]);
    if (cur_haddr[4:0] > cur_boff[4:0]) begin
      new_len = new_len - XLEN_W'(13'd32);
    end
    if (to_page_end < new_len) begin
      new_len = to_page_end;
    end
    if (cur_left < new_len) begin
      new_len = cur_left;
    end
  end

  assign can_join = contiguous && (join_len != '0) &&
      (mrrs_bytes > XLEN_W'(acc_bytes) + XLEN_W'(acc_addr[4:0]));
  assign piece_len = can_join ? join_len : new_len;

  assign piece_final = (piece_len == cur_left);
  assign issue = cur_active && tag_available && !ar_fifo_full && !clear;

  // A segment is taken when the splitter is free. Failed, empty and discarded segments read
  // nothing, since a bit bucket only applies to controller-to-host data.
  logic seg_skip;
  assign seg_skip  = seg_err || (seg_len == '0) || (seg_target == SEG_DISCARD);

  assign seg_start = seg_valid && !cur_active && !clear && (open_request || !ring_full);
  assign seg_ready = seg_start;
  assign seg_take  = seg_start;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_active <= 1'b0;
    end else if (seg_take) begin
      cur_active <= !seg_skip;
    end else if (issue && piece_final) begin
      cur_active <= 1'b0;
    end
  end

  logic cur_pi;
  logic [CHUNK_W-1:0] cur_chunk;
  logic cur_last;

  always_ff @(posedge clk) begin
    if (seg_take) begin
      cur_haddr <= seg_haddr;
      cur_page_left <= 13'd4096 - 13'(seg_haddr[11:0]);
      cur_left <= seg_len;
      cur_boff <= seg_boff;
      cur_pi <= (seg_target == SEG_PI);
      cur_chunk <= seg_chunk;
      cur_last <= seg_last;
    end else if (issue) begin
      cur_haddr[11:0] <= cur_haddr[11:0] + piece_len[11:0];
      cur_page_left <= cur_page_left - 13'(piece_len);
      cur_left <= cur_left - piece_len;
      cur_boff <= cur_boff + piece_len[11:0];
    end
  end

  // TAG POOL: fresh tags first, then returned ones
  logic [TagW:0] fresh_count;
  logic free_empty;
  logic [TagW-1:0] free_tag;
  logic tag_done;
  logic [TagW-1:0] tag_done_id;
  logic [SlotW-1:0] tag_done_slot;
  logic tag_done_err;
  logic unused_free_full;

  assign tag_available = (fresh_count != (TagW + 1)'(NUM_RTAGS)) || !free_empty;
  assign tag_next = (fresh_count != (TagW + 1)'(NUM_RTAGS)) ? TagW'(fresh_count) : free_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh_count <= '0;
    end else if (issue && (fresh_count != (TagW + 1)'(NUM_RTAGS))) begin
      fresh_count <= fresh_count + 1'b1;
    end
  end

  unv_fifo #(
      .WIDTH(TagW),
      .DEPTH(NUM_RTAGS)
  ) u_free_tags (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(tag_done),
      .push_data(tag_done_id),
      .pop(issue && (fresh_count == (TagW + 1)'(NUM_RTAGS))),
      .head(free_tag),
      .empty(free_empty),
      .full(unused_free_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // RING BOOKKEEPING
  logic ring_pop;
  logic ring_push;
  logic close_now;

  assign ring_push = seg_take && !open_request;
  assign close_now = (seg_take && seg_skip && seg_last) || (issue && piece_final && cur_last);
  assign ring_pop  = slot_closed[ring_head] && slot_reported[ring_head];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ring_head <= '0;
      ring_tail <= '0;
      ring_count <= '0;
      open_request <= 1'b0;
      slot_closed <= '0;
      slot_reported <= '0;
      slot_read_err <= '0;
      slot_xlat_err <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_tags[s] <= '0;
      end
    end else begin
      if (ring_push) begin
        slot_closed[ring_tail] <= 1'b0;
        slot_read_err[ring_tail] <= 1'b0;
        slot_xlat_err[ring_tail] <= seg_err;
        open_request <= 1'b1;
      end else if (seg_take && seg_err) begin
        slot_xlat_err[ring_tail] <= 1'b1;
      end
      if (close_now) begin
        slot_closed[ring_tail] <= 1'b1;
        ring_tail <= ring_tail + 1'b1;
        open_request <= 1'b0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_tags[s] <= slot_tags[s] + 8'((issue && ring_tail == SlotW'(s))) -
            8'((tag_done && tag_done_slot == SlotW'(s)));
      end
      if (tag_done && tag_done_err) begin
        slot_read_err[tag_done_slot] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        slot_reported[done_slot] <= 1'b1;
      end
      if (ring_pop) begin
        slot_closed[ring_head] <= 1'b0;
        slot_reported[ring_head] <= 1'b0;
        ring_head <= ring_head + 1'b1;
      end
      ring_count <= ring_count + (SlotW + 1)'(ring_push) - (SlotW + 1)'(ring_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take) begin
      if (!open_request || seg_err) begin
        slot_status[ring_tail] <= seg_status;
      end
      slot_ctx[ring_tail]   <= seg_ctx;
      slot_chunk[ring_tail] <= seg_chunk;
    end
  end

  // A request reports once every tag of it has landed, oldest first, so a slow request holds up
  // only its own report. Slots are reused in ring order once reported.

  always_comb begin
    logic [SlotW-1:0] slot;
    done_valid = 1'b0;
    done_slot  = ring_head;
    for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
      slot = ring_head + SlotW'(k);
      if (slot_closed[slot] && !slot_reported[slot] && slot_tags[slot] == '0) begin
        done_valid = 1'b1;
        done_slot  = slot;
      end
    end
  end

  assign done_ctx   = slot_ctx[done_slot];
  assign done_chunk = slot_chunk[done_slot];
  always_comb begin
    done_status = STATUS_OK;
    if (slot_xlat_err[done_slot]) begin
      done_status = slot_status[done_slot];
    end else if (slot_read_err[done_slot]) begin
      done_status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
    end
  end

  // DATA READ REQUESTS
  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic [HADDR_W-1:0] addr;
    logic [7:0]         len;   // beats minus one
  } ar_entry_t;

  ar_entry_t ar_in;
  ar_entry_t ar_head;
  logic ar_fifo_empty;
  logic ar_data_pop;
  logic ar_push;
  logic flush_idle;
  logic flush_switch;

  // The read ID is the tag of the last piece, which is freed only once the read has ended.
  // An open read stays open while the splitter waits for a tag, since its next piece may join
  // it. This cannot hold the pool, because an open read has at most JoinMax tags and every
  // other tag belongs to a read already on the bus.
  assign flush_switch = issue && !can_join && acc_valid;
  assign flush_idle = acc_valid && !cur_active && !seg_take && !ar_fifo_full && !clear;
  assign ar_push = flush_switch || flush_idle;
  assign ar_in = '{
          tag: acc_last,
          addr: acc_addr,
          len: 8'((13'(acc_addr[4:0]) + acc_bytes - 13'd1) >> 5)
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_valid <= 1'b0;
    end else if (issue) begin
      acc_valid <= 1'b1;
    end else if (flush_idle) begin
      acc_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      if (can_join) begin
        acc_bytes <= acc_bytes + 13'(piece_len);
        acc_end   <= acc_end + 13'(piece_len);
        acc_room  <= acc_room - piece_len;
        acc_cut   <= acc_cut - (XLEN_W + 1)'(piece_len);
        acc_last  <= tag_next;
        acc_count <= acc_count + 3'd1;
      end else begin
        acc_addr <= cur_haddr;
        acc_bytes <= 13'(piece_len);
        acc_end <= 13'(cur_haddr[11:0]) + 13'(piece_len);
        acc_room <= mrrs_bytes - piece_len - XLEN_W'(cur_haddr[4:0]);
        acc_cut   <= (XLEN_W + 1)'(mrrs_bytes - piece_len - XLEN_W'(cur_haddr[4:0])) -
            (XLEN_W + 1)'(5'(cur_boff[4:0] - cur_haddr[4:0]));
        acc_first <= tag_next;
        acc_last <= tag_next;
        acc_count <= 3'd1;
      end
    end else if (seg_take) begin
      acc_cut <= (XLEN_W + 1)'(acc_room) - (XLEN_W + 1)'(5'(seg_boff[4:0] + acc_room[4:0]));
    end
  end

  // PIECES OF A READ: links and beat spans by tag
  logic [TagW-1:0] link_next[NUM_RTAGS];
  logic [NUM_RTAGS-1:0] link_valid;
  logic [7:0] span_start[NUM_RTAGS];
  logic [7:0] span_end[NUM_RTAGS];
  logic [TagW-1:0] read_piece[NUM_RTAGS];  // by read ID: the piece now landing
  logic [7:0] read_beat[NUM_RTAGS];
  logic [12:0] span_base;

  assign span_base = can_join ? 13'(acc_addr[4:0]) + acc_bytes : 13'(cur_haddr[4:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      link_valid <= '0;
    end else if (issue) begin
      link_valid[tag_next] <= 1'b0;
      if (can_join) begin
        link_valid[acc_last] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      span_start[tag_next] <= 8'(span_base >> 5);
      span_end[tag_next]   <= 8'((span_base + 13'(piece_len) - 13'd1) >> 5);
      if (can_join) begin
        link_next[acc_last] <= tag_next;
      end
    end
  end

  unv_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(4)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(ar_push),
      .push_data(ar_in),
      .pop(ar_data_pop),
      .head(ar_head),
      .empty(ar_fifo_empty),
      .full(ar_fifo_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // LANDING
  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic [HDATA_W-1:0] data;
    logic               err;
  } beat_t;

  logic r_take;
  logic r_data;
  logic land_fifo_full;
  logic land_fifo_empty;
  logic land_fifo_valid;
  logic land_fifo_pop;
  beat_t land_in;
  beat_t land_head;
  logic [TagW-1:0] land_head_tag;
  logic [HDATA_W-1:0] land_head_data;
  logic land_head_err;
  logic land_busy;

  // Each piece of a read sees exactly the beats it overlaps; a beat shared by pieces is
  // handed to them one after the other
  logic land_take;
  logic [TagW-1:0] piece_now;
  logic [7:0] beat_now;
  logic piece_ends;
  logic next_same_beat;

  assign piece_now = read_piece[land_head_tag];
  assign beat_now = read_beat[land_head_tag];
  assign piece_ends = (span_end[piece_now] == beat_now);
  assign next_same_beat = piece_ends && link_valid[piece_now] &&
      (span_start[link_next[piece_now]] == beat_now);
  assign land_fifo_pop = land_fifo_valid && land_take && !next_same_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int t = 0; t < NUM_RTAGS; t++) begin
        read_beat[t] <= '0;
      end
    end else begin
      if (ar_push) begin
        read_beat[acc_last] <= '0;
      end
      if (land_fifo_valid && land_take && !next_same_beat) begin
        read_beat[land_head_tag] <= (piece_ends && !link_valid[piece_now]) ? 8'd0 : beat_now + 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_push) begin
      read_piece[acc_last] <= acc_first;
    end
    if (land_fifo_valid && land_take && piece_ends && link_valid[piece_now]) begin
      read_piece[land_head_tag] <= link_next[piece_now];
    end
  end

  unv_dma_land #(
      .NUM_RTAGS(NUM_RTAGS),
      .SLOT_W   (SlotW)
  ) u_land (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .desc_we   (issue),
      .desc_tag  (tag_next),
      .desc_pi   (cur_pi),
      .desc_chunk(cur_chunk),
      .desc_boff (cur_boff),
      .desc_hlane(cur_haddr[4:0]),
      .desc_len  (piece_len),
      .desc_slot (ring_tail),
      .in_valid  (land_fifo_valid),
      .in_ready  (land_take),
      .in_tag    (piece_now),
      .in_data   (land_head_data),
      .in_err    (land_head_err),
      .land_valid(land_valid),
      .land_ready(land_ready),
      .land_pi   (land_pi),
      .land_addr (land_addr),
      .land_data (land_data),
      .land_be   (land_be),
      .done_valid(tag_done),
      .done_tag  (tag_done_id),
      .done_slot (tag_done_slot),
      .done_err  (tag_done_err),
      .busy      (land_busy)
  );

  // AR CHANNEL: fetch, then list, then data
  unv_dma_ar u_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .hold_new  (hold_new),
      .fetch_rd  (fetch_rd),
      .list_rd   (list_rd),
      .data_valid(!ar_fifo_empty),
      .data_tag  (HID_W'(ar_head.tag)),
      .data_addr (ar_head.addr),
      .data_len  (ar_head.len),
      .data_pop  (ar_data_pop),
      .arid      (arid),
      .araddr    (araddr),
      .arlen     (arlen),
      .arvalid   (arvalid),
      .arready   (arready),
      .r_take    (r_take),
      .rid       (rid),
      .rdata     (rdata),
      .rerr      (rresp[1]),
      .rlast     (rlast)
  );

  // READ DATA ROUTING
  // SLVERR and DECERR both fail the read
  logic unused_rresp;
  assign unused_rresp = rresp[0];
  assign rready = !land_fifo_full;
  assign r_take = rvalid && rready;
  assign r_data = (rid[HID_W-1] == 1'b0);
  assign land_in = '{tag: TagW'(rid), data: rdata, err: rresp[1]};
  assign land_fifo_valid = !land_fifo_empty;
  assign land_head_tag = land_head.tag;
  assign land_head_data = land_head.data;
  assign land_head_err = land_head.err;

  unv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(LandDepth)
  ) u_land_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(r_take && r_data),
      .push_data(land_in),
      .pop(land_fifo_pop),
      .head(land_head),
      .empty(land_fifo_empty),
      .full(land_fifo_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // OUTSTANDING READS
  logic [8:0] reads_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + 9'(arvalid && arready) - 9'(r_take && rlast);
    end
  end

  // Only reads whose address has been offered, and their data still landing, count for the
  // reset drain: requests still queued or held for a client are never started while new
  // requests are held, and the clear drops them.
  assign busy = (reads_out != '0) || arvalid || !land_fifo_empty || land_busy;

endmodule
