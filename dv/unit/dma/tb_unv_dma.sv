// Unit testbench of unv_dma with byte-level host memory and buffer models.
module tb_unv_dma;
  import unv_pkg::*;

  localparam int unsigned NumTags = 128;
  localparam int unsigned NumChunks = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [HID_W-1:0] awid;
  logic [HADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [HDATA_W-1:0] wdata;
  logic [HSTRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [HID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [HID_W-1:0] arid;
  logic [HADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [HID_W-1:0] rid;
  logic [HDATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [MPS_W-1:0] max_payload;
  logic [MPS_W-1:0] max_read_req;
  logic bus_master_en;

  unv_ctrl_if ctrl ();
  unv_rd_if #(.TAG_W(FTAG_W)) fetch_rd ();
  unv_rd_if #(.TAG_W(LTAG_W)) list_rd ();
  unv_seg_if seg ();
  unv_xdone_if xdone ();
  unv_blkchk_if blkchk ();
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_hwr_if cqe_wr ();
  unv_hwr_if irq_wr ();
  unv_event_if evt ();

  unv_dma #(
      .NUM_RTAGS(NumTags)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_host_awid     (awid),
      .m_host_awaddr   (awaddr),
      .m_host_awlen    (awlen),
      .m_host_awsize   (awsize),
      .m_host_awburst  (awburst),
      .m_host_awvalid  (awvalid),
      .m_host_awready  (awready),
      .m_host_wdata    (wdata),
      .m_host_wstrb    (wstrb),
      .m_host_wlast    (wlast),
      .m_host_wvalid   (wvalid),
      .m_host_wready   (wready),
      .m_host_bid      (bid),
      .m_host_bresp    (bresp),
      .m_host_bvalid   (bvalid),
      .m_host_bready   (bready),
      .m_host_arid     (arid),
      .m_host_araddr   (araddr),
      .m_host_arlen    (arlen),
      .m_host_arsize   (arsize),
      .m_host_arburst  (arburst),
      .m_host_arvalid  (arvalid),
      .m_host_arready  (arready),
      .m_host_rid      (rid),
      .m_host_rdata    (rdata),
      .m_host_rresp    (rresp),
      .m_host_rlast    (rlast),
      .m_host_rvalid   (rvalid),
      .m_host_rready   (rready),
      .ep_max_payload  (max_payload),
      .ep_max_read_req (max_read_req),
      .ep_bus_master_en(bus_master_en),
      .ctrl            (ctrl.dma),
      .fetch_rd        (fetch_rd.dma),
      .list_rd         (list_rd.dma),
      .seg             (seg.dma),
      .xdone           (xdone.dma),
      .blkchk          (blkchk.dma),
      .land_wr         (land_wr.src),
      .src_rd          (src_rd.src),
      .cqe_wr          (cqe_wr.dma),
      .irq_wr          (irq_wr.dma),
      .evt             (evt.src)
  );

  // SETTINGS
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned cycle = 0;
  int unsigned num_requests;
  int unsigned errors = 0;
  int unsigned failed_reports = 0;
  int unsigned events_seen = 0;
  int unsigned inject_errors;
  int unsigned evt_slow;  // events taken rarely and write errors often, so B waits for room
  int unsigned b_held = 0;
  int unsigned perf;  // throughput run: no backpressure, 600-cycle host latency
  int unsigned join_run;  // reads only, each landing once its segments are queued
  int unsigned pieces;  // some requests sent in pieces, with later requests between them
  longint unsigned aw_count = 0;
  longint unsigned expected_aws = 0;
  longint unsigned c2h_pieces = 0;  // pieces cut at max-payload windows, before joining
  longint unsigned flush_count = 0;
  longint unsigned span_bursts = 0;  // expected bursts holding block data, PI and data again
  longint unsigned pi_bursts = 0;  // expected bursts joining separate-metadata PI pieces
  int unsigned burst_beats[longint unsigned];  // expected bursts of a join run by address
  longint unsigned perf_start = 0;
  longint unsigned perf_end = 0;
  longint unsigned h2c_bytes = 0;
  longint unsigned c2h_bytes = 0;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string text);
    $error("%s", text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // HOST MEMORY: reads see a fixed pattern, writes go to an image
  function automatic logic [7:0] pattern(longint unsigned addr);
    logic [63:0] x;
    x = addr * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[15:8];
  endfunction

  logic [7:0] host_image[longint unsigned];
  int unsigned host_seq[longint unsigned];  // W beat number of the last write to a byte
  bit poisoned[longint unsigned];  // 4 KiB pages whose reads fail
  logic [7:0] expect_host[longint unsigned];

  // BUFFER MODEL
  logic [7:0] buf_data[NumChunks*4096];
  logic [7:0] buf_pi[NumChunks*64];

  // REQUESTS
  typedef struct {
    int unsigned id;
    unv_dir_e dir;
    int unsigned ctx;
    int unsigned chunk;
    bit err;
    unv_status_t err_status;
    longint unsigned haddr[$];
    int unsigned len[$];
    bit pi[$];
    bit discard[$];  // bit bucket, controller-to-host only
    int unsigned boff[$];
    int unsigned fail_piece;  // controller to host: 512 B block whose check fails, 0 for none
    bit whole;  // controller to host: one 4 KiB block, checked once at its end
    int unsigned from;  // first segment still to send, past the earlier pieces
  } request_t;

  request_t pending[$];
  bit hold_forced = 1'b0;  // a phase holds new requests itself
  request_t open_queue[$];
  request_t check_queue[$];
  bit opened[int unsigned];
  bit issued_seen[int unsigned];
  bit maybe_host[longint unsigned];  // bytes a failed read may leave unwritten
  bit forbid_host[longint unsigned];  // bytes of a failed read's failed and later pieces
  int unsigned drained_count = 0;
  bit checks_done[int unsigned];  // read unit: every block strobe given
  int unsigned landing_wait[int unsigned];  // read unit reported, its strobes still coming
  int unsigned issued_count = 0;
  bit cut_word[NumChunks][128];  // words holding a segment's first or last byte
  request_t to_send[$];
  bit segs_queued[int unsigned];
  bit chunk_busy[NumChunks];
  int unsigned next_id = 0;
  int unsigned done_count = 0;
  int unsigned sent_count = 0;
  int unsigned pieces_sent = 0;
  int unsigned data_last_seq[int unsigned];  // request id to last W beat of its data

  // Before the request: fill the chunk, remember what must stay
  logic [7:0] chunk_before[NumChunks][4096];
  logic [7:0] pi_before[NumChunks][64];

  function automatic unv_status_t read_status(request_t r);
    if (r.err) return r.err_status;
    foreach (r.haddr[i]) begin
      if (poisoned.exists(
              r.haddr[i] >> 12
          ) || poisoned.exists(
              (r.haddr[i] + r.len[i] - 1) >> 12
          )) begin
        return mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      end
    end
    return STATUS_OK;
  endfunction

  // Segment shapes: extended LBA blocks, separate metadata, or scattered pieces
  longint unsigned host_cursor = 64'h0000_0100_0000_0000;

  function automatic longint unsigned host_region(int unsigned bytes);
    longint unsigned base;
    base = host_cursor + rnd(0, 1023) * 4;
    host_cursor = (base + bytes + 8192) & ~64'hFFF;
    if (rnd(0, 7) == 0) host_cursor += 64'h0000_0040_0000_0000;
    return base;
  endfunction

  // Add host range to the request, cut at host pages as the walker does
  function automatic void add_piece(inout request_t r, input longint unsigned haddr,
                                    input int unsigned len, input bit pi, input int unsigned boff);
    while (len > 0) begin
      int unsigned part;
      part = 4096 - int'(haddr & 64'hFFF);
      if (part > len) part = len;
      r.haddr.push_back(haddr);
      r.len.push_back(part);
      r.pi.push_back(pi);
      r.discard.push_back(1'b0);
      r.boff.push_back(boff);
      haddr += part;
      boff += part;
      len -= part;
    end
  endfunction

  function automatic request_t make_request(int unsigned chunk);
    request_t r;
    int unsigned shape;
    int unsigned blocks;
    longint unsigned h;
    r.id = next_id++;
    r.dir = join_run ? DIR_C2H : perf ? unv_dir_e'(r.id % 2) : unv_dir_e'(rnd(0, 1));
    r.ctx = r.id % 1024;
    r.fail_piece = 0;
    r.whole = !perf && rnd(0, 4) == 0;
    r.from = 0;
    r.chunk = chunk;
    r.err = !perf && (rnd(0, 40) == 0);
    r.err_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
    shape = perf ? 0 : join_run ? 3'(rnd(0, 1)) * 3'd4 : rnd(0, 4);
    if (r.err) return r;
    // The firmware chunk is not checked by the read stream, so its units never fail there
    if (r.dir == DIR_C2H && chunk != FW_CHUNK && inject_errors && rnd(0, 11) == 0) begin
      r.fail_piece = rnd(1, 8);
    end
    case (shape)
      0: begin
        // Extended LBA: each block's data, its PI, then the next block
        blocks = perf ? 8 : rnd(1, 8);
        h = host_region(blocks * 520);
        for (int unsigned b = 0; b < blocks; b++) begin
          add_piece(r, h + b * 520, 512, 1'b0, b * 512);
          add_piece(r, h + b * 520 + 512, 8, 1'b1, b * 8);
        end
      end
      1: begin
        // Separate metadata after the data
        blocks = rnd(1, 8);
        h = host_region(blocks * 512);
        add_piece(r, h, blocks * 512, 1'b0, 0);
        h = host_region(blocks * 8);
        add_piece(r, h, blocks * 8, 1'b1, 0);
      end
      4: begin
        // Separate metadata cut per block, as a metadata SGL of 8-byte descriptors gives it
        blocks = rnd(1, 8);
        h = host_region(blocks * 512);
        add_piece(r, h, blocks * 512, 1'b0, 0);
        h = host_region(blocks * 8);
        for (int unsigned b = 0; b < blocks; b++) add_piece(r, h + b * 8, 8, 1'b1, b * 8);
      end
      2: begin
        // One 4 KiB block, PI not carried
        h = host_region(4096);
        add_piece(r, h, 4096, 1'b0, 0);
      end
      default: begin
        // Scattered misaligned pieces at rising buffer offsets
        int unsigned boff;
        boff = rnd(0, 64);
        while (boff < 4000 && r.haddr.size() < 12) begin
          int unsigned len;
          len = rnd(1, 700);
          if (boff + len > 4096) len = 4096 - boff;
          h = host_region(len);
          h = h + rnd(0, 3);
          add_piece(r, h, len, 1'b0, boff);
          if (r.dir == DIR_C2H && rnd(0, 4) == 0) r.discard[$] = 1'b1;
          boff += len + rnd(0, 100);
        end
      end
    endcase
    // With pieces, a host read fails in the first page of one request in eight, so that an
    // earlier piece fails often enough
    if (pieces && inject_errors && r.dir == DIR_H2C && !r.err && r.haddr.size() > 1 &&
        rnd(0, 7) == 0) begin
      poisoned[r.haddr[0]>>12] = 1'b1;
    end
    return r;
  endfunction

  // SEGMENT DRIVER
  // A request sent in pieces ends each piece but the last with more set, and the rest goes
  // back to the end of the send queue after a while, behind whatever was queued meanwhile.
  task automatic send_rest(request_t r);
    repeat (rnd(10, 400)) @(negedge clk);
    to_send.push_back(r);
  endtask

  task automatic drive_segments();
    forever begin
      request_t r;
      int unsigned stop;
      while (to_send.size() == 0) @(negedge clk);
      r = to_send.pop_front();
      // A read unit's segments follow the opening of its packet
      while (r.dir == DIR_C2H && !opened.exists(r.id)) @(negedge clk);
      stop = r.err ? 1 : r.haddr.size();
      if (pieces && !r.err && stop - r.from >= 2 && rnd(0, 1) == 0) stop = rnd(r.from + 1, stop - 1);
      for (int i = r.from; i < stop; i++) begin
        seg.valid = 1'b1;
        seg.ctx = CTX_W'(r.ctx);
        seg.dir = r.dir;
        seg.chunk = CHUNK_W'(r.chunk);
        seg.err = r.err;
        seg.status = r.err ? r.err_status : STATUS_OK;
        seg.last = r.err || (i == stop - 1);
        seg.more = !r.err && (i == stop - 1) && (stop != r.haddr.size());
        seg.haddr = r.err ? 64'd0 : r.haddr[i];
        seg.len = r.err ? '0 : XLEN_W'(r.len[i]);
        seg.target = r.err ? SEG_DATA : r.discard[i] ? SEG_DISCARD : r.pi[i] ? SEG_PI : SEG_DATA;
        seg.boff = r.err ? '0 : 12'(r.boff[i]);
        forever begin
          bit taken;
          @(posedge clk);
          taken = seg.ready;
          @(negedge clk);
          if (taken) break;
        end
        seg.valid = 1'b0;
        if (!perf && rnd(0, 3) == 0) repeat (rnd(1, 3)) @(negedge clk);
      end
      if (!r.err && stop != r.haddr.size()) begin
        request_t rest;
        rest = r;
        rest.from = stop;
        pieces_sent++;
        fork
          send_rest(rest);
        join_none
      end else begin
        segs_queued[r.id] = 1'b1;
        sent_count++;
      end
    end
  endtask

  // Bursts of a read when every segment is queued before its data lands. A burst may run from its
  // first byte to the end of the beat the max payload size further on, within its 4 KiB page. A
  // segment's first piece joins the burst before it when the two are host-contiguous, the burst
  // has room left, and it holds fewer than eight pieces.
  function automatic void count_bursts(request_t r);
    longint unsigned mps;
    longint unsigned open_end;
    longint unsigned open_start;
    longint unsigned open_limit;
    int unsigned open_pieces;
    int unsigned kinds;  // 1 data, 2 data then PI, 3 data, PI and data again
    mps = bytes_of(max_payload);
    open_pieces = 0;
    open_end = 0;
    open_start = 0;
    open_limit = 0;
    kinds = 0;
    foreach (r.haddr[s]) begin
      longint unsigned addr;
      longint unsigned left;
      if (r.discard[s]) begin
        open_pieces = 0;
        continue;
      end
      addr = r.haddr[s];
      left = r.len[s];
      while (left > 0) begin
        longint unsigned part;
        bit joins;
        joins = open_pieces != 0 && open_pieces < 8 && addr == open_end && addr < open_limit;
        if (!joins) begin
          open_limit = (addr & ~64'h1F) + mps;
          if (open_limit > (addr | 64'hFFF) + 1) open_limit = (addr | 64'hFFF) + 1;
        end
        part = open_limit - addr;
        if (part > left) part = left;
        c2h_pieces++;
        if (joins) begin
          open_pieces++;
          if (kinds == 1 && r.pi[s]) kinds = 2;
          if (kinds == 2 && !r.pi[s]) begin
            kinds = 3;
            span_bursts++;
          end
          if (kinds == 0 && open_pieces == 2) pi_bursts++;
        end else begin
          expected_aws++;
          open_pieces = 1;
          open_start = addr;
          kinds = r.pi[s] ? 0 : 1;
        end
        addr += part;
        left -= part;
        open_end = addr;
        burst_beats[open_start] = int'(((open_end - 1) >> 5) - (open_start >> 5)) + 1;
      end
    end
  endfunction

  // Issue a request: prepare the chunk and the expectations
  task automatic issue_request();
    request_t r;
    int unsigned chunk;
    forever begin
      int unsigned start;
      bit found;
      start = rnd(0, NumChunks - 1);
      found = 1'b0;
      for (int k = 0; k < NumChunks && !found; k++) begin
        chunk = (start + k) % NumChunks;
        found = !chunk_busy[chunk];
      end
      if (found) break;
      @(negedge clk);
    end
    chunk_busy[chunk] = 1'b1;
    r = make_request(chunk);
    for (int i = 0; i < 4096; i++) begin
      buf_data[chunk*4096+i] = 8'($urandom);
      chunk_before[chunk][i] = buf_data[chunk*4096+i];
    end
    for (int i = 0; i < 64; i++) begin
      buf_pi[chunk*64+i]  = 8'($urandom);
      pi_before[chunk][i] = buf_pi[chunk*64+i];
    end
    if (r.dir == DIR_C2H && !r.err) begin
      foreach (r.haddr[s]) begin
        for (int unsigned i = 0; i < (r.discard[s] ? 0 : r.len[s]); i++) begin
          expect_host[r.haddr[s]+i] = r.pi[s] ? buf_pi[chunk*64+r.boff[s]+i] :
              buf_data[chunk*4096+r.boff[s]+i];
          if (r.fail_piece != 0) begin
            int unsigned piece;
            piece = r.pi[s] ? (r.boff[s] + i) / 8 + 1 : (r.boff[s] + i) / 512 + 1;
            maybe_host[r.haddr[s]+i] = 1'b1;
            // Pieces landed before the failed check may be written, later ones never
            if (!r.whole && piece > r.fail_piece) forbid_host[r.haddr[s]+i] = 1'b1;
          end
        end
      end
    end
    for (int w = 0; w < 128; w++) cut_word[chunk][w] = 1'b0;
    foreach (r.haddr[s]) begin
      if (!r.pi[s]) begin
        cut_word[chunk][r.boff[s]/32] = 1'b1;
        cut_word[chunk][(r.boff[s]+r.len[s]-1)/32] = 1'b1;
      end
    end
    if (r.dir == DIR_C2H && !r.err) count_bursts(r);
    pending.push_back(r);
    to_send.push_back(r);
    if (r.dir == DIR_C2H) begin
      open_queue.push_back(r);
      check_queue.push_back(r);
    end
  endtask

  // READ STREAM: packet opens and block-checked strobes, one packet at a time as the FTL
  // stream gives them. A failed piece is followed by the rest of the packet's strobes.

  // Pieces taken by the buffer and not yet landed, and the pieces of each chunk landed
  typedef struct {
    int unsigned     chunk;
    int unsigned     count;
    longint unsigned due;
  } land_t;

  land_t land_queue[$];
  int unsigned landed_pieces[NumChunks];

  always @(negedge clk) begin
    blkchk.land_valid = 1'b0;
    if (blkchk.open_valid) landed_pieces[blkchk.open_chunk] = 0;
    if (land_queue.size() != 0 && land_queue[0].due <= cycle) begin
      land_t item;
      item = land_queue.pop_front();
      blkchk.land_valid = 1'b1;
      blkchk.land_chunk = CHUNK_W'(item.chunk);
      blkchk.land_count = (BLK_IN_UNIT_W + 1)'(item.count);
      landed_pieces[item.chunk] = item.count;
    end
  end

  task automatic drive_opens();
    forever begin
      request_t r;
      while (open_queue.size() == 0) @(negedge clk);
      r = open_queue.pop_front();
      xdone.open_valid = 1'b1;
      xdone.open_ctx = CTX_W'(r.ctx);
      blkchk.open_valid = 1'b1;
      blkchk.open_chunk = CHUNK_W'(r.chunk);
      @(negedge clk);
      xdone.open_valid = 1'b0;
      blkchk.open_valid = 1'b0;
      opened[r.id] = 1'b1;
    end
  endtask

  task automatic drive_checks();
    forever begin
      request_t r;
      while (check_queue.size() == 0) @(negedge clk);
      r = check_queue.pop_front();
      while (!opened.exists(r.id)) @(negedge clk);
      while (join_run && !segs_queued.exists(r.id)) @(negedge clk);
      // The buffer takes pieces one by one. A 512 B block is checked the cycle after it is
      // taken, a 4 KiB block the cycle after its last piece. Each piece lands in the RAM a few
      // cycles after it is taken, in order.
      for (int unsigned k = 1; k <= 8; k++) begin
        land_t item;
        repeat (perf ? 3 : rnd(0, 24)) @(negedge clk);
        blkchk.taken_valid = 1'b1;
        blkchk.taken_chunk = CHUNK_W'(r.chunk);
        blkchk.taken_count = (BLK_IN_UNIT_W + 1)'(k);
        item.chunk = r.chunk;
        item.count = k;
        item.due = cycle + (perf ? 2 : rnd(1, 8));
        if (land_queue.size() != 0 && land_queue[$].due >= item.due)
          item.due = land_queue[$].due + 1;
        land_queue.push_back(item);
        @(negedge clk);
        blkchk.taken_valid = 1'b0;
        if (!r.whole || k == 8) begin
          blkchk.blk_valid = 1'b1;
          blkchk.blk_ctx = CTX_W'(r.ctx);
          blkchk.blk_chunk = CHUNK_W'(r.chunk);
          blkchk.blk_ok = !(r.fail_piece != 0 && (r.whole || k == r.fail_piece));
          @(negedge clk);
          blkchk.blk_valid = 1'b0;
        end
      end
      while (landed_pieces[r.chunk] != 8) @(negedge clk);
      checks_done[r.id] = 1'b1;
      if (landing_wait.exists(r.id)) begin
        chunk_busy[landing_wait[r.id]] = 1'b0;
        landing_wait.delete(r.id);
      end
    end
  endtask

  // ISSUE REPORTS: once for every read unit, before its buffer reads are reported
  always @(posedge clk) begin
    if (rst_n && xdone.issued_valid) begin
      int found;
      found = -1;
      foreach (pending[i]) begin
        if (pending[i].chunk == xdone.issued_chunk && pending[i].dir == DIR_C2H) found = i;
      end
      if (found < 0) begin
        fail($sformatf("writes issued for chunk %0d with no read unit", xdone.issued_chunk));
      end else if (issued_seen.exists(pending[found].id)) begin
        fail($sformatf("request %0d issued twice", pending[found].id));
      end else begin
        issued_seen[pending[found].id] = 1'b1;
        issued_count++;
        if (xdone.issued_drained && pending[found].fail_piece != 0) drained_count++;
        if (xdone.issued_ctx != CTX_W'(pending[found].ctx))
          fail($sformatf("request %0d issued with ctx %0d", pending[found].id, xdone.issued_ctx));
        if (xdone.issued_drained != pending[found].err && pending[found].fail_piece == 0)
          fail($sformatf(
               "request %0d issued with drained %0d", pending[found].id, xdone.issued_drained));
      end
    end
  end

  // FAILED READS TOLD: counted by context, each failed host read must be told before its report
  int unsigned told[int unsigned];

  always @(posedge clk) begin
    if (rst_n && seg.fail_valid) begin
      if (!told.exists(seg.fail_ctx)) told[seg.fail_ctx] = 0;
      told[seg.fail_ctx]++;
    end
  end

  // XDONE CHECKER
  always @(posedge clk) begin
    if (rst_n && xdone.valid) begin
      int found;
      found = -1;
      foreach (pending[i]) begin
        if (pending[i].chunk == xdone.chunk && pending[i].dir == xdone.dir) found = i;
      end
      if (found < 0) begin
        fail($sformatf("xdone for chunk %0d dir %0d with no request", xdone.chunk, xdone.dir));
      end else begin
        request_t r;
        unv_status_t want;
        r = pending[found];
        want = read_status(r);
        if (r.dir == DIR_C2H) want = r.err ? r.err_status : STATUS_OK;
        if (xdone.ctx != r.ctx) fail($sformatf("xdone ctx %0d, expected %0d", xdone.ctx, r.ctx));
        if (xdone.status != want) begin
          fail($sformatf("request %0d xdone status %h, expected %h", r.id, xdone.status, want));
        end
        if (r.dir == DIR_H2C && want == STATUS_OK) check_landed(r);
        if (r.dir == DIR_H2C && !r.err && want != STATUS_OK && r.chunk != FW_CHUNK &&
            !(told.exists(r.ctx) && told[r.ctx] != 0)) begin
          fail($sformatf("request %0d failed a host read that was never told", r.id));
        end
        if (r.dir == DIR_C2H && !issued_seen.exists(r.id))
          fail($sformatf("request %0d reported before its writes were issued", r.id));
        if (want != STATUS_OK) failed_reports++;
        foreach (r.len[s]) begin
          if (r.dir == DIR_H2C) h2c_bytes += r.len[s];
          else c2h_bytes += r.len[s];
        end
        perf_end = cycle;
        // A read chunk goes back only once its packet has landed
        if (r.dir == DIR_C2H) begin
          if (checks_done.exists(r.id)) chunk_busy[r.chunk] = 1'b0;
          else landing_wait[r.id] = r.chunk;
        end else begin
          chunk_busy[r.chunk] = 1'b0;
        end
        pending.delete(found);
        done_count++;
      end
    end
  end

  // Every targeted byte holds host data, every other byte of the chunk is unchanged
  task automatic check_landed(request_t r);
    logic [7:0] want_data[4096];
    logic [7:0] want_pi[64];
    int bad;
    bad = 0;
    for (int i = 0; i < 4096; i++) want_data[i] = chunk_before[r.chunk][i];
    for (int i = 0; i < 64; i++) want_pi[i] = pi_before[r.chunk][i];
    foreach (r.haddr[s]) begin
      for (int unsigned i = 0; i < r.len[s]; i++) begin
        if (r.pi[s]) want_pi[r.boff[s]+i] = pattern(r.haddr[s] + i);
        else want_data[r.boff[s]+i] = pattern(r.haddr[s] + i);
      end
    end
    for (int i = 0; i < 4096; i++) begin
      if (buf_data[r.chunk*4096+i] != want_data[i] && bad == 0) begin
        foreach (r.haddr[s]) begin
          $display("  segment %0d: host %h len %0d pi %0d boff %0d", s, r.haddr[s], r.len[s],
                   r.pi[s], r.boff[s]);
        end
      end
      if (buf_data[r.chunk*4096+i] != want_data[i] && bad < 4) begin
        fail($sformatf(
             "request %0d chunk %0d byte %0d is %h, expected %h",
             r.id,
             r.chunk,
             i,
             buf_data[r.chunk*4096+i],
             want_data[i]
             ));
        bad++;
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (buf_pi[r.chunk*64+i] != want_pi[i] && bad < 4) begin
        fail($sformatf(
             "request %0d chunk %0d PI byte %0d is %h, expected %h",
             r.id,
             r.chunk,
             i,
             buf_pi[r.chunk*64+i],
             want_pi[i]
             ));
        bad++;
      end
    end
  endtask

  // BUFFER PORTS
  typedef struct {
    longint unsigned due;
    logic [HDATA_W-1:0] data;
  } word_t;
  word_t src_pending[$];

  typedef struct {
    longint unsigned        due;
    logic                   pi;
    logic [BUF_WADDR_W-1:0] addr;
    logic [HDATA_W-1:0]     data;
    logic [HSTRB_W-1:0]     be;
  } written_t;
  written_t written_queue[$];

  always @(posedge clk) begin
    land_wr.ready <= perf || ($urandom % 4) != 0;
    src_rd.req_ready <= perf || ($urandom % 4) != 0;
    src_rd.rsp_valid <= 1'b0;
    if (rst_n && land_wr.valid && land_wr.ready) begin
      written_t item;
      if (!land_wr.pi && land_wr.be != '1 &&
          !cut_word[land_wr.addr[BUF_WADDR_W-1:WORD_OFF_W]][land_wr.addr[WORD_OFF_W-1:0]]) begin
        fail($sformatf("partial write to chunk %0d word %0d away from a segment cut",
                       land_wr.addr[BUF_WADDR_W-1:WORD_OFF_W], land_wr.addr[WORD_OFF_W-1:0]));
      end
      item.pi = land_wr.pi;
      item.addr = land_wr.addr;
      item.data = land_wr.data;
      item.be = land_wr.be;
      item.due = cycle + (perf ? 2 : rnd(1, 6));
      if (written_queue.size() != 0 && written_queue[$].due > item.due)
        item.due = written_queue[$].due;
      written_queue.push_back(item);
    end
    // The buffer writes landing words into the RAM in order and reports one a cycle
    land_wr.done <= '0;
    if (written_queue.size() != 0 && written_queue[0].due <= cycle) begin
      written_t item;
      int unsigned chunk;
      int unsigned word;
      item = written_queue.pop_front();
      land_wr.done <= BUF_DONE_W'(1);
      if (item.pi) begin
        chunk = item.addr[PI_WADDR_W-1:1];
        word  = item.addr[0];
        for (int b = 0; b < 32; b++) begin
          if (item.be[b]) buf_pi[chunk*64+word*32+b] = item.data[b*8+:8];
        end
      end else begin
        chunk = item.addr[BUF_WADDR_W-1:WORD_OFF_W];
        word  = item.addr[WORD_OFF_W-1:0];
        for (int b = 0; b < 32; b++) begin
          if (item.be[b]) buf_data[chunk*4096+word*32+b] = item.data[b*8+:8];
        end
      end
    end
    if (rst_n && src_rd.req_valid && src_rd.req_ready) begin
      word_t w;
      int unsigned chunk;
      int unsigned word;
      // A read chunk's word is read only once its piece has landed
      chunk = src_rd.req_pi ? src_rd.req_addr[PI_WADDR_W-1:1] :
          src_rd.req_addr[BUF_WADDR_W-1:WORD_OFF_W];
      word = src_rd.req_pi ? 4 * src_rd.req_addr[0] : src_rd.req_addr[WORD_OFF_W-1:0] / 16;
      if (chunk != FW_CHUNK && landed_pieces[chunk] <= word) begin
        fail($sformatf("buffer read of chunk %0d %s word %0d with %0d pieces landed", chunk,
                       src_rd.req_pi ? "PI" : "data", src_rd.req_addr[WORD_OFF_W-1:0],
                       landed_pieces[chunk]));
      end
      w.due = cycle + rnd(1, 4);
      if (src_pending.size() > 0 && src_pending[$].due > w.due) w.due = src_pending[$].due;
      if (src_rd.req_pi) begin
        chunk = src_rd.req_addr[PI_WADDR_W-1:1];
        word  = src_rd.req_addr[0];
        for (int b = 0; b < 32; b++) w.data[b*8+:8] = buf_pi[chunk*64+word*32+b];
      end else begin
        chunk = src_rd.req_addr[BUF_WADDR_W-1:WORD_OFF_W];
        word  = src_rd.req_addr[WORD_OFF_W-1:0];
        for (int b = 0; b < 32; b++) w.data[b*8+:8] = buf_data[chunk*4096+word*32+b];
      end
      src_pending.push_back(w);
    end
    if (src_pending.size() > 0 && src_pending[0].due <= cycle) begin
      src_rd.rsp_valid <= 1'b1;
      src_rd.rsp_data  <= src_pending[0].data;
      void'(src_pending.pop_front());
    end
  end

  // AXI READ SLAVE: random latency, out of order, interleaved IDs
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit err;
  } read_t;

  read_t reads[$];
  bit id_busy[256];
  bit hold_seen;
  int unsigned reads_per_id[256];

  function automatic int unsigned bytes_of(int unsigned code);
    return 128 << ((code > 5) ? 5 : code);
  endfunction

  always @(posedge clk) begin
    arready <= perf || ($urandom % 3) != 0;
    if (rst_n && arvalid && arready) begin
      read_t r;
      if (arsize != 3'd5 || arburst != 2'b01) fail("AR size or burst type is wrong");
      if ((araddr & 64'hFFF) + (arlen + 1) * 32 - (araddr & 64'h1F) > 4096) begin
        fail($sformatf("AR %h len %0d crosses 4 KiB", araddr, arlen));
      end
      if (arid < 8'h80 && (arlen + 1) * 32 - (araddr & 64'h1F) > bytes_of(max_read_req) + 31) begin
        fail($sformatf("AR %h len %0d is above the max read request", araddr, arlen));
      end
      if (id_busy[arid]) fail($sformatf("ARID %h reused while busy", arid));
      id_busy[arid] = 1'b1;
      r.id = arid;
      r.addr = araddr;
      r.beats = arlen + 1;
      r.sent = 0;
      r.due = perf ? cycle + 600 : cycle + rnd(4, 120);
      r.err = poisoned.exists(araddr >> 12);
      reads.push_back(r);
    end
  end

  int read_pick = -1;

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      reads[read_pick].sent++;
      if (reads[read_pick].sent == reads[read_pick].beats) begin
        id_busy[reads[read_pick].id] = 1'b0;
        reads.delete(read_pick);
      end
      read_pick = -1;
      rvalid <= 1'b0;
    end
    if (rst_n && (read_pick < 0) && reads.size() > 0 && (perf || ($urandom % 4) != 0)) begin
      int pick;
      pick = rnd(0, reads.size() - 1);
      if (perf) pick = 0;
      if (reads[pick].due <= cycle) begin
        longint unsigned window;
        read_pick = pick;
        window = (reads[pick].addr & ~64'h1F) + 32 * reads[pick].sent;
        rvalid <= 1'b1;
        rid <= HID_W'(reads[pick].id);
        for (int b = 0; b < 32; b++) rdata[b*8+:8] <= pattern(window + b);
        rresp <= reads[pick].err ? 2'b10 : 2'b00;
        rlast <= (reads[pick].sent + 1 == reads[pick].beats);
      end
    end
  end

  // Data reads issued, for the requests-per-block figure
  longint unsigned data_reads = 0;
  always @(posedge clk) if (rst_n && arvalid && arready && arid < 8'h80) data_reads++;

  // CQE ADDRESS LATENCY: cycles from the CQE handshake to its AW valid
  longint unsigned cqe_hs_cycle;
  longint unsigned cqe_hs_addr;
  bit cqe_waiting = 1'b0;
  int unsigned cqe_latency_min = 1000;
  int unsigned cqe_latency_max = 0;

  always @(posedge clk) begin
    if (rst_n && cqe_waiting && awvalid && awaddr == cqe_hs_addr) begin
      int unsigned latency;
      latency = int'(cycle - cqe_hs_cycle);
      if (latency < cqe_latency_min) cqe_latency_min = latency;
      if (latency > cqe_latency_max) cqe_latency_max = latency;
      cqe_waiting = 1'b0;
    end
    if (rst_n && cqe_wr.valid && cqe_wr.ready) begin
      cqe_hs_cycle = cycle;
      cqe_hs_addr  = cqe_wr.addr;
      cqe_waiting  = 1'b1;
    end
  end

  // AXI WRITE SLAVE: bursts applied in AW order
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } write_t;

  write_t writes[$];
  int unsigned w_beat = 0;
  int unsigned w_seq = 0;
  int unsigned b_owed = 0;
  longint unsigned b_addr[$];
  longint unsigned b_due[$];
  logic [63:0] evt_expected[$];

  always @(posedge clk) begin
    awready <= perf || ($urandom % 3) != 0;
    wready  <= perf || ($urandom % 5) != 0;
    if (rst_n && awvalid && awready) begin
      write_t w;
      if (awid != AWID_ORDERED || awsize != 3'd5 || awburst != 2'b01) begin
        fail("AW ID, size or burst type is wrong");
      end
      if ((awaddr & 64'hFFF) + (awlen + 1) * 32 - (awaddr & 64'h1F) > 4096) begin
        fail($sformatf("AW %h len %0d crosses 4 KiB", awaddr, awlen));
      end
      if ((awlen + 1) * 32 - (awaddr & 64'h1F) > bytes_of(max_payload)) begin
        fail($sformatf("AW %h len %0d is above the max payload", awaddr, awlen));
      end
      w.addr  = awaddr;
      w.beats = awlen + 1;
      writes.push_back(w);
      aw_count++;
      if (join_run && (!burst_beats.exists(awaddr) || burst_beats[awaddr] != awlen + 1))
        fail($sformatf("AW %h of %0d beats is not an expected joined burst", awaddr, awlen + 1));
    end
    if (rst_n && wvalid && wready) begin
      if (writes.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        longint unsigned window;
        window = (writes[0].addr & ~64'h1F) + 32 * w_beat;
        if (w_beat == 0 && (wstrb & ((32'd1 << writes[0].addr[4:0]) - 1)) != 0) begin
          fail("W strobe below the start address");
        end
        for (int b = 0; b < 32; b++) begin
          if (wstrb[b]) begin
            host_image[window+b] = wdata[b*8+:8];
            host_seq[window+b]   = w_seq;
          end
        end
        w_seq++;
        w_beat++;
        if (wlast != (w_beat == writes[0].beats)) fail("WLAST misplaced");
        if (w_beat == writes[0].beats) begin
          b_addr.push_back(writes[0].addr);
          b_due.push_back(cycle + rnd(1, 40));
          void'(writes.pop_front());
          w_beat = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      bvalid <= 1'b0;
      if (bresp[1]) evt_expected.push_back(b_addr[0]);
      void'(b_addr.pop_front());
      void'(b_due.pop_front());
    end else if (rst_n && !bvalid && b_due.size() > 0 && b_due[0] <= cycle) begin
      bvalid <= 1'b1;
      bid <= AWID_ORDERED;
      bresp <= (inject_errors && rnd(0, evt_slow ? 3 : 30) == 0) ? 2'b10 : 2'b00;
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && !bready) b_held++;
    evt.ready <= evt_slow ? (($urandom % 64) == 0) : (($urandom % 2) != 0);
    if (rst_n && evt.valid && evt.ready) begin
      if (evt_expected.size() == 0) begin
        fail("event with no write error");
      end else begin
        if (evt.kind != EVT_HWRITE_ERR || {evt.data_hi, evt.data} != evt_expected[0]) begin
          fail($sformatf("event %0d data %h_%h, expected %h", evt.kind, evt.data_hi, evt.data,
                         evt_expected[0]));
        end
        void'(evt_expected.pop_front());
        events_seen++;
      end
    end
  end

  // NO NEW REQUEST WHILE HELD
  logic arvalid_q;
  logic awvalid_q;
  always @(posedge clk) begin
    arvalid_q <= arvalid && !(arvalid && arready);
    awvalid_q <= awvalid && !(awvalid && awready);
    if (rst_n && hold_seen && arvalid && !arvalid_q) fail("AR issued while quiesced");
    if (rst_n && hold_seen && awvalid && !awvalid_q) fail("AW issued while quiesced");
    hold_seen = ctrl.quiesce || !bus_master_en;
  end

  // FETCH AND LIST CLIENTS
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    bit busy;
  } client_read_t;

  client_read_t fetch_reads[FTAG_NUM];
  client_read_t list_reads[LTAG_NUM];
  int unsigned client_reads = 0;
  int unsigned client_done = 0;
  bit clients_on = 1'b0;

  task automatic check_client_beat(inout client_read_t r, input logic [HDATA_W-1:0] data,
                                   input bit last, input bit err, input string name);
    longint unsigned window;
    bit want_err;
    window   = (r.addr & ~64'h1F) + 32 * r.beat;
    want_err = poisoned.exists(r.addr >> 12);
    if (!r.busy) fail($sformatf("%s response for an idle tag", name));
    if (!want_err) begin
      for (int b = 0; b < 32; b++) begin
        if (data[b*8+:8] != pattern(window + b)) begin
          fail($sformatf("%s beat %0d byte %0d wrong", name, r.beat, b));
          break;
        end
      end
    end
    r.beat++;
    if (last != (r.beat == (int'(r.addr & 31) + r.len + 31) / 32))
      fail($sformatf("%s last misplaced", name));
    if (last && err != want_err)
      fail($sformatf("%s error flag %0d, expected %0d", name, err, want_err));
    if (last) begin
      r.busy = 1'b0;
      client_done++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && fetch_rd.rsp_valid) begin
      check_client_beat(fetch_reads[fetch_rd.rsp_tag], fetch_rd.rsp_data, fetch_rd.rsp_last,
                        fetch_rd.rsp_err, "fetch");
    end
    if (rst_n && list_rd.rsp_valid) begin
      check_client_beat(list_reads[list_rd.rsp_tag], list_rd.rsp_data, list_rd.rsp_last,
                        list_rd.rsp_err, "list");
    end
  end

  task automatic drive_clients();
    while (clients_on) begin
      int unsigned tag;
      bit is_list;
      longint unsigned addr;
      int unsigned len;
      @(negedge clk);
      if (rnd(0, 15) != 0) continue;
      is_list = rnd(0, 1);
      tag = is_list ? rnd(0, LTAG_NUM - 1) : rnd(0, FTAG_NUM - 1);
      if (is_list ? list_reads[tag].busy : fetch_reads[tag].busy) continue;
      addr = host_region(1024) & ~64'h7;
      len  = rnd(1, 64) * (is_list ? 8 : 64);
      if ((addr & 64'hFFF) + len > 4096) len = 4096 - int'(addr & 64'hFFF);
      if (is_list) begin
        list_reads[tag]   = '{addr, len, 0, 1'b1};
        list_rd.req_valid = 1'b1;
        list_rd.req_addr  = addr;
        list_rd.req_len   = XLEN_W'(len);
        list_rd.req_tag   = LTAG_W'(tag);
        forever begin
          bit taken;
          @(posedge clk);
          taken = list_rd.req_ready;
          @(negedge clk);
          if (taken) break;
        end
        list_rd.req_valid = 1'b0;
      end else begin
        fetch_reads[tag]   = '{addr, len, 0, 1'b1};
        fetch_rd.req_valid = 1'b1;
        fetch_rd.req_addr  = addr;
        fetch_rd.req_len   = XLEN_W'(len);
        fetch_rd.req_tag   = FTAG_W'(tag);
        forever begin
          bit taken;
          @(posedge clk);
          taken = fetch_rd.req_ready;
          @(negedge clk);
          if (taken) break;
        end
        fetch_rd.req_valid = 1'b0;
      end
      client_reads++;
    end
  endtask

  // HELD CLIENT REQUESTS
  // A fetch and a list read taken while new requests are held never reach AR. The drain must
  // not wait for them, and after the clear they must never be issued.
  localparam longint unsigned StaleFetch = 64'h0000_0200_0000_0000;
  localparam longint unsigned StaleList = 64'h0000_0200_0000_1000;
  bit stale_ar_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && (araddr == StaleFetch || araddr == StaleList)) begin
      stale_ar_seen = 1'b1;
    end
  end

  task automatic offer_held(input bit is_list);
    if (is_list) begin
      list_rd.req_valid = 1'b1;
      list_rd.req_addr  = StaleList;
      list_rd.req_len   = XLEN_W'(64);
      list_rd.req_tag   = '0;
    end else begin
      fetch_rd.req_valid = 1'b1;
      fetch_rd.req_addr  = StaleFetch;
      fetch_rd.req_len   = XLEN_W'(64);
      fetch_rd.req_tag   = '0;
    end
    forever begin
      bit taken;
      @(posedge clk);
      taken = is_list ? list_rd.req_ready : fetch_rd.req_ready;
      @(negedge clk);
      if (taken) break;
    end
    list_rd.req_valid  = 1'b0;
    fetch_rd.req_valid = 1'b0;
  endtask

  task automatic held_requests_cleared();
    hold_forced  = 1'b1;
    ctrl.quiesce = 1'b1;
    repeat (4) @(negedge clk);
    offer_held(1'b0);
    offer_held(1'b1);
    repeat (16) @(negedge clk);
    if (ctrl.dma_busy) fail("dma_busy held up by client requests that never reached AR");
    ctrl.clear_next = 1'b1;
    repeat (64 + 16) @(negedge clk);
    ctrl.clear_next = 1'b0;
    ctrl.quiesce = 1'b0;
    hold_forced  = 1'b0;
    repeat (300) @(negedge clk);
    if (stale_ar_seen) fail("a client request taken before the clear was issued after it");
  endtask

  // CQE AND INTERRUPT ORDER: after a C2H request reports, its CQE then its MSI-X
  int unsigned single_seq[longint unsigned];
  int unsigned ordering_checks = 0;

  task automatic completion_writes(request_t r);
    longint unsigned cqe_addr;
    longint unsigned irq_addr;
    logic [127:0] cqe;
    cqe_addr = host_region(16) & ~64'hF;
    irq_addr = host_region(4) & ~64'h3;
    cqe = {$urandom, $urandom, $urandom, $urandom};
    cqe_wr.valid = 1'b1;
    cqe_wr.addr = cqe_addr;
    cqe_wr.data = cqe;
    cqe_wr.len = 5'd16;
    forever begin
      bit taken;
      @(posedge clk);
      taken = cqe_wr.ready;
      @(negedge clk);
      if (taken) break;
    end
    cqe_wr.valid = 1'b0;
    for (int b = 0; b < 16; b++) expect_host[cqe_addr+b] = cqe[b*8+:8];
    while (!cqe_wr.beat_done) @(negedge clk);
    irq_wr.valid = 1'b1;
    irq_wr.addr  = irq_addr;
    irq_wr.data  = 128'h1234_5678;
    irq_wr.len   = 5'd4;
    forever begin
      bit taken;
      @(posedge clk);
      taken = irq_wr.ready;
      @(negedge clk);
      if (taken) break;
    end
    irq_wr.valid = 1'b0;
    for (int b = 0; b < 4; b++) expect_host[irq_addr+b] = 8'(32'h1234_5678 >> (8 * b));
    while (!irq_wr.beat_done) @(negedge clk);
    // Data beats of the request, then the CQE, then the interrupt
    foreach (r.haddr[s]) begin
      for (int unsigned i = 0; i < (r.discard[s] ? 0 : r.len[s]); i++) begin
        if (!host_seq.exists(r.haddr[s] + i) || host_seq[r.haddr[s]+i] >= host_seq[cqe_addr]) begin
          fail($sformatf("request %0d data at %h not written before its CQE", r.id, r.haddr[s] + i
               ));
          return;
        end
      end
    end
    if (host_seq[cqe_addr] >= host_seq[irq_addr]) fail("MSI-X write passed its CQE");
    ordering_checks++;
  endtask

  always @(posedge clk) if (rst_n && dut.u_wr.take_flush) flush_count++;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // QUIESCE WINDOWS
  bit hold_windows = 1'b0;
  always @(negedge clk) begin
    if (hold_windows && rnd(0, 300) == 0) begin
      if (rnd(0, 1)) ctrl.quiesce = 1'b1;
      else bus_master_en = 1'b0;
    end else if (!hold_forced && rnd(0, 20) == 0) begin
      ctrl.quiesce  = 1'b0;
      bus_master_en = 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 400;
    if (!$value$plusargs("errors=%d", inject_errors)) inject_errors = 1'b1;
    if (!$value$plusargs("evt_slow=%d", evt_slow)) evt_slow = 0;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    if (!$value$plusargs("join=%d", join_run)) join_run = 0;
    if (!$value$plusargs("pieces=%d", pieces)) pieces = 0;
    if (perf || join_run) inject_errors = 0;
    void'($urandom(seed));
    max_payload  = 3'(rnd(0, 2));
    max_read_req = 3'(rnd(0, 5));
    void'($value$plusargs("max_payload=%d", max_payload));
    if (perf) begin
      max_payload  = 3'd2;
      max_read_req = 3'd2;
    end
    $display("max payload %0d B, max read request %0d B", bytes_of(max_payload), bytes_of(
             max_read_req));

    ctrl.run = 1'b0;
    ctrl.quiesce = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b0;
    ctrl.clear_func_next = 1'b0;
    ctrl.gen = '0;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    ctrl.ams = '0;
    ctrl.shutdown = 1'b0;
    bus_master_en = 1'b1;
    seg.valid = 1'b0;
    xdone.open_valid = 1'b0;
    xdone.open_ctx = '0;
    blkchk.open_valid = 1'b0;
    blkchk.open_chunk = '0;
    blkchk.taken_valid = 1'b0;
    blkchk.taken_chunk = '0;
    blkchk.taken_count = '0;
    blkchk.land_chunk = '0;
    blkchk.land_count = '0;
    blkchk.blk_valid = 1'b0;
    blkchk.blk_ctx = '0;
    blkchk.blk_chunk = '0;
    blkchk.blk_ok = 1'b0;
    fetch_rd.req_valid = 1'b0;
    list_rd.req_valid = 1'b0;
    cqe_wr.valid = 1'b0;
    irq_wr.valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    if (inject_errors) begin
      for (int p = 0; p < 64; p++) poisoned[64'h0000_0100_0000_0+p*97+13] = 1'b1;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    ctrl.clear_next <= 1'b0;
    @(negedge clk);

    clients_on   = !perf;
    hold_windows = !perf;
    perf_start   = cycle;
    fork
      drive_segments();
      drive_clients();
      drive_opens();
      drive_checks();
    join_none

    for (int unsigned n = 0; n < num_requests; n++) begin
      issue_request();
      // Every tenth C2H request is followed by its CQE and interrupt, offered as soon as the
      // request's writes are reported issued
      if (!perf && !join_run && pending[$].dir == DIR_C2H && !pending[$].err && pending[$].fail_piece == 0 &&
          rnd(
              0, 9
          ) == 0) begin
        request_t r;
        r = pending[$];
        while (!issued_seen.exists(r.id)) @(negedge clk);
        completion_writes(r);
      end
      if (!perf && rnd(0, 3) == 0) repeat (rnd(1, 20)) @(negedge clk);
    end

    while (pending.size() != 0) @(negedge clk);
    clients_on = 1'b0;
    hold_windows = 1'b0;
    ctrl.quiesce = 1'b0;
    bus_master_en = 1'b1;
    repeat (10) @(negedge clk);
    while (client_done != client_reads || ctrl.dma_busy || b_due.size() != 0 ||
           (evt_slow && evt_expected.size() != 0))
      @(negedge clk);
    repeat (20) @(negedge clk);

    if (!perf && !join_run) held_requests_cleared();

    // Soft clear once drained, then traffic again, with a segment offered in the first cycle.
    // The announcement comes a cycle ahead, so every cycle checked in the loop is a clear
    // cycle, and the cycle after the last one is the first after the clear.
    if (!perf && !join_run) begin
      ctrl.clear_next = 1'b1;
      repeat (64 + 16) begin
        @(negedge clk);
        if (seg.ready || cqe_wr.ready || irq_wr.ready || fetch_rd.req_ready ||
            list_rd.req_ready || rready || bready) begin
          fail("a port is ready during clear");
        end
      end
      ctrl.clear_next = 1'b0;
      @(negedge clk);
      if (!(seg.ready && cqe_wr.ready && irq_wr.ready && fetch_rd.req_ready &&
            list_rd.req_ready && rready && bready)) begin
        fail("a port is not ready in the first cycle after the clear");
      end
      for (int unsigned n = 0; n < 40; n++) issue_request();
      while (pending.size() != 0) @(negedge clk);
      while (ctrl.dma_busy || b_due.size() != 0 || (evt_slow && evt_expected.size() != 0))
        @(negedge clk);
      repeat (20) @(negedge clk);
    end

    // Host image after every C2H request
    foreach (expect_host[a]) begin
      if (!host_image.exists(a)) begin
        if (!maybe_host.exists(a)) fail($sformatf("host byte %h never written", a));
      end else if (host_image[a] != expect_host[a]) begin
        fail($sformatf("host byte %h is %h, expected %h", a, host_image[a], expect_host[a]));
      end
    end
    foreach (host_image[a]) begin
      if (!expect_host.exists(a)) fail($sformatf("host byte %h written by no request", a));
      if (forbid_host.exists(a)) fail($sformatf("host byte %h written after its block failed", a));
    end
    if (evt_expected.size() != 0)
      fail($sformatf("%0d write errors not reported", evt_expected.size()));

    if (perf) begin
      real h2c_rate;
      real c2h_rate;
      h2c_rate = 0.6 * real'(h2c_bytes) / real'(perf_end - perf_start);
      c2h_rate = 0.6 * real'(c2h_bytes) / real'(perf_end - perf_start);
      $display(
          "throughput at 600 MHz: host to controller %0.2f GB/s, controller to host %0.2f GB/s",
          h2c_rate, c2h_rate);
      $display("data read requests per 512 B block: %0.2f",
               real'(data_reads) * 512.0 / real'(h2c_bytes - h2c_bytes / 65));
      $display("data write requests per 512 B block: %0.2f (%0d pieces before joining)",
               real'(aw_count) * 520.0 / real'(c2h_bytes), c2h_pieces);
      if (h2c_rate < 13.5 || c2h_rate < 13.5) fail("throughput below 13.5 GB/s each way");
    end
    if (join_run) begin
      $display("%0d controller-to-host pieces went out in %0d writes, %0d expected", c2h_pieces,
               aw_count, expected_aws);
      if (aw_count != expected_aws) fail("joined writes differ from the expected count");
      if (aw_count >= c2h_pieces) fail("no pieces were joined");
      $display("%0d expected bursts hold block data, its PI and the next block's data",
               span_bursts);
      $display("%0d expected bursts join separate-metadata PI pieces", pi_bursts);
      if (span_bursts == 0 || pi_bursts == 0) fail("a joined burst shape never came up");
    end
    $display("%0d joined bursts closed by a dropped piece", flush_count);
    if (pieces) begin
      $display("%0d requests sent in pieces", pieces_sent);
      if (pieces_sent == 0) fail("no request was sent in pieces");
    end
    if (evt_slow) begin
      $display("B held back for %0d cycles with four events unread", b_held);
      if (b_held == 0) fail("the write error events never filled their queue");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d requests (%0d failed), %0d client reads, %0d ordering checks", done_count,
             failed_reports, client_reads, ordering_checks);
    $display("%0d read units issued, %0d of them drained after a failed check", issued_count,
             drained_count);
    $display("%0d write errors reported, %0d cycles", events_seen, cycle);
    if (ordering_checks != 0) begin
      $display("CQE handshake to AW valid: %0d to %0d cycles", cqe_latency_min, cqe_latency_max);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
