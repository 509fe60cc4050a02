// Length of the read splitter's next piece and the splitter's values after it.
module unv_dma_rd_piece
  import unv_pkg::*;
(
    // SEGMENT
    input logic [XLEN_W-1:0] cur_left,
    input logic [XLEN_W-1:0] page_left,    // bytes to the end of the host page
    input logic [      11:0] host_offset,  // host address in its page
    input logic [      11:0] buf_offset,
    input logic [XLEN_W-1:0] mrrs_bytes,
    input logic [XLEN_W-1:0] new_base,     // budget of a new read

    // OPEN READ
    input logic              contiguous,
    input logic [      12:0] acc_tail,    // from the read's first beat to its last byte
    input logic [      12:0] acc_bytes,
    input logic [XLEN_W-1:0] acc_room,
    input logic [  XLEN_W:0] acc_cut,

    // PIECE
    output logic              can_join,
    output logic [XLEN_W-1:0] piece_len,
    output logic              piece_final,
    output logic              page_cut,     // the piece ends at the page and not the segment
    output logic              ends_page,    // the piece runs to the end of the host page
    output logic [XLEN_W-1:0] page_after,
    output logic [XLEN_W-1:0] left_after,
    output logic [      11:0] next_offset,
    output logic [      11:0] next_boff,
    output logic [      12:0] bytes_after,
    output logic [XLEN_W-1:0] room_after,
    output logic [  XLEN_W:0] cut_after,
    output logic [      12:0] piece_last    // from the read's first beat to the piece's last byte
);

  // A piece is as long as one of four values held in registers. Each compare between them is
  // the sign of a difference of two registers, and every result of the piece is worked out for
  // each source beside it, so the source picks finished values and no add waits on the choice.
  typedef enum logic [1:0] {
    PIECE_LEFT,  // rest of the segment
    PIECE_CUT,   // budget to the open read's last whole buffer word
    PIECE_PAGE,  // rest of the host page
    PIECE_NEW    // budget of a new read
  } piece_src_e;

  logic cut_ok;
  logic left_fits;  // the rest of the segment fits the open read's budget
  logic page_before_left;
  logic page_before_cut;
  logic page_before_new;
  logic left_before_page;
  logic left_before_new;
  logic join_some;  // a joined piece would not be empty
  piece_src_e join_src;
  piece_src_e new_src;
  piece_src_e piece_src;

  // Every cut falls on a buffer word, so pieces never share a word
  assign cut_ok = !acc_cut[XLEN_W] && (acc_cut != '0);

  // DIFFERENCES
  // Synthesis would otherwise share one subtractor among the values that a select picks from,
  // behind that select, so each value is kept as a net of its own.
  logic [XLEN_W-1:0] cut_len;
  (* keep *)logic [  XLEN_W:0] room_less_left;
  (* keep *)logic [  XLEN_W:0] page_less_left;
  (* keep *)logic [  XLEN_W:0] page_less_cut;
  (* keep *)logic [  XLEN_W:0] page_less_new;
  (* keep *)logic [  XLEN_W:0] left_less_page;
  (* keep *)logic [XLEN_W-1:0] left_less_cut;
  (* keep *)logic [  XLEN_W:0] left_less_new;

  assign cut_len = acc_cut[XLEN_W-1:0];
  assign room_less_left = (XLEN_W + 1)'(acc_room) - (XLEN_W + 1)'(cur_left);
  assign page_less_left = (XLEN_W + 1)'(page_left) - (XLEN_W + 1)'(cur_left);
  assign page_less_cut = (XLEN_W + 1)'(page_left) - (XLEN_W + 1)'(cut_len);
  assign page_less_new = (XLEN_W + 1)'(page_left) - (XLEN_W + 1)'(new_base);
  assign left_less_page = (XLEN_W + 1)'(cur_left) - (XLEN_W + 1)'(page_left);
  assign left_less_cut = cur_left - cut_len;
  assign left_less_new = (XLEN_W + 1)'(cur_left) - (XLEN_W + 1)'(new_base);

  assign left_fits = !room_less_left[XLEN_W];
  assign page_before_left = page_less_left[XLEN_W];
  assign page_before_cut = page_less_cut[XLEN_W];
  assign page_before_new = page_less_new[XLEN_W];
  assign left_before_page = left_less_page[XLEN_W];
  assign left_before_new = left_less_new[XLEN_W];

  // SOURCE
  // Joined: the segment's rest or the cut, then the page
  always_comb begin
    if (left_fits) begin
      join_src  = page_before_left ? PIECE_PAGE : PIECE_LEFT;
      join_some = (cur_left != '0) && (page_left != '0);
    end else begin
      join_src  = page_before_cut ? PIECE_PAGE : PIECE_CUT;
      join_some = cut_ok && (page_left != '0);
    end
  end

  // New: the budget or the page, then the segment's rest
  always_comb begin
    if (page_before_new) begin
      new_src = left_before_page ? PIECE_LEFT : PIECE_PAGE;
    end else begin
      new_src = left_before_new ? PIECE_LEFT : PIECE_NEW;
    end
  end

  assign can_join  = contiguous && join_some && (acc_room != '0);
  assign piece_src = can_join ? join_src : new_src;
  assign page_cut  = (piece_src == PIECE_PAGE);

  // SEGMENT AFTER THE PIECE
  // A piece as long as the segment's rest ends it, and the next segment reloads these
  (* keep *)logic [11:0] offset_plus_left;
  (* keep *)logic [11:0] offset_plus_cut;
  (* keep *)logic [11:0] offset_plus_page;
  (* keep *)logic [11:0] offset_plus_new;
  (* keep *)logic [11:0] boff_plus_left;
  (* keep *)logic [11:0] boff_plus_cut;
  (* keep *)logic [11:0] boff_plus_page;
  (* keep *)logic [11:0] boff_plus_new;

  assign offset_plus_left = host_offset + cur_left[11:0];
  assign offset_plus_cut = host_offset + cut_len[11:0];
  assign offset_plus_page = host_offset + page_left[11:0];
  assign offset_plus_new = host_offset + new_base[11:0];
  assign boff_plus_left = buf_offset + cur_left[11:0];
  assign boff_plus_cut = buf_offset + cut_len[11:0];
  assign boff_plus_page = buf_offset + page_left[11:0];
  assign boff_plus_new = buf_offset + new_base[11:0];

  always_comb begin
    unique case (piece_src)
      PIECE_LEFT: begin
        piece_len   = cur_left;
        piece_final = 1'b1;
        ends_page   = (cur_left == page_left);
        page_after  = XLEN_W'(page_less_left);
        left_after  = '0;
        next_offset = offset_plus_left;
        next_boff   = boff_plus_left;
      end
      PIECE_CUT: begin
        piece_len   = cut_len;
        piece_final = (cut_len == cur_left);
        ends_page   = (cut_len == page_left);
        page_after  = XLEN_W'(page_less_cut);
        left_after  = XLEN_W'(left_less_cut);
        next_offset = offset_plus_cut;
        next_boff   = boff_plus_cut;
      end
      PIECE_PAGE: begin
        piece_len   = page_left;
        piece_final = (page_left == cur_left);
        ends_page   = 1'b1;
        page_after  = '0;
        left_after  = XLEN_W'(left_less_page);
        next_offset = offset_plus_page;
        next_boff   = boff_plus_page;
      end
      default: begin
        piece_len   = new_base;
        piece_final = (new_base == cur_left);
        ends_page   = (new_base == page_left);
        page_after  = XLEN_W'(page_less_new);
        left_after  = XLEN_W'(left_less_new);
        next_offset = offset_plus_new;
        next_boff   = boff_plus_new;
      end
    endcase
  end

  // READ AFTER THE PIECE
  // A new read's budget runs from its first host byte to the end of the buffer word before its
  // lead, which is also where its last whole buffer word ends. Its cut budget therefore equals
  // the budget, which is put together from registers, and needs no lane arithmetic.
  logic [XLEN_W-1:0] room_new;
  logic [XLEN_W:0] cut_new;
  logic [12:0] new_last;  // host lane of a new read's first byte, less one

  assign room_new = mrrs_bytes - XLEN_W'(host_offset[4:0]);
  assign cut_new  = (XLEN_W + 1)'(new_base);
  assign new_last = 13'(host_offset[4:0]) - 13'd1;

  // Joined
  (* keep *) logic [12:0] join_bytes_left;
  (* keep *) logic [12:0] join_bytes_cut;
  (* keep *) logic [12:0] join_bytes_page;
  (* keep *) logic [XLEN_W-1:0] join_room_cut;
  (* keep *) logic [XLEN_W-1:0] join_room_page;
  (* keep *) logic [XLEN_W:0] join_cut_left;
  (* keep *) logic [XLEN_W:0] join_cut_page;
  (* keep *) logic [12:0] join_last_left;
  (* keep *) logic [12:0] join_last_cut;
  (* keep *) logic [12:0] join_last_page;

  assign join_bytes_left = acc_bytes + cur_left;
  assign join_bytes_cut  = acc_bytes + cut_len;
  assign join_bytes_page = acc_bytes + page_left;
  assign join_room_cut   = acc_room - cut_len;
  assign join_room_page  = acc_room - page_left;
  assign join_cut_left   = acc_cut - (XLEN_W + 1)'(cur_left);
  assign join_cut_page   = acc_cut - (XLEN_W + 1)'(page_left);
  assign join_last_left  = acc_tail + cur_left;
  assign join_last_cut   = acc_tail + cut_len;
  assign join_last_page  = acc_tail + page_left;

  // New
  (* keep *) logic [XLEN_W-1:0] new_room_left;
  (* keep *) logic [XLEN_W-1:0] new_room_page;
  (* keep *) logic [XLEN_W-1:0] new_room_new;
  (* keep *) logic [XLEN_W:0] new_cut_left;
  (* keep *) logic [XLEN_W:0] new_cut_page;
  (* keep *) logic [12:0] new_last_left;
  (* keep *) logic [12:0] new_last_page;
  (* keep *) logic [12:0] new_last_new;

  assign new_room_left = room_new - cur_left;
  assign new_room_page = room_new - page_left;
  assign new_room_new  = room_new - new_base;
  assign new_cut_left  = cut_new - (XLEN_W + 1)'(cur_left);
  assign new_cut_page  = cut_new - (XLEN_W + 1)'(page_left);
  assign new_last_left = new_last + cur_left;
  assign new_last_page = new_last + page_left;
  assign new_last_new  = new_last + new_base;

  always_comb begin
    if (can_join) begin
      unique case (join_src)
        PIECE_LEFT: begin
          bytes_after = join_bytes_left;
          room_after  = XLEN_W'(room_less_left);
          cut_after   = join_cut_left;
          piece_last  = join_last_left;
        end
        PIECE_CUT: begin
          bytes_after = join_bytes_cut;
          room_after  = join_room_cut;
          cut_after   = {acc_cut[XLEN_W], XLEN_W'(0)};
          piece_last  = join_last_cut;
        end
        default: begin
          bytes_after = join_bytes_page;
          room_after  = join_room_page;
          cut_after   = join_cut_page;
          piece_last  = join_last_page;
        end
      endcase
    end else begin
      unique case (new_src)
        PIECE_LEFT: begin
          bytes_after = cur_left;
          room_after  = new_room_left;
          cut_after   = new_cut_left;
          piece_last  = new_last_left;
        end
        PIECE_PAGE: begin
          bytes_after = page_left;
          room_after  = new_room_page;
          cut_after   = new_cut_page;
          piece_last  = new_last_page;
        end
        default: begin
          bytes_after = new_base;
          room_after  = new_room_new;
          cut_after   = '0;
          piece_last  = new_last_new;
        end
      endcase
    end
  end

endmodule
