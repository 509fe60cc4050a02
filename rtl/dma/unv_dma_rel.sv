// Controller-to-host segments held per read unit until the buffer has taken their data.
module unv_dma_rel
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned DEPTH   = 16     // segments held, a power of two
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SEGMENTS IN, CONTROLLER TO HOST
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic            [  CTX_W-1:0] in_ctx,
    input  logic            [HADDR_W-1:0] in_haddr,
    input  logic            [ XLEN_W-1:0] in_len,
    input  unv_seg_target_e               in_target,
    input  logic            [CHUNK_W-1:0] in_chunk,
    input  logic            [       11:0] in_boff,
    input  logic                          in_last,
    input  logic                          in_more,
    input  logic                          in_err,
    input  unv_status_t                   in_status,

    // Packets opened, pieces taken and blocks checked
    unv_blkchk_if.dma blkchk,

    // A new command took the context
    input logic             open_valid,
    input logic [CTX_W-1:0] open_ctx,

    // SEGMENTS OUT, RELEASED OR DROPPED
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic            [      CTX_W-1:0] out_ctx,
    output logic            [    HADDR_W-1:0] out_haddr,
    output logic            [     XLEN_W-1:0] out_len,
    output unv_seg_target_e                   out_target,
    output logic            [    CHUNK_W-1:0] out_chunk,
    output logic            [           11:0] out_boff,
    output logic                              out_last,
    output logic                              out_more,
    output logic                              out_err,
    output logic                              out_drop,
    output logic                              out_join,    // the next piece of the unit follows on
    output logic                              out_mark,    // the head follows on
    output logic                              out_bytes,   // host bytes to write, unless dropped
    output logic            [           12:0] out_stop,    // page offset after the part
    output logic            [           12:0] out_end,     // page offset of its last byte
    output logic            [           11:0] out_skew,    // buffer offset less page offset
    output logic            [BLK_IN_UNIT_W:0] out_need,    // pieces landed before its reads
    output unv_status_t                       out_status
);

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CountW = BLK_IN_UNIT_W + 1;
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned StoreCountW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [HADDR_W-1:0] haddr;
    logic [XLEN_W-1:0]  len;
    unv_seg_target_e    target;
    logic [CHUNK_W-1:0] chunk;
    logic [11:0]        boff;
    logic               last;
    logic               more;
    logic               err;
    unv_status_t        status;
    logic               free;       // firmware chunk, empty or error: no block to wait for
    logic [CountW-1:0]  need;       // PI: pieces of the chunk taken before release
    logic               bytes;      // host bytes to write: not an error, bit bucket or empty
    logic [12:0]        skew;       // buffer offset less page offset
    logic [12:0]        stop;       // page offset after the segment
    logic [12:0]        last_byte;  // page offset of its last byte
  } held_t;

  // INTAKE
  // A PI slot k belongs to block k of a 512 B format or to the one block of a 4 KiB format,
  // and its tuple is in the buffer once k + 1 pieces of the chunk are.
  held_t in_rec;
  held_t head;
  logic store_full;
  logic store_empty;
  logic pop;
  logic [BLK_IN_UNIT_W-1:0] pi_slot;  // slot of the segment's last PI byte
  logic prev_open;  // the segment stored last is followed by more of its unit
  logic [CTX_W-1:0] prev_ctx;
  logic [HADDR_W-1:12] prev_page;
  logic [12:0] prev_end;
  logic in_follows;  // host-contiguous with the segment stored last, in its unit
  logic [PtrW-1:0] head_ptr;
  logic [PtrW-1:0] tail_ptr;
  logic [StoreCountW-1:0] store_count;
  logic next_follows;  // the entry behind the head is stored and follows on from it
  logic [DEPTH-1:0] follows;

  // A PI segment never passes its chunk's 64 PI bytes
  assign pi_slot = BLK_IN_UNIT_W'((in_boff[5:0] + in_len[5:0] - 6'd1) >> 3);

  always_comb begin
    in_rec.ctx = in_ctx;
    in_rec.haddr = in_haddr;
    in_rec.len = in_len;
    in_rec.target = in_target;
    in_rec.chunk = in_chunk;
    in_rec.boff = in_boff;
    in_rec.last = in_last;
    in_rec.more = in_more;
    in_rec.err = in_err;
    in_rec.status = in_status;
    in_rec.free = in_err || (in_chunk == FW_CHUNK) || (in_len == '0);
    in_rec.need = CountW'(pi_slot) + CountW'(1);
    in_rec.bytes = !in_err && (in_target != SEG_DISCARD) && (in_len != '0);
    in_rec.skew = 13'(in_boff) - 13'(in_haddr[11:0]);
    in_rec.stop = 13'(in_haddr[11:0]) + 13'(in_len);
    in_rec.last_byte = 13'(in_haddr[11:0]) + 13'(in_len) - 13'd1;
  end

  assign in_follows = prev_open && in_rec.bytes && (in_ctx == prev_ctx) &&
      (in_haddr[HADDR_W-1:12] == prev_page) && (13'(in_haddr[11:0]) == prev_end);

  // Segments never cross a host page, so an end at the page's last byte carries into bit 12
  // and matches no next segment
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_open <= 1'b0;
    end else if (in_valid && in_ready) begin
      prev_open <= !in_last && in_rec.bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      prev_ctx  <= in_ctx;
      prev_page <= in_haddr[HADDR_W-1:12];
      prev_end  <= 13'(in_haddr[11:0]) + 13'(in_len);
    end
  end

  assign in_ready = !store_full && !clear;

  unv_fifo #(
      .WIDTH($bits(held_t)),
      .DEPTH(DEPTH)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (in_valid && in_ready),
      .push_data  (in_rec),
      .pop        (pop),
      .head       (head),
      .empty      (store_empty),
      .full       (store_full),
      .count      (store_count),
      .entries    (),
      .entry_valid()
  );

  // The follow-on flags sit beside the store, with pointers that move as the store's own
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_ptr <= '0;
      tail_ptr <= '0;
    end else begin
      if (pop) begin
        head_ptr <= head_ptr + 1'b1;
      end
      if (in_valid && in_ready) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      follows[tail_ptr] <= in_follows;
    end
  end

  // CHUNK STATE
  logic [CountW-1:0] taken[NumChunks];  // 512 B pieces taken by the buffer
  logic [NumChunks-1:0] chunk_failed;
  logic [NUM_CTX-1:0] ctx_failed;  // a block or segment of the command failed

  function automatic logic [NUM_CTX-1:0] ctx_bit(input logic enable, input logic [CTX_W-1:0] ctx);
    logic [NUM_CTX-1:0] bits;
    bits = '0;
    if (enable) begin
      bits[CtxAddrW'(ctx)] = 1'b1;
    end
    return bits;
  endfunction

  logic blk_fail;
  logic err_pop;

  assign blk_fail = blkchk.blk_valid && !blkchk.blk_ok;
  // A failed segment is free, so it is never dropped and leaves whole once the splitter takes it
  assign err_pop  = head.err && !store_empty && !clear && out_ready;

  function automatic logic ctx_failed_next(input logic failed, input logic [CTX_W-1:0] ctx);
    return (failed && !(open_valid && CtxAddrW'(open_ctx) == CtxAddrW'(ctx))) ||
        (blk_fail && CtxAddrW'(blkchk.blk_ctx) == CtxAddrW'(ctx)) ||
        (err_pop && CtxAddrW'(head.ctx) == CtxAddrW'(ctx));
  endfunction

  // Each stored segment keeps a copy of its command's failed flag, updated as ctx_failed is,
  // so that the head's drop decision needs no lookup by context behind the store's read
  logic [CTX_W-1:0] slot_ctx[DEPTH];
  logic [DEPTH-1:0] slot_failed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_failed <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (in_valid && in_ready && (tail_ptr == PtrW'(i))) begin
          slot_failed[i] <= ctx_failed_next(ctx_failed[CtxAddrW'(in_ctx)], in_ctx);
        end else begin
          slot_failed[i] <= ctx_failed_next(slot_failed[i], slot_ctx[i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      slot_ctx[tail_ptr] <= in_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunk_failed <= '0;
      ctx_failed   <= '0;
    end else begin
      for (int c = 0; c < NumChunks; c++) begin
        if (blkchk.open_valid && blkchk.open_chunk == CHUNK_W'(c)) begin
          chunk_failed[c] <= 1'b0;
        end else if (blk_fail && blkchk.blk_chunk == CHUNK_W'(c)) begin
          chunk_failed[c] <= 1'b1;
        end
      end
      ctx_failed <= (ctx_failed & ~ctx_bit(
          open_valid, open_ctx
      )) | ctx_bit(
          blk_fail, blkchk.blk_ctx
      ) | ctx_bit(
          err_pop, head.ctx
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChunks; c++) begin
      if (blkchk.open_valid && blkchk.open_chunk == CHUNK_W'(c)) begin
        taken[c] <= '0;
      end else if (blkchk.taken_valid && blkchk.taken_chunk == CHUNK_W'(c)) begin
        taken[c] <= blkchk.taken_count;
      end
    end
  end

  // RELEASE
  // A data segment leaves in parts as the buffer takes its 512 B pieces, counting the strobe of
  // the cycle, so the write addresses of a block's last piece go out while the piece is still
  // on its way into the RAM and its check is being made. The part's buffer reads wait for the
  // pieces to land. A failed block stops what is left. Segments never cross a host page, so a
  // part's address needs no carry past bit 11. A part that does not end its segment ends at
  // the pieces taken, and the next part's offsets are kept from it, which keeps adds off the
  // head's path to the splitter.
  logic [CountW-1:0] head_count;
  logic head_split;  // the head segment has parts out already
  logic [11:0] split_haddr;  // page offset of its next part
  logic [11:0] split_boff;  // buffer offset of its next part
  logic [11:0] part_boff;
  logic [12:0] ready_end;  // chunk data offset up to which the pieces are taken
  logic [12:0] head_end;
  logic [12:0] part_end;
  logic head_ready;
  logic part_cut;  // the part ends at the pieces taken, before the segment's end
  logic part_final;

  assign head_count = (blkchk.taken_valid && blkchk.taken_chunk == head.chunk) ?
      blkchk.taken_count : taken[head.chunk];
  assign part_boff = head_split ? split_boff : head.boff;
  assign ready_end = {head_count, 9'd0};
  assign head_end = 13'(head.boff) + 13'(head.len);

  always_comb begin
    head_ready = 1'b0;
    part_cut   = 1'b0;
    if (head.free) begin
      head_ready = 1'b1;
    end else if (head.target == SEG_DATA) begin
      head_ready = ready_end > 13'(part_boff);
      part_cut   = ready_end < head_end;
    end else if (head.target == SEG_DISCARD) begin
      // A bit bucket waits for its bytes, so that a PI segment behind it, whose unit's data
      // all go to bit buckets, still waits for its block's last piece and the tuple with it
      head_ready = ready_end >= head_end;
    end else begin
      head_ready = head_count >= head.need;
    end
  end

  assign part_end = part_cut ? ready_end : head_end;
  assign part_final = !part_cut;
  assign out_drop = !head.free && (chunk_failed[head.chunk] || slot_failed[head_ptr] ||
      (blk_fail && blkchk.blk_chunk == head.chunk));
  assign out_valid = !store_empty && !clear && (out_drop || head_ready);
  assign pop = out_valid && out_ready && (out_drop || part_final);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_split <= 1'b0;
    end else if (out_valid && out_ready) begin
      head_split <= !pop;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && out_ready && !pop) begin
      split_haddr <= out_stop[11:0];
      split_boff  <= ready_end[11:0];
    end
  end

  // A dropped segment goes whole
  assign out_ctx = head.ctx;
  assign out_haddr = {head.haddr[HADDR_W-1:12], head_split ? split_haddr : head.haddr[11:0]};
  assign out_len = XLEN_W'((out_drop ? head_end : part_end) - 13'(part_boff));
  assign out_target = head.target;
  assign out_chunk = head.chunk;
  assign out_boff = part_boff;
  assign out_last = head.last && (out_drop || part_final);
  assign out_more = head.more;
  assign out_err = head.err;
  assign out_status = head.status;
  assign out_bytes = head.bytes;

  // The part's ends in its host page come from the stored segment's ends and skew, which keeps
  // the adds of the part's address and length off the write splitter's load
  assign out_stop = part_cut ? ready_end - head.skew : head.stop;
  assign out_end = part_cut ? ready_end + ~head.skew : head.last_byte;
  assign out_skew = head.skew[11:0];

  // A part's reads wait for every piece taken when it left. A 4 KiB block's tuple sits in
  // slot 0 but arrives with the block's last piece. The unit's data segments ahead of it leave
  // only once all eight pieces are taken, so the count at its release covers the tuple, where
  // its slot alone would not.
  assign out_need = head.free ? '0 : head_count;

  // The rest of a segment, or a stored next segment of the unit that follows on, lands with the
  // same packet or is in the firmware chunk, so the splitter may keep a burst open for it
  assign next_follows = (store_count > StoreCountW'(1)) && follows[PtrW'(head_ptr+1'b1)];
  assign out_join = !out_drop && head.bytes && (!part_final || next_follows);

  // Whether stored or not yet released, the head is known to follow on from the segment popped
  // before it, which lets the splitter keep that segment's write open
  assign out_mark = !store_empty && follows[head_ptr];

endmodule
