// Host write side: one ordered queue for data, CQE and interrupt writes on a single AXI ID.
module unv_dma_wr
  import unv_pkg::*;
  import unv_dma_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8,  // buffer words in flight, a power of two
    parameter int unsigned WRITES_MAX = 64  // writes awaiting B, a power of two
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             clear_next,
    input logic             hold_new,
    input logic [MPS_W-1:0] max_payload,

    // SEGMENTS, CONTROLLER TO HOST
    input  logic                              seg_valid,
    output logic                              seg_ready,
    input  logic            [      CTX_W-1:0] seg_ctx,
    input  logic            [    HADDR_W-1:0] seg_haddr,
    input  logic            [     XLEN_W-1:0] seg_len,
    input  unv_seg_target_e                   seg_target,
    input  logic            [    CHUNK_W-1:0] seg_chunk,
    input  logic            [           11:0] seg_boff,
    input  logic                              seg_last,
    input  logic                              seg_more,
    input  logic                              seg_err,
    input  logic                              seg_drop,
    input  logic                              seg_join,    // next piece of the unit follows on
    input  logic                              seg_mark,    // the head follows on
    input  logic                              seg_bytes,   // host bytes to write, unless dropped
    input  logic            [           12:0] seg_stop,    // page offset after the segment
    input  logic            [           12:0] seg_end,     // page offset of its last byte
    input  logic            [           11:0] seg_skew,    // buffer offset less page offset
    input  unv_status_t                       seg_status,
    input  logic            [BLK_IN_UNIT_W:0] seg_need,    // pieces landed before its reads

    // READ PIECES LANDED IN THE BUFFER
    input logic                   open_valid,
    input logic [    CHUNK_W-1:0] open_chunk,
    input logic                   land_valid,
    input logic [    CHUNK_W-1:0] land_chunk,
    input logic [BLK_IN_UNIT_W:0] land_count,

    // READ UNIT ISSUED: every write address of the request is in the ordered queue
    output logic               issued_valid,
    output logic [  CTX_W-1:0] issued_ctx,
    output logic [CHUNK_W-1:0] issued_chunk,
    output logic               issued_drained,

    // REQUEST DONE
    output logic                      done_valid,
    input  logic                      done_ready,
    output logic        [  CTX_W-1:0] done_ctx,
    output logic        [CHUNK_W-1:0] done_chunk,
    output unv_status_t               done_status,

    unv_hwr_if.dma   cqe_wr,
    unv_hwr_if.dma   irq_wr,
    unv_bufrd_if.src src_rd,
    unv_event_if.src evt,

    // AXI WRITE CHANNELS
    output logic [HADDR_W-1:0] awaddr,
    output logic [        7:0] awlen,
    output logic               awvalid,
    input  logic               awready,
    output logic [HDATA_W-1:0] wdata,
    output logic [HSTRB_W-1:0] wstrb,
    output logic               wlast,
    output logic               wvalid,
    input  logic               wready,
    input  logic [        1:0] bresp,
    input  logic               bvalid,
    output logic               bready,

    output logic busy
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned PieceQueueDepth = 16;  // a block's small end pieces queue up here
  localparam int unsigned JoinMax = 8;  // pieces a burst, never more than the W queue holds
  localparam int unsigned OpenW = $clog2(JoinMax);
  localparam int unsigned WritesW = $clog2(WRITES_MAX) + 1;

  // SINGLE-BEAT CLIENTS
  // A CQE enters the ordered queue in the cycle it is offered, to keep its address path short.
  // The interrupt write goes through a holding register.
  logic irq_held;
  logic irq_open;  // !irq_held outside the clear, for the ready
  logic [HADDR_W-1:0] irq_addr;
  logic [127:0] irq_data;
  logic [4:0] irq_len;
  logic take_cqe;
  logic take_irq;

  assign irq_wr.ready = irq_open;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      irq_held <= 1'b0;
    end else if (irq_wr.valid && irq_wr.ready) begin
      irq_held <= 1'b1;
    end else if (take_irq) begin
      irq_held <= 1'b0;
    end
  end

  // The held flag drops in the clear's last cycle, so the ready opens with it
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      irq_open <= 1'b0;
    end else if (clear) begin
      irq_open <= 1'b1;
    end else if (irq_wr.valid && irq_wr.ready) begin
      irq_open <= 1'b0;
    end else if (take_irq) begin
      irq_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (irq_wr.valid && irq_wr.ready) begin
      irq_addr <= irq_wr.addr;
      irq_data <= irq_wr.data;
      irq_len  <= irq_wr.len;
    end
  end

  // SEGMENT SPLITTER
  logic cur_active;
  logic [CTX_W-1:0] cur_ctx;
  logic [HADDR_W-1:0] cur_haddr;
  logic [XLEN_W-1:0] cur_left;
  logic cur_pi;
  logic [CHUNK_W-1:0] cur_chunk;
  logic [11:0] cur_boff;
  logic [12:0] cur_end;  // last byte of the segment, from the start of its page
  logic [12:0] cur_stop;  // the byte after it
  logic [11:0] cur_skew;  // buffer offset less the host page offset
  logic cur_last;
  logic cur_more;
  logic cur_err;
  logic cur_join;
  logic cur_bytes;  // pieces left to take: not failed, dropped, bit bucket or empty
  logic unit_drained;  // a segment of the request so far was dropped or failed
  unv_status_t cur_status;
  logic [BLK_IN_UNIT_W:0] cur_need;
  logic [7:0] mps_beats;
  logic burst_open;
  logic [7:0] open_limit_beat;
  logic [7:0] new_limit_beat;  // room of a burst opened at the segment's address
  logic [7:0] next_limit_beat;
  logic [7:0] limit_beat;  // end of the burst's room in beats of the page, at most 128
  logic ends_at_room;  // the segment ends on the last byte of the burst's room
  logic piece_final;
  logic piece_join;
  logic follower_marked;
  logic take_piece;
  logic take_close;  // error or empty segment: no write, only its report
  logic queues_room;

  // The endpoint sizes change only while the bus is idle, so they are taken a cycle late
  always_ff @(posedge clk) begin
    mps_beats <= 8'd4 << ((max_payload > 3'd5) ? 3'd5 : max_payload);
  end
  // A second segment waits in the next register, so a block's PI follows its data at once
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [HADDR_W-1:0]     haddr;
    logic [XLEN_W-1:0]      len;
    logic                   pi;
    logic [CHUNK_W-1:0]     chunk;
    logic [11:0]            boff;
    logic                   last;
    logic                   more;
    logic                   err;
    logic                   follow;
    logic                   bytes;
    logic [12:0]            stop;
    logic [12:0]            last_byte;
    logic [11:0]            skew;
    unv_status_t            status;
    logic [BLK_IN_UNIT_W:0] need;
  } split_seg_t;

  split_seg_t seg_in;
  split_seg_t next_seg;
  split_seg_t load_seg;
  logic next_valid;
  logic next_mark;  // the segment in the next register follows on from the current one
  logic cur_free;
  logic load_from_seg;
  logic load_from_next;

  assign seg_in = '{
          ctx: seg_ctx,
          haddr: seg_haddr,
          len: seg_len,
          pi: (seg_target == SEG_PI),
          chunk: seg_chunk,
          boff: seg_boff,
          last: seg_last,
          more: seg_more,
          err: seg_err,
          follow: seg_join,
          bytes: seg_bytes && !seg_drop,
          stop: seg_stop,
          last_byte: seg_end,
          skew: seg_skew,
          status: seg_status,
          need: seg_need
      };
  // The next register takes a segment in the cycle its own one moves on, so a unit's short
  // last segments reach the splitter one a cycle
  assign cur_free = !cur_active || (take_piece && piece_final) || take_close;
  assign load_from_next = next_valid && cur_free && !clear;
  assign seg_ready = (!next_valid || load_from_next) && !clear;
  assign load_from_seg = seg_valid && seg_ready && cur_free && !next_valid;
  assign load_seg = next_valid ? next_seg : seg_in;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_valid <= 1'b0;
    end else if (seg_valid && seg_ready && (!cur_free || next_valid)) begin
      next_valid <= 1'b1;
    end else if (load_from_next) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid && seg_ready && (!cur_free || next_valid)) begin
      next_seg  <= seg_in;
      next_mark <= seg_mark;
    end
  end

  // A burst may run from its first byte to the end of a beat the max payload size further on,
  // and no further than its 4 KiB page. A piece that opens a burst takes that room from its own
  // start, and a piece that joins one takes what the burst has left. The room of a new burst
  // is kept in a register and stepped with the address, from the load and from each cut.
  function automatic logic [7:0] room_limit(logic [7:0] start_beat, logic [7:0] beats);
    logic [7:0] limit;
    limit = start_beat + beats;
    return (limit > 8'd128) ? 8'd128 : limit;
  endfunction

  assign limit_beat = burst_open ? open_limit_beat : new_limit_beat;
  assign next_limit_beat = room_limit(
      (load_from_next || load_from_seg) ? 8'(load_seg.haddr[11:5]) : 8'(limit_beat[6:0]), mps_beats
  );

  // The segment's end is kept from its load and compared with the limit by its last beat,
  // which keeps an add and the room's length in bytes off these paths
  assign piece_final = (cur_left == '0) || (cur_end[12:5] < limit_beat);
  assign ends_at_room = (cur_end[4:0] == 5'd31) && (cur_end[12:5] >= limit_beat - 8'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_active <= 1'b0;
    end else if (load_from_next || load_from_seg) begin
      cur_active <= 1'b1;
    end else if ((take_piece && piece_final) || take_close) begin
      cur_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_from_next || load_from_seg) begin
      cur_ctx <= load_seg.ctx;
      cur_haddr <= load_seg.haddr;
      cur_left <= load_seg.len;
      cur_pi <= load_seg.pi;
      cur_chunk <= load_seg.chunk;
      cur_boff <= load_seg.boff;
      cur_end <= load_seg.last_byte;
      cur_stop <= load_seg.stop;
      cur_skew <= load_seg.skew;
      cur_last <= load_seg.last;
      cur_more <= load_seg.more;
      cur_err <= load_seg.err;
      cur_join <= load_seg.follow;
      cur_bytes <= load_seg.bytes;
      cur_status <= load_seg.status;
      cur_need <= load_seg.need;
    end else if (take_piece) begin
      // Only a piece cut at its room keeps the segment, so the next one starts at the limit.
      // The segment's stop and the buffer's skew from the host offset do not move along it.
      cur_haddr[11:0] <= {limit_beat[6:0], 5'd0};
      cur_left <= {cur_stop[12:5] - limit_beat, cur_stop[4:0]};
      cur_boff <= {cur_skew[11:5] + limit_beat[6:0], cur_skew[4:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (load_from_next || load_from_seg || take_piece) begin
      new_limit_beat <= next_limit_beat;
    end
  end

  // ORDERED QUEUE ENTRIES
  unv_dma_aw_t aw_in;
  unv_dma_aw_t aw_head;
  unv_dma_w_t w_in;
  unv_dma_w_t w_head;
  unv_dma_r_t r_in;
  unv_dma_r_t r_head;
  logic aw_full;
  logic aw_empty;
  logic w_full;
  logic w_empty;
  logic r_full;
  logic r_empty;
  logic aw_push;
  logic w_push;
  logic r_push;
  logic aw_pop;
  logic aw_load_ok;
  logic aw_direct;
  logic w_pop;
  logic r_pop;

  // JOINED BURSTS
  // A segment's last piece stays open for the next piece of its unit when that one is known to
  // be host-contiguous and is already held, and the burst has room left. The burst's address
  // is queued with the piece that closes it. A unit's last piece always closes.
  logic [HADDR_W-1:0] open_start;
  logic [OpenW-1:0] open_pieces;
  logic [6:0] open_end_beat;
  logic open_full;  // the open burst's last beat is whole
  logic take_flush;  // the next piece was dropped: close the open burst on its own
  logic [HADDR_W-1:0] burst_start;
  logic [11:0] final_end_byte;  // last byte of the segment, inside its 4 KiB page
  logic [6:0] piece_end_beat;
  logic [7:0] piece_burst_len;
  logic [7:0] final_burst_len;  // the burst's length if the piece ends its segment
  logic [7:0] room_burst_len;  // the burst's length if the piece ends at the room
  logic [7:0] open_room_len;
  logic [7:0] flush_burst_len;

  // A CQE waits while the splitter holds pieces, which may belong to its own command
  logic cur_pieces;
  logic split_busy;

  assign queues_room = !aw_full && !w_full && !r_full && !clear;
  // A piece cut at its room leaves bytes behind, so the flag from the load holds for the segment
  assign cur_pieces = cur_active && cur_bytes;
  assign split_busy = cur_pieces || next_valid || burst_open;
  assign cqe_wr.ready = queues_room && !split_busy;
  assign take_cqe = cqe_wr.valid && cqe_wr.ready;
  assign take_irq = queues_room && !take_cqe && irq_held && !burst_open;
  assign take_piece = queues_room && (!irq_held || burst_open) && cur_pieces;
  assign take_close = queues_room && !take_cqe && (!irq_held || burst_open) && cur_active &&
      !cur_bytes;
  assign take_flush = take_close && burst_open;

  // The segment after the current one is in the next register, or is the head of rel, or is
  // not stored yet and then cannot be waited for
  assign follower_marked = next_valid ? next_mark : seg_mark;
  assign piece_join = piece_final && (cur_join || follower_marked) && !ends_at_room &&
      (open_pieces != OpenW'(JoinMax - 1));
  assign burst_start = burst_open ? open_start : cur_haddr;
  // A piece ends at its segment's end or at the end of its burst's room, and both are found
  // without its length, which keeps the address queue's input short
  assign final_end_byte = cur_end[11:0];
  assign piece_end_beat = piece_final ? final_end_byte[11:5] : 7'(limit_beat - 8'd1);
  // Both lengths are found from their own operands, so that synthesis does not share one
  // subtractor behind the select by piece_final. A burst's room length is kept while it is open.
  assign final_burst_len = burst_open ? 8'(final_end_byte[11:5] - open_start[11:5]) :
      8'((13'(cur_haddr[4:0]) + cur_left - 13'd1) >> 5);
  assign room_burst_len = burst_open ? open_room_len : limit_beat - 8'(cur_haddr[11:5]) - 8'd1;
  assign piece_burst_len = piece_final ? final_burst_len : room_burst_len;
  assign flush_burst_len = 8'(open_end_beat - open_start[11:5]) + 8'(open_full);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      burst_open  <= 1'b0;
      open_pieces <= '0;
    end else if (take_piece && piece_join) begin
      burst_open  <= 1'b1;
      open_pieces <= open_pieces + 1'b1;
    end else if (take_piece || take_flush) begin
      burst_open  <= 1'b0;
      open_pieces <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_piece && piece_join) begin
      open_start <= burst_start;
      open_limit_beat <= limit_beat;
      open_room_len <= room_burst_len;
      open_end_beat <= piece_end_beat;
      open_full <= (final_end_byte[4:0] == 5'd31);
    end
  end

  logic [12:0] host_end;
  logic [7:0] src_last_word;
  logic [4:0] single_end;
  logic [HADDR_W-1:0] single_addr;
  logic [4:0] single_len;

  assign single_addr = take_cqe ? cqe_wr.addr : irq_addr;
  assign single_len  = take_cqe ? cqe_wr.len : irq_len;
  // The piece's last host byte and last buffer word are found without its length, as its end
  // beat is. A piece cut at its burst's room ends on the last byte of the beat before the limit.
  logic [7:0] room_beats;

  assign room_beats = limit_beat - 8'(cur_haddr[11:5]);

  always_comb begin
    if (piece_final) begin
      host_end = 13'(cur_haddr[4:0]) + 13'(cur_left) - 13'd1;
      src_last_word = 8'((13'(cur_boff[4:0]) + 13'(cur_left) - 13'd1) >> 5);
    end else begin
      host_end = {room_beats - 8'd1, 5'd31};
      src_last_word = room_beats - 8'(cur_boff[4:0] <= cur_haddr[4:0]);
    end
  end
  assign single_end = single_addr[4:0] + single_len - 5'd1;

  always_comb begin
    aw_push = take_cqe || take_irq || (take_piece && !piece_join) || take_flush;
    w_push = take_cqe || take_irq || take_piece || take_flush;
    r_push = take_piece || (take_close && cur_last && !cur_more);

    aw_in.addr = (take_cqe || take_irq) ? single_addr : burst_start;
    aw_in.len = (take_cqe || take_irq) ? 8'd0 : (take_flush ? flush_burst_len : piece_burst_len);

    w_in.single = take_cqe || take_irq || take_flush;
    w_in.irq = !take_cqe && !take_flush;
    w_in.flush = take_flush;
    w_in.close = !take_piece || !piece_join;
    w_in.data = take_cqe ? cqe_wr.data : irq_data;
    w_in.bytes = single_len;
    w_in.host_lane = (take_cqe || take_irq) ? single_addr[4:0] : cur_haddr[4:0];
    w_in.src_lane = cur_boff[4:0];
    w_in.end_lane = (take_cqe || take_irq) ? single_end : host_end[4:0];
    w_in.last_beat = (take_cqe || take_irq) ? 8'd0 : host_end[12:5];
    w_in.last_word = src_last_word;

    r_in.words = take_piece;
    r_in.pi = cur_pi;
    r_in.addr = cur_pi ? BUF_WADDR_W'({cur_chunk, cur_boff[5]}) : {cur_chunk, cur_boff[11:5]};
    r_in.last_word = src_last_word;
    r_in.done = (take_close || (piece_final && cur_last)) && !cur_more;
    r_in.ctx = cur_ctx;
    r_in.chunk = cur_chunk;
    r_in.status = cur_err ? cur_status : STATUS_OK;
    r_in.need = cur_need;
  end

  // ISSUED REPORT
  // A read unit counts as issued once its last segment is in the splitter: the splitter keeps
  // CQEs out of the ordered queue until it has pushed every piece it holds. A request split
  // in pieces reports at the end of its last piece, and only that piece counts as drained.
  logic unit_end;
  logic seg_take;
  logic seg_skip;

  assign seg_take = seg_valid && seg_ready;
  assign seg_skip = seg_drop || seg_err;
  assign unit_end = seg_last && !seg_more;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      issued_valid <= 1'b0;
    end else begin
      issued_valid <= seg_take && unit_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      unit_drained <= 1'b0;
    end else if (seg_take) begin
      unit_drained <= !seg_last && (unit_drained || seg_skip);
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take && unit_end) begin
      issued_ctx <= seg_ctx;
      issued_chunk <= seg_chunk;
      issued_drained <= unit_drained || seg_skip;
    end
  end

  unv_fifo #(
      .WIDTH($bits(unv_dma_aw_t)),
      .DEPTH(QueueDepth)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(aw_push && !aw_direct),
      .push_data(aw_in),
      .pop(aw_pop),
      .head(aw_head),
      .empty(aw_empty),
      .full(aw_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  unv_fifo #(
      .WIDTH($bits(unv_dma_w_t)),
      .DEPTH(PieceQueueDepth)
  ) u_w_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(w_push),
      .push_data(w_in),
      .pop(w_pop),
      .head(w_head),
      .empty(w_empty),
      .full(w_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  unv_fifo #(
      .WIDTH($bits(unv_dma_r_t)),
      .DEPTH(PieceQueueDepth)
  ) u_r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(r_push),
      .push_data(r_in),
      .pop(r_pop),
      .head(r_head),
      .empty(r_empty),
      .full(r_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // WRITE ADDRESS
  logic [WritesW-1:0] writes_out;
  logic aw_take;

  assign aw_take = awvalid && awready;
  assign aw_load_ok = (!awvalid || awready) && !hold_new && !clear &&
      (writes_out < WritesW'(WRITES_MAX - 1));
  assign aw_pop = !aw_empty && aw_load_ok;

  // An address offered to an empty queue goes straight to the AW register
  assign aw_direct = aw_push && aw_empty && aw_load_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else if (!awvalid || awready) begin
      awvalid <= aw_pop || aw_direct;
    end
  end

  // The queue's emptiness picks the source, so the late push only enables the load
  always_ff @(posedge clk) begin
    if (aw_pop || aw_direct) begin
      awaddr <= aw_empty ? aw_in.addr : aw_head.addr;
      awlen  <= aw_empty ? aw_in.len : aw_head.len;
    end
  end

  // BUFFER READS
  logic data_pop;
  logic data_empty;
  logic [HDATA_W-1:0] data_head;

  unv_dma_wr_src #(
      .DATA_DEPTH(DATA_DEPTH)
  ) u_src (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .clear_next (clear_next),
      .open_valid (open_valid),
      .open_chunk (open_chunk),
      .land_valid (land_valid),
      .land_chunk (land_chunk),
      .land_count (land_count),
      .r_empty    (r_empty),
      .r_head     (r_head),
      .r_pop      (r_pop),
      .src_rd     (src_rd),
      .data_empty (data_empty),
      .data_head  (data_head),
      .data_pop   (data_pop),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .done_ctx   (done_ctx),
      .done_chunk (done_chunk),
      .done_status(done_status)
  );

  // W BEATS
  logic [WritesW-1:0] aw_ahead;  // addresses sent whose bursts have not started their last piece

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead <= '0;
    end else begin
      aw_ahead <= aw_ahead + WritesW'(aw_take) - WritesW'(w_pop && w_head.close);
    end
  end

  unv_dma_wbeat u_wbeat (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .burst_valid  (!w_empty && (aw_ahead != '0)),
      .burst_entry  (w_head),
      .burst_pop    (w_pop),
      .word_valid   (!data_empty),
      .word         (data_head),
      .word_pop     (data_pop),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .wvalid       (wvalid),
      .wready       (wready),
      .cqe_beat_done(cqe_wr.beat_done),
      .irq_beat_done(irq_wr.beat_done)
  );

  // WRITE RESPONSES
  unv_dma_bresp #(
      .WRITES_MAX(WRITES_MAX)
  ) u_bresp (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_next(clear_next),
      .aw_take   (aw_take),
      .aw_addr   (awaddr),
      .bresp     (bresp),
      .bvalid    (bvalid),
      .bready    (bready),
      .writes_out(writes_out),
      .evt       (evt)
  );

  // Only writes whose address has been offered count for the reset drain: work still queued
  // is never started while new requests are held, and the clear drops it.
  assign busy = (writes_out != '0) || awvalid;

endmodule
