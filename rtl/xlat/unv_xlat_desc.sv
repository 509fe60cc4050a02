// SGL descriptor walker: segment reads ahead of use and a queue of decoded descriptors.
module unv_xlat_desc
  import unv_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter bit META = 1'b0,  // the metadata SGL, whose end is its own status
    parameter int unsigned CHAIN_MAX = 16,  // segment descriptors in a row without data
    localparam int unsigned CountW = 28,  // descriptors of a segment
    localparam int unsigned SlotW = HADDR_W - 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // START
    input logic                     hold,              // no read may start now
    input logic                     halt,              // no read starts until the next start
    input logic                     start,
    input logic       [        1:0] start_mode,
    input unv_dir_e                 start_dir,
    input logic       [      127:0] start_desc,        // SGL1, inline start
    input logic       [  SlotW-1:0] start_slot,        // first descriptor, fetch and reload
    input logic       [ CountW-1:0] start_left,        // descriptors from start_slot on
    input logic                     start_in_last,
    input logic                     start_bad,         // segment address not qword aligned
    input logic                     start_head_valid,  // reload: the head descriptor as saved
    input unv_xdesc_e               start_head_kind,
    input logic       [HADDR_W-1:0] start_head_addr,
    input logic       [       31:0] start_head_len,
    input logic       [       31:0] start_pos,         // stream position of the head

    // HEAD DESCRIPTOR
    output logic                     head_valid,
    output logic                     head_more,   // a descriptor waits behind the head
    output unv_xdesc_e               head_kind,
    output logic       [HADDR_W-1:0] head_addr,
    output logic       [       31:0] head_len,
    input  logic                     pop,
    input  logic                     wb,          // the head was partly used
    input  logic       [HADDR_W-1:0] wb_addr,
    input  logic       [       31:0] wb_len,

    // SKIP TO A STREAM POSITION
    input  logic        skip,
    input  logic [28:0] skip_from,  // stream positions stay below 2^29
    input  logic [28:0] skip_to,
    output logic        skip_busy,

    // STATUS
    output logic [33:0] decode_pos,  // stream position after the queued bytes, saturating
    output logic        marked,      // a failing or ending mark is queued
    output logic        full,
    output logic        pending,     // a segment read or its decode is under way

    // POSITION SAVED ON EVICTION
    output logic                     save_head_valid,
    output unv_xdesc_e               save_head_kind,
    output logic       [HADDR_W-1:0] save_head_addr,
    output logic       [       31:0] save_head_len,
    output logic       [  SlotW-1:0] save_after_slot,
    output logic       [ CountW-1:0] save_after_left,
    output logic                     save_after_last,

    // SEGMENT READS
    output logic               list_req,
    input  logic               list_grant,
    output logic [HADDR_W-1:0] list_addr,
    output logic [ XLEN_W-1:0] list_len,
    input  logic               list_rsp_valid,
    input  logic [HDATA_W-1:0] list_rsp_data,
    input  logic               list_rsp_last,
    input  logic               list_rsp_err
);

  localparam int unsigned EntryIdxW = $clog2(ENTRIES);
  localparam int unsigned PageW = HADDR_W - 12;
  localparam logic [1:0] ModeInline = 2'd0;
  localparam logic [1:0] ModeReload = 2'd2;

  typedef struct packed {
    unv_xdesc_e         kind;
    logic [HADDR_W-1:0] addr;
    logic [31:0]        len;
    logic [SlotW-1:0]   after_slot;  // the descriptor after this one
    logic [CountW-1:0]  after_left;  // descriptors left in its segment after this one
    logic               after_last;  // its segment is a last segment
  } entry_t;

  entry_t entry[ENTRIES];
  logic [EntryIdxW-1:0] rd_ptr;
  logic [EntryIdxW-1:0] wr_ptr;
  logic [EntryIdxW:0] count;

  unv_dir_e dir;
  logic stopped;  // a mark is queued, nothing more is read

  // FETCH POSITION
  logic [PageW-1:0] fetch_page;
  logic [8:0] fetch_qoff;
  logic [CountW:0] fetch_qwords;  // qwords of the segment not yet read

  // DECODE POSITION
  logic [CountW-1:0] dec_left;
  logic dec_in_last;

  // READ IN FLIGHT
  logic outstanding;
  logic dropping;  // beats after a failed one are ignored
  logic [PageW-1:0] rsp_page;
  logic [PageW-1:0] rsp_page_next;
  logic [8:0] rsp_qoff;
  logic [9:0] rsp_left;
  logic half_valid;
  logic [63:0] half_data;
  logic [SlotW-1:0] half_slot;

  // STAGE 1: ASSEMBLED DESCRIPTORS
  logic s1_valid;
  logic [1:0] s1_count;
  logic [127:0] s1_desc[2];
  logic s1_last[2];
  logic [SlotW-1:0] s1_after_slot[2];
  logic [CountW-1:0] s1_after_left[2];
  logic s1_in_last;
  logic s1_read_err;
  logic mark_now;  // stage 2 queues a mark

  logic read_ready;  // a read of read_size fits, from the last cycle's state
  logic [9:0] read_size;

  assign pending = outstanding || s1_valid || read_ready;
  assign head_valid = (count != '0);
  assign head_more = (count > (EntryIdxW + 1)'(1));
  assign head_kind = entry[rd_ptr].kind;
  assign head_addr = entry[rd_ptr].addr;
  assign head_len = entry[rd_ptr].len;
  assign full = (count >= (EntryIdxW + 1)'(ENTRIES - 1));

  // SAVED POSITION
  assign save_head_valid = head_valid;
  assign save_head_kind = head_kind;
  assign save_head_addr = head_addr;
  assign save_head_len = head_len;
  always_comb begin
    if (head_valid) begin
      save_after_slot = entry[rd_ptr].after_slot;
      save_after_left = entry[rd_ptr].after_left;
      save_after_last = entry[rd_ptr].after_last;
    end else begin
      save_after_slot = half_valid ? half_slot : {fetch_page, fetch_qoff};
      save_after_left = dec_left;
      save_after_last = dec_in_last;
    end
  end

  // READ ISSUE
  // A read is sized so the queue has room for every descriptor it completes and one mark.
  logic [EntryIdxW+1:0] room_desc;
  logic [9:0] room_qwords;
  logic [9:0] page_qwords;
  logic [9:0] read_qwords;

  assign room_desc = (EntryIdxW + 2)'(ENTRIES) - (EntryIdxW + 2)'(count) - (EntryIdxW + 2)'(1);
  assign room_qwords = (room_desc[EntryIdxW+1] || room_desc == '0) ? '0 :
      (10'(room_desc) << 1) - 10'(half_valid);
  assign page_qwords = 10'd512 - 10'(fetch_qoff);

  always_comb begin
    read_qwords = room_qwords;
    if (read_qwords > page_qwords) begin
      read_qwords = page_qwords;
    end
    if ((CountW + 1)'(read_qwords) > fetch_qwords) begin
      read_qwords = 10'(fetch_qwords);
    end
  end

  // The read is sized a cycle ahead. Every event that could make the size too large (a
  // queued descriptor, a start, a grant) clears it for that cycle, and pops only add room.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_ready <= 1'b0;
    end else begin
      read_ready <= !stopped && !outstanding && !s1_valid && !list_rsp_valid && !start &&
          !list_grant && !halt && (fetch_qwords != '0) && (read_qwords != '0);
    end
    read_size <= read_qwords;
  end

  assign list_req  = read_ready && !outstanding && !s1_valid && !start && !hold && !halt;
  assign list_addr = {fetch_page, fetch_qoff, 3'b000};
  assign list_len  = XLEN_W'({read_size, 3'b000});

  // BEAT ASSEMBLY
  // A beat holds four qwords. With the qword held from the last beat, up to five are in
  // order here, which makes up to two descriptors and leaves at most one held.
  logic [63:0] seq[5];
  logic [2:0] seq_count;
  logic [1:0] lane_first;
  logic [2:0] lane_count;
  logic [1:0] beat_descs;
  logic [63:0] held_qword;

  assign lane_first = rsp_qoff[1:0];

  always_comb begin
    lane_count = 3'd4 - {1'b0, lane_first};
    if (10'(lane_count) > rsp_left) begin
      lane_count = 3'(rsp_left);
    end
    for (int k = 0; k < 5; k++) begin
      seq[k] = '0;
    end
    seq[0] = half_data;
    for (int lane = 0; lane < 4; lane++) begin
      int k;
      k = lane - int'(lane_first) + (half_valid ? 1 : 0);
      if (lane >= int'(lane_first) && k >= 0 && k < 5) begin
        seq[k] = list_rsp_data[lane*64+:64];
      end
    end
    seq_count  = lane_count + 3'(half_valid);
    beat_descs = seq_count[2:1];
  end

  // An odd count leaves its last qword held, which is at 0, 2 or 4
  always_comb begin
    case (seq_count[2:1])
      2'd0: held_qword = seq[0];
      2'd1: held_qword = seq[2];
      default: held_qword = seq[4];
    endcase
  end

  // Slot after the second qword of descriptor k, which lies in this beat
  function automatic logic [SlotW-1:0] slot_after(input logic [2:0] second_qword);
    logic [9:0] qoff;
    qoff = {1'b0, rsp_qoff} + 10'(second_qword) - 10'(half_valid) + 10'd1;
    return qoff[9] ? {rsp_page_next, 9'd0} : {rsp_page, qoff[8:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
      s1_read_err <= 1'b0;
      s1_count <= '0;
    end else if (start) begin
      s1_valid <= (start_mode == ModeInline);
      s1_read_err <= 1'b0;
      s1_count <= 2'd1;
    end else begin
      s1_valid <= list_rsp_valid && !dropping && !stopped && !mark_now;
      s1_read_err <= list_rsp_err;
      s1_count <= list_rsp_err ? 2'd0 : beat_descs;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      s1_desc[0] <= start_desc;
      s1_last[0] <= 1'b1;
      s1_after_slot[0] <= '0;
      s1_after_left[0] <= '0;
      s1_in_last <= 1'b0;
    end else if (list_rsp_valid) begin
      s1_in_last <= dec_in_last;
      for (int k = 0; k < 2; k++) begin
        s1_desc[k] <= {seq[2*k+1], seq[2*k]};
        s1_last[k] <= (dec_left == CountW'(k + 1));
        s1_after_slot[k] <= slot_after(3'(2 * k + 1));
        s1_after_left[k] <= dec_left - CountW'(k + 1);
      end
    end
  end

  // STAGE 2: DECODE AND QUEUE
  // Segment descriptors followed since the last one that stands for bytes. A chain that
  // loops without data would otherwise be read until a reset.
  localparam int unsigned ChainW = $clog2(CHAIN_MAX + 1);
  logic [ChainW-1:0] chain;
  logic chain_data;  // this beat queues bytes

  entry_t cand[3];
  logic [2:0] cand_valid;
  logic follow;
  logic [SlotW-1:0] follow_slot;
  logic [CountW-1:0] follow_left;
  logic follow_last;
  logic [29:0] push_bytes;  // on the 29 bits of the position
  logic push_long;  // a length reaches past those bits

  function automatic entry_t mark_entry(input logic [7:0] sc);
    entry_t e;
    e = '0;
    e.kind = XD_MARK;
    e.addr = HADDR_W'(mk_status(SCT_GENERIC, sc));
    return e;
  endfunction

  always_comb begin
    logic done;
    logic [3:0] kind;
    logic [3:0] subtype;
    logic [63:0] addr;
    logic [31:0] len;
    logic [1:0] len_counted;
    kind = '0;
    subtype = '0;
    addr = '0;
    len = '0;
    cand_valid = '0;
    follow = 1'b0;
    follow_slot = '0;
    follow_left = '0;
    follow_last = 1'b0;
    len_counted = '0;
    chain_data = 1'b0;
    done = 1'b0;
    for (int k = 0; k < 3; k++) begin
      cand[k] = '0;
    end
    if (s1_valid && s1_read_err) begin
      cand[0] = mark_entry(SC_DATA_XFER_ERROR);
      cand_valid[0] = 1'b1;
    end else if (s1_valid) begin
      for (int k = 0; k < 2; k++) begin
        kind = s1_desc[k][127:124];
        subtype = s1_desc[k][123:120];
        addr = s1_desc[k][63:0];
        len = s1_desc[k][95:64];
        if (!done && k < int'(s1_count)) begin
          cand[k].after_slot = s1_after_slot[k];
          cand[k].after_left = s1_after_left[k];
          cand[k].after_last = s1_in_last;
          if (subtype != 4'h0 || kind > 4'h3) begin
            cand[k] = mark_entry(SC_SGL_DESC_TYPE);
            cand_valid[k] = 1'b1;
            done = 1'b1;
          end else if (kind[1]) begin
            if (s1_in_last) begin
              cand[k] = mark_entry(SC_SGL_SEG_DESC);
              cand_valid[k] = 1'b1;
            end else if (!s1_last[k]) begin
              cand[k] = mark_entry(SC_SGL_DESC_COUNT);
              cand_valid[k] = 1'b1;
            end else if (len == '0 || len[3:0] != '0 || addr[2:0] != '0) begin
              cand[k] = mark_entry(SC_SGL_SEG_DESC);
              cand_valid[k] = 1'b1;
            end else if (!chain_data && chain == ChainW'(CHAIN_MAX)) begin
              cand[k] = mark_entry(SC_SGL_SEG_DESC);
              cand_valid[k] = 1'b1;
            end else begin
              follow = 1'b1;
              follow_slot = addr[HADDR_W-1:3];
              follow_left = CountW'(len >> 4);
              follow_last = kind[0];
            end
            done = 1'b1;
          end else begin
            cand[k].kind = kind[0] ? XD_BUCKET : XD_DATA;
            cand[k].addr = kind[0] ? '0 : addr;
            cand[k].len = len;
            cand_valid[k] = (len != '0) && (!kind[0] || (dir == DIR_C2H));
            len_counted[k] = !kind[0] || (dir == DIR_C2H);
            if (cand_valid[k]) begin
              chain_data = 1'b1;
            end
            if (s1_last[k]) begin
              cand[2] = mark_entry(META ? SC_SGL_META_LEN : SC_SGL_DATA_LEN);
              cand_valid[2] = 1'b1;
              done = 1'b1;
            end
          end
        end
      end
    end
    mark_now = |(cand_valid &{1'b1, cand[1].kind == XD_MARK, cand[0].kind == XD_MARK});

    // A length of zero adds nothing, so the sum is selected without the test for it. Only the
    // bits that the position keeps are added, and a longer length is flagged beside them.
    case (len_counted)
      2'b11: begin
        push_bytes = 30'(s1_desc[0][92:64]) + 30'(s1_desc[1][92:64]);
        push_long  = (s1_desc[0][95:93] != '0) || (s1_desc[1][95:93] != '0);
      end
      2'b01: begin
        push_bytes = 30'(s1_desc[0][92:64]);
        push_long  = (s1_desc[0][95:93] != '0);
      end
      2'b10: begin
        push_bytes = 30'(s1_desc[1][92:64]);
        push_long  = (s1_desc[1][95:93] != '0);
      end
      default: begin
        push_bytes = '0;
        push_long  = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      chain <= '0;
    end else if (follow) begin
      chain <= chain_data ? ChainW'(1) : chain + 1'b1;
    end else if (chain_data) begin
      chain <= '0;
    end
  end

  logic [1:0] push_count;
  logic [1:0] cand_offset[3];

  always_comb begin
    push_count = '0;
    for (int k = 0; k < 3; k++) begin
      cand_offset[k] = push_count;
      push_count = push_count + 2'(cand_valid[k]);
    end
  end

  // START ENTRIES
  entry_t reload_head;
  entry_t reload_end;
  logic [1:0] start_pushes;
  logic start_end;

  always_comb begin
    reload_head.kind = start_head_kind;
    reload_head.addr = start_head_addr;
    reload_head.len = start_head_len;
    reload_head.after_slot = start_slot;
    reload_head.after_left = start_left;
    reload_head.after_last = start_in_last;
    reload_end = mark_entry(META ? SC_SGL_META_LEN : SC_SGL_DATA_LEN);
    start_end = (start_mode == ModeReload) && (start_left == '0) &&
        !(start_head_valid && start_head_kind == XD_MARK);
    start_pushes = 2'(start_mode == ModeReload && start_head_valid) + 2'(start_end);
  end

  // QUEUE
  logic skip_pop;
  logic skip_trim;
  logic skip_high;
  logic [31:0] trim_len;
  logic [32:0] trim_low;
  logic skip_carry;

  always_ff @(posedge clk) begin
    if (start && start_mode == ModeReload) begin
      if (start_head_valid) begin
        entry[0] <= reload_head;
        entry[1] <= reload_end;
      end else begin
        entry[0] <= reload_end;
      end
    end else if (start && start_bad) begin
      entry[0] <= mark_entry(SC_SGL_SEG_DESC);
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (cand_valid[k]) begin
          entry[wr_ptr+EntryIdxW'(cand_offset[k])] <= cand[k];
        end
      end
      if (wb) begin
        entry[rd_ptr].addr <= wb_addr;
        entry[rd_ptr].len  <= wb_len;
      end
      if (skip_trim) begin
        entry[rd_ptr].addr[31:0] <= trim_low[31:0];
        entry[rd_ptr].len <= trim_len;
      end
      if (skip_high) begin
        entry[rd_ptr].addr[63:32] <= entry[rd_ptr].addr[63:32] + 32'(skip_carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_ptr  <= '0;
      wr_ptr  <= '0;
      count   <= '0;
      marked  <= 1'b0;
      stopped <= 1'b1;
    end else if (start) begin
      rd_ptr <= '0;
      if (start_mode == ModeReload) begin
        wr_ptr  <= EntryIdxW'(start_pushes);
        count   <= (EntryIdxW + 1)'(start_pushes);
        marked  <= start_end || (start_head_valid && start_head_kind == XD_MARK);
        stopped <= start_end || (start_head_valid && start_head_kind == XD_MARK);
      end else begin
        wr_ptr  <= EntryIdxW'(start_bad);
        count   <= (EntryIdxW + 1)'(start_bad);
        marked  <= start_bad;
        stopped <= start_bad;
      end
    end else begin
      wr_ptr <= wr_ptr + EntryIdxW'(push_count);
      rd_ptr <= rd_ptr + EntryIdxW'(pop || skip_pop);
      count  <= count + (EntryIdxW + 1)'(push_count) - (EntryIdxW + 1)'(pop || skip_pop);
      if (mark_now) begin
        marked  <= 1'b1;
        stopped <= 1'b1;
      end
    end
  end

  // DECODED BYTES
  // A command's stream is below 2^29 bytes (65,536 blocks of 4,104), so the sum is made on
  // 29 bits, and bit 33 marks a walk that has passed that, which covers any request.
  logic [29:0] push_bytes_q;
  logic push_long_q;
  logic [29:0] pos_sum;

  assign pos_sum = {1'b0, decode_pos[28:0]} + {1'b0, push_bytes_q[28:0]};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      push_bytes_q <= '0;
      push_long_q  <= 1'b0;
      decode_pos   <= '0;
    end else if (start) begin
      // A reloaded head's bytes are added in the next cycle, as queued bytes are
      if (start_mode == ModeReload && start_head_valid && start_head_kind != XD_MARK) begin
        push_bytes_q <= 30'(start_head_len[28:0]);
        push_long_q  <= (start_head_len[31:29] != '0);
      end else begin
        push_bytes_q <= '0;
        push_long_q  <= 1'b0;
      end
      decode_pos <= {2'b00, start_pos};
    end else begin
      push_bytes_q <= s1_valid ? push_bytes : '0;
      push_long_q  <= s1_valid && push_long;
      if (pos_sum[29] || push_bytes_q[29] || push_long_q) begin
        decode_pos <= {1'b1, 33'd0};
      end else if (!decode_pos[33]) begin
        decode_pos <= 34'(pos_sum[28:0]);
      end
    end
  end

  // FETCH AND DECODE POSITION
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding <= 1'b0;
      dropping <= 1'b0;
      half_valid <= 1'b0;
      fetch_qwords <= '0;
      dec_left <= '0;
      dec_in_last <= 1'b0;
    end else if (start) begin
      outstanding <= 1'b0;
      dropping <= 1'b0;
      half_valid <= 1'b0;
      dir <= start_dir;
      fetch_page <= start_slot[SlotW-1:9];
      fetch_qoff <= start_slot[8:0];
      fetch_qwords <= (start_mode == ModeInline || start_bad) ? '0 : {start_left, 1'b0};
      dec_left <= (start_mode == ModeInline) ? CountW'(1) : start_left;
      dec_in_last <= start_in_last;
    end else begin
      if (list_grant) begin
        outstanding <= 1'b1;
        rsp_page <= fetch_page;
        rsp_page_next <= fetch_page + 1'b1;
        rsp_qoff <= fetch_qoff;
        rsp_left <= read_size;
        fetch_qwords <= fetch_qwords - (CountW + 1)'(read_size);
        if (read_size == page_qwords) begin
          fetch_page <= fetch_page + 1'b1;
          fetch_qoff <= '0;
        end else begin
          fetch_qoff <= fetch_qoff + 9'(read_size);
        end
      end

      if (list_rsp_valid) begin
        rsp_qoff <= rsp_qoff + 9'(lane_count);
        rsp_left <= rsp_left - 10'(lane_count);
        if (list_rsp_last) begin
          outstanding <= 1'b0;
          dropping <= 1'b0;
        end else if (list_rsp_err) begin
          dropping <= 1'b1;
        end
        if (!dropping && !list_rsp_err) begin
          dec_left   <= dec_left - CountW'(beat_descs);
          half_valid <= seq_count[0];
          half_data  <= held_qword;
          half_slot  <= {rsp_page, rsp_qoff + 9'(lane_count) - 9'd1};
        end
      end

      if (follow) begin
        fetch_page <= follow_slot[SlotW-1:9];
        fetch_qoff <= follow_slot[8:0];
        fetch_qwords <= {follow_left, 1'b0};
        dec_left <= follow_left;
        dec_in_last <= follow_last;
      end
      if (mark_now) begin
        fetch_qwords <= '0;
      end
    end
  end

  // SKIP
  typedef enum logic [1:0] {
    SK_IDLE,
    SK_GAP,
    SK_ACT,
    SK_HIGH
  } skip_e;

  skip_e skip_state;
  logic [28:0] skip_cur;
  logic [28:0] skip_end;
  logic [31:0] skip_gap;
  logic [31:0] skip_len;  // head length, taken with the gap
  logic skip_none;  // the walk stands at the request
  logic skip_whole;  // the head ends before the request

  assign skip_busy = (skip_state != SK_IDLE);
  assign trim_len  = skip_len - skip_gap;
  assign trim_low  = {1'b0, head_addr[31:0]} + {1'b0, skip_gap};

  always_comb begin
    skip_pop  = 1'b0;
    skip_trim = 1'b0;
    skip_high = (skip_state == SK_HIGH);
    if (skip_state == SK_ACT && head_kind != XD_MARK && !skip_none) begin
      if (skip_whole) begin
        skip_pop = 1'b1;
      end else begin
        skip_trim = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      skip_state <= SK_IDLE;
    end else begin
      case (skip_state)
        SK_IDLE: begin
          if (skip) begin
            skip_state <= SK_GAP;
            skip_cur   <= skip_from;
            skip_end   <= skip_to;
          end
        end
        SK_GAP: begin
          // The compares are made here, so the pop or trim does not wait on them
          if (head_valid) begin
            skip_gap   <= 32'(skip_end - skip_cur);
            skip_len   <= head_len;
            skip_none  <= (skip_end == skip_cur);
            skip_whole <= (head_len <= 32'(skip_end - skip_cur));
            skip_state <= SK_ACT;
          end
        end
        SK_ACT: begin
          if (skip_pop) begin
            skip_cur   <= skip_cur + skip_len[28:0];
            skip_state <= SK_GAP;
          end else if (skip_trim) begin
            skip_carry <= trim_low[32];
            skip_state <= SK_HIGH;
          end else begin
            skip_state <= SK_IDLE;
          end
        end
        default: skip_state <= SK_IDLE;
      endcase
    end
  end

endmodule
