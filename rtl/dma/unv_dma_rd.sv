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
    input logic             clear_next,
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
    input  logic                          seg_more,
    input  logic                          seg_err,
    input  unv_status_t                   seg_status,

    // REQUEST DONE
    output logic                      done_valid,
    input  logic                      done_ready,
    output logic        [  CTX_W-1:0] done_ctx,
    output logic        [CHUNK_W-1:0] done_chunk,
    output unv_status_t               done_status,

    // DATA READ FAILED
    output logic             fail_valid,
    output logic [CTX_W-1:0] fail_ctx,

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
    input  logic [ BUF_DONE_W-1:0] land_done,
    output logic                   land_pi,
    output logic [BUF_WADDR_W-1:0] land_addr,
    output logic [    HDATA_W-1:0] land_data,
    output logic [    HSTRB_W-1:0] land_be,

    output logic busy
);

  localparam int unsigned TagW = (NUM_RTAGS > 1) ? $clog2(NUM_RTAGS) : 1;
  localparam int unsigned SlotW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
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
  logic [NUM_SLOTS-1:0] slot_more;  // a piece of a request that goes on in a later one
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
  logic cur_lead_zero;  // a new read gives up no bytes ahead of its first buffer word
  logic [5:0] cur_lead_neg;  // else 64 less those bytes
  logic cur_active;
  logic [2:0] mrrs_shift;
  logic [XLEN_W-1:0] mrrs_bytes;
  logic [XLEN_W-1:6] mrrs_less;  // the same less 64 bytes, whose low bits are zero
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
  assign mrrs_shift = (max_read_req > 3'd5) ? 3'd5 : max_read_req;

  always_ff @(posedge clk) begin
    mrrs_bytes <= XLEN_W'(13'd128 << mrrs_shift);
    mrrs_less  <= (XLEN_W - 6)'(((13'd128 << mrrs_shift) - 13'd64) >> 6);
  end
  assign to_page_end = XLEN_W'(cur_page_left);

  // OPEN READ: host-contiguous pieces join one read up to the max read request size
  logic acc_valid;
  logic [HADDR_W-1:0] acc_addr;
  logic [12:0] acc_bytes;
  logic [12:0] acc_tail;  // from the read's first beat to its last byte
  logic [12:0] acc_end;  // page offset after the last byte
  // A read is as long on the bus as from its first byte to the end of its last beat, so its
  // budget counts the start's offset in its beat as well. The budget left, and the part of it
  // that ends on a whole buffer word, are kept in registers and stepped with each piece, which
  // keeps the subtractions off the join decision. The buffer offset of that word end does not
  // move while pieces join, since offset and budget change by the same length.
  logic [XLEN_W-1:0] acc_room;
  logic [XLEN_W:0] acc_cut;  // budget to the last whole buffer word, below zero when none
  logic [TagW-1:0] acc_first;
  logic [TagW-1:0] acc_last;
  logic [2:0] acc_count;
  logic contiguous;
  logic can_join;
  logic [XLEN_W-1:0] new_base;

  logic acc_same_page;  // the splitter's segment is in the open read's host page

  assign contiguous = acc_valid && acc_same_page && (13'(cur_haddr[11:0]) == acc_end) &&
      (acc_count != 3'(JoinMax));

  // The max read request size is a power of two of at least 128 bytes and the lead is below
  // 64, so a new read's budget is put together from registers
  assign new_base = cur_lead_zero ? mrrs_bytes : {mrrs_less, cur_lead_neg};

  // PIECE
  logic page_cut;
  logic ends_page;  // the piece runs to the end of the host page
  logic [XLEN_W-1:0] page_after;
  logic [XLEN_W-1:0] left_after;
  logic [11:0] next_offset;
  logic [11:0] next_boff;
  logic [12:0] bytes_after;
  logic [XLEN_W-1:0] room_after;
  logic [XLEN_W:0] cut_after;
  logic [12:0] piece_last;  // from the read's first beat to the piece's last byte

  unv_dma_rd_piece u_piece (
      .cur_left   (cur_left),
      .page_left  (to_page_end),
      .host_offset(cur_haddr[11:0]),
      .buf_offset (cur_boff),
      .mrrs_bytes (mrrs_bytes),
      .new_base   (new_base),
      .contiguous (contiguous),
      .acc_tail   (acc_tail),
      .acc_bytes  (acc_bytes),
      .acc_room   (acc_room),
      .acc_cut    (acc_cut),
      .can_join   (can_join),
      .piece_len  (piece_len),
      .piece_final(piece_final),
      .page_cut   (page_cut),
      .ends_page  (ends_page),
      .page_after (page_after),
      .left_after (left_after),
      .next_offset(next_offset),
      .next_boff  (next_boff),
      .bytes_after(bytes_after),
      .room_after (room_after),
      .cut_after  (cut_after),
      .piece_last (piece_last)
  );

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
  logic cur_more;

  // The lead of a new read is the buffer lane of its first byte, plus a whole word when the
  // host lane lies past it. It is kept negated beside a zero flag. The lanes' difference does
  // not change along a segment, and a piece that does not end the segment ends on a buffer
  // word, or at a page end for a page cut, so the next lead follows from that difference alone.
  logic [4:0] lane_skew;
  logic [5:0] seg_lead;

  assign lane_skew = cur_boff[4:0] - cur_haddr[4:0];
  assign seg_lead  = {seg_haddr[4:0] > seg_boff[4:0], seg_boff[4:0]};

  always_ff @(posedge clk) begin
    if (seg_take) begin
      cur_haddr <= seg_haddr;
      cur_page_left <= 13'd4096 - 13'(seg_haddr[11:0]);
      cur_left <= seg_len;
      cur_boff <= seg_boff;
      cur_lead_zero <= (seg_lead == '0);
      cur_lead_neg <= 6'(-seg_lead);
      cur_pi <= (seg_target == SEG_PI);
      cur_chunk <= seg_chunk;
      cur_last <= seg_last;
      cur_more <= seg_more;
    end else if (issue) begin
      cur_haddr[11:0] <= next_offset;
      cur_page_left <= page_after;
      cur_left <= left_after;
      cur_boff <= next_boff;
      cur_lead_zero <= (lane_skew == '0);
      if (page_cut) begin
        cur_lead_neg <= 6'(-{1'b0, lane_skew});
      end else begin
        cur_lead_neg <= {lane_skew != '0, 5'd0};
      end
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

  logic close_skip;
  logic close_more;
  logic [CHUNK_W-1:0] close_chunk;
  logic quiet_valid;
  logic [SlotW-1:0] quiet_slot;

  assign ring_push = seg_take && !open_request;
  assign close_skip = seg_take && seg_skip && seg_last;
  assign close_now = close_skip || (issue && piece_final && cur_last);
  assign close_more = close_skip ? seg_more : cur_more;
  assign close_chunk = close_skip ? seg_chunk : cur_chunk;
  assign ring_pop = slot_closed[ring_head] && slot_reported[ring_head];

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
        slot_more[ring_tail] <= close_more;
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
      if (quiet_valid) begin
        slot_reported[quiet_slot] <= 1'b1;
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

  // FAILED READS
  // A failed data read of a command is told to unv_xlat at once, so the command's requests
  // that wait on a segment read end without it. The request's report follows only once every
  // tag of it has landed, so the tell always comes before the command can complete. Firmware
  // transfers are left out, since the firmware decides what follows a failed one.
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= tag_done && tag_done_err && (slot_chunk[tag_done_slot] != FW_CHUNK);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_done && tag_done_err) begin
      fail_ctx <= slot_ctx[tag_done_slot];
    end
  end

  // PIECES
  // A request that ran out of descriptors comes in pieces, with other requests between them.
  // Each piece takes a slot of its own, which is freed without a report once its tags have
  // landed, so a later piece that waits on a segment read never holds the ring. The pieces
  // still out and any read error among them are counted by chunk, which one request holds
  // until its report, and the last piece reports only when none is left. The counts take a
  // piece's close and its free a cycle late, from registers, and each slot copies its
  // chunk's flags into registers of its own, so the report path starts at flops. A slot
  // therefore reports no sooner than two cycles after its close, by which time the copies
  // hold every earlier piece of its request.
  localparam int unsigned NumChunks = 1 << CHUNK_W;

  logic [SlotW:0] chunk_pieces[NumChunks];
  logic [NumChunks-1:0] chunk_busy;
  logic [NumChunks-1:0] chunk_err;
  logic close_q;
  logic [CHUNK_W-1:0] close_chunk_q;
  logic quiet_q;
  logic quiet_err_q;
  logic [CHUNK_W-1:0] quiet_chunk_q;
  logic done_take_q;
  logic [CHUNK_W-1:0] done_chunk_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      close_q <= 1'b0;
      quiet_q <= 1'b0;
      done_take_q <= 1'b0;
    end else begin
      close_q <= close_now && close_more;
      quiet_q <= quiet_valid;
      done_take_q <= done_valid && done_ready;
    end
  end

  always_ff @(posedge clk) begin
    close_chunk_q <= close_chunk;
    quiet_chunk_q <= slot_chunk[quiet_slot];
    quiet_err_q   <= slot_read_err[quiet_slot] || slot_xlat_err[quiet_slot];
    done_chunk_q  <= done_chunk;
  end

  logic [NUM_SLOTS-1:0] slot_settled;  // closed two cycles ago or more
  logic [NUM_SLOTS-1:0] slot_wait;  // an earlier piece of the request is still out
  logic [NUM_SLOTS-1:0] slot_piece_err;  // an earlier piece of the request failed
  logic [NUM_SLOTS-1:0] slot_closed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_closed_q <= '0;
      slot_settled <= '0;
      slot_wait <= '0;
      slot_piece_err <= '0;
    end else begin
      slot_closed_q <= slot_closed;
      slot_settled  <= slot_closed & slot_closed_q;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_wait[s] <= chunk_busy[slot_chunk[s]];
        slot_piece_err[s] <= chunk_err[slot_chunk[s]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunk_busy <= '0;
      chunk_err  <= '0;
      for (int c = 0; c < NumChunks; c++) begin
        chunk_pieces[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumChunks; c++) begin
        logic up;
        logic down;
        up   = close_q && (close_chunk_q == CHUNK_W'(c));
        down = quiet_q && (quiet_chunk_q == CHUNK_W'(c));
        chunk_pieces[c] <= chunk_pieces[c] + (SlotW + 1)'(up) - (SlotW + 1)'(down);
        chunk_busy[c]   <= (chunk_pieces[c] + (SlotW + 1)'(up) - (SlotW + 1)'(down)) != '0;
        if (done_take_q && (done_chunk_q == CHUNK_W'(c))) begin
          chunk_err[c] <= 1'b0;
        end else if (down && quiet_err_q) begin
          chunk_err[c] <= 1'b1;
        end
      end
    end
  end

  // A request reports once every tag of it has landed, oldest first, so a slow request holds up
  // only its own report. Slots are reused in ring order once reported.

  // The slots from the head on are marked in a register that moves with the head, so the
  // oldest ready slot is the lowest one marked, or else the lowest one, with no rotation.
  logic [NUM_SLOTS-1:0] head_mask;
  logic [NUM_SLOTS-1:0] slot_ready;
  logic [NUM_SLOTS-1:0] ready_ahead;
  logic [SlotW-1:0] first_ready;
  logic [SlotW-1:0] first_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_mask <= '1;
    end else if (ring_pop) begin
      head_mask <= (ring_head == SlotW'(NUM_SLOTS - 1)) ? '1 : {head_mask[NUM_SLOTS-2:0], 1'b0};
    end
  end

  // Pieces that go on later are freed on their own, lowest slot first, beside the reports
  logic [NUM_SLOTS-1:0] slot_quiet;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic landed;
      landed = slot_closed[s] && !slot_reported[s] && (slot_tags[s] == '0);
      slot_ready[s] = landed && slot_settled[s] && !slot_more[s] && !slot_wait[s];
      slot_quiet[s] = landed && slot_more[s];
    end
  end

  always_comb begin
    quiet_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_quiet[s]) begin
        quiet_slot = SlotW'(s);
      end
    end
  end

  assign quiet_valid = |slot_quiet;
  assign ready_ahead = slot_ready & head_mask;

  always_comb begin
    first_ready = ring_head;
    first_ahead = ring_head;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_ready[s]) begin
        first_ready = SlotW'(s);
      end
      if (ready_ahead[s]) begin
        first_ahead = SlotW'(s);
      end
    end
  end

  assign done_valid = |slot_ready;
  assign done_slot  = (|ready_ahead) ? first_ahead : first_ready;

  assign done_ctx   = slot_ctx[done_slot];
  assign done_chunk = slot_chunk[done_slot];
  always_comb begin
    done_status = STATUS_OK;
    if (slot_xlat_err[done_slot]) begin
      done_status = slot_status[done_slot];
    end else if (slot_read_err[done_slot] || slot_piece_err[done_slot]) begin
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
  assign ar_in = '{tag: acc_last, addr: acc_addr, len: 8'(acc_tail >> 5)};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_valid <= 1'b0;
    end else if (issue) begin
      acc_valid <= 1'b1;
    end else if (flush_idle) begin
      acc_valid <= 1'b0;
    end
  end

  // A joined piece starts where the open read ends, so the read's end is the splitter's next
  // offset, with the page end as its top bit
  always_ff @(posedge clk) begin
    if (issue) begin
      acc_bytes <= bytes_after;
      acc_tail  <= piece_last;
      acc_end   <= {ends_page, next_offset};
      acc_room  <= room_after;
      acc_cut   <= cut_after;
      acc_last  <= tag_next;
      if (can_join) begin
        acc_count <= acc_count + 3'd1;
      end else begin
        acc_addr  <= cur_haddr;
        acc_first <= tag_next;
        acc_count <= 3'd1;
      end
    end else if (seg_take) begin
      acc_cut <= (XLEN_W + 1)'(acc_room) - (XLEN_W + 1)'(5'(seg_boff[4:0] + acc_room[4:0]));
    end
  end

  // The page compare is made when a segment is taken, since the splitter's page stays put
  // along a segment and a new read starts in it
  always_ff @(posedge clk) begin
    if (issue && !can_join) begin
      acc_same_page <= 1'b1;
    end else if (seg_take) begin
      acc_same_page <= (seg_haddr[HADDR_W-1:12] == acc_addr[HADDR_W-1:12]);
    end
  end

  // PIECES OF A READ
  logic [12:0] span_base;

  assign span_base = can_join ? acc_tail + 13'd1 : 13'(cur_haddr[4:0]);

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

  // READ DATA ROUTING
  // SLVERR and DECERR both fail the read
  logic r_take;
  logic r_data;
  logic beat_ready;
  logic data_busy;
  logic unused_rresp;

  assign unused_rresp = rresp[0];
  assign rready = beat_ready;
  assign r_take = rvalid && rready;
  assign r_data = (rid[HID_W-1] == 1'b0);

  unv_dma_rd_data #(
      .NUM_RTAGS(NUM_RTAGS),
      .TAG_W    (TagW),
      .SLOT_W   (SlotW)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .clear_next(clear_next),
      .tag_next  (tag_next),
      .issue     (issue),
      .can_join  (can_join),
      .acc_last  (acc_last),
      .first_beat(8'(span_base >> 5)),
      .last_beat (8'(piece_last >> 5)),
      .cur_pi    (cur_pi),
      .cur_chunk (cur_chunk),
      .cur_boff  (cur_boff),
      .cur_hlane (cur_haddr[4:0]),
      .piece_len (piece_len),
      .ring_tail (ring_tail),
      .ar_push   (ar_push),
      .acc_first (acc_first),
      .beat_valid(r_take && r_data),
      .beat_ready(beat_ready),
      .beat_tag  (TagW'(rid)),
      .beat_data (rdata),
      .beat_err  (rresp[1]),
      .land_valid(land_valid),
      .land_ready(land_ready),
      .land_done (land_done),
      .land_pi   (land_pi),
      .land_addr (land_addr),
      .land_data (land_data),
      .land_be   (land_be),
      .done_valid(tag_done),
      .done_tag  (tag_done_id),
      .done_slot (tag_done_slot),
      .done_err  (tag_done_err),
      .busy      (data_busy)
  );

  // AR CHANNEL: fetch, then list, then data
  unv_dma_ar u_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .clear_next(clear_next),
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
  assign busy = (reads_out != '0) || arvalid || data_busy;

endmodule
