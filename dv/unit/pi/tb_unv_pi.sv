// FTL streams and PI checks against a bitwise CRC-16 model, with buffer and FTL models.
module tb_unv_pi;
  import unv_pkg::*;

  localparam int unsigned NumCtx = 64;
  localparam int unsigned NumChunks = 32;
  localparam int unsigned FirstReadChunk = 13;  // egress units use chunks 1 to 12

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle++;

  unv_ctrl_if ctrl ();
  unv_egr_if egr ();
  unv_ing_if ing ();
  unv_blkchk_if blkchk ();
  unv_bufrd_if egr_rd ();
  unv_bufrd_if egr_pi_rd ();
  unv_bufwr_if ing_wr ();
  unv_bufwr_if ing_pi_wr ();
  unv_chunk_if chunk ();

  logic                   ftl_wr_tvalid;
  logic                   ftl_wr_tready;
  logic [    HDATA_W-1:0] ftl_wr_tdata;
  logic [      CTX_W-1:0] ftl_wr_tid;
  logic [FTL_TUSER_W-1:0] ftl_wr_tuser;
  logic                   ftl_wr_tlast;
  logic                   ftl_rd_tvalid;
  logic                   ftl_rd_tready;
  logic [    HDATA_W-1:0] ftl_rd_tdata;
  logic [      CTX_W-1:0] ftl_rd_tid;
  logic [FTL_TUSER_W-1:0] ftl_rd_tuser;
  logic                   ftl_rd_tlast;

  unv_pi #(
      .NUM_CTX(NumCtx),
      .PI_EN  (1'b1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl.pi),
      .egr          (egr.pi),
      .ing          (ing.pi),
      .blkchk       (blkchk.pi),
      .egr_rd       (egr_rd.src),
      .egr_pi_rd    (egr_pi_rd.src),
      .ing_wr       (ing_wr.src),
      .ing_pi_wr    (ing_pi_wr.src),
      .chunk        (chunk.client),
      .ftl_wr_tvalid(ftl_wr_tvalid),
      .ftl_wr_tready(ftl_wr_tready),
      .ftl_wr_tdata (ftl_wr_tdata),
      .ftl_wr_tid   (ftl_wr_tid),
      .ftl_wr_tuser (ftl_wr_tuser),
      .ftl_wr_tlast (ftl_wr_tlast),
      .ftl_rd_tvalid(ftl_rd_tvalid),
      .ftl_rd_tready(ftl_rd_tready),
      .ftl_rd_tdata (ftl_rd_tdata),
      .ftl_rd_tid   (ftl_rd_tid),
      .ftl_rd_tuser (ftl_rd_tuser),
      .ftl_rd_tlast (ftl_rd_tlast)
  );

  int errors = 0;
  int checks = 0;

  // HANDSHAKE FLAGS
  // Set at the rising edge when a transfer happens, used by the drivers at the falling edge
  bit alloc_taken = 1'b0;
  bit egr_taken = 1'b0;
  bit egr_enable = 1'b1;
  bit rd_taken = 1'b0;
  bit discard_quiet = 1'b0;
  bit rate_check = 1'b0;  // the throughput run fails below 32 bytes a cycle
  int ing_writes = 0;

  // CRC-16 T10-DIF, ONE BIT AT A TIME
  function automatic logic [15:0] crc_bits(logic [15:0] crc, logic [7:0] value);
    for (int index = 7; index >= 0; index--) begin
      logic feedback;
      feedback = crc[15] ^ value[index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h8BB7;
    end
    return crc;
  endfunction

  function automatic logic [15:0] block_guard(logic [HDATA_W-1:0] beats[$]);
    logic [15:0] crc;
    crc = '0;
    foreach (beats[beat]) begin
      for (int lane = 0; lane < HDATA_W / 8; lane++) crc = crc_bits(crc, beats[beat][lane*8+:8]);
    end
    return crc;
  endfunction

  // TUSER carries guard, application tag and reference tag as numbers, high to low
  function automatic logic [PI_W-1:0] user_tuple(logic [15:0] guard, logic [15:0] app,
                                                 logic [31:0] ref_tag);
    return {guard, app, ref_tag};
  endfunction

  // The PI store keeps the host bytes: each field big-endian, byte 0 in the low lane
  function automatic logic [PI_W-1:0] make_tuple(logic [15:0] guard, logic [15:0] app,
                                                 logic [31:0] ref_tag);
    return {
      ref_tag[7:0],
      ref_tag[15:8],
      ref_tag[23:16],
      ref_tag[31:24],
      app[7:0],
      app[15:8],
      guard[7:0],
      guard[15:8]
    };
  endfunction

  function automatic logic [HDATA_W-1:0] random_word();
    logic [HDATA_W-1:0] word;
    for (int part = 0; part < HDATA_W / 32; part++) word[part*32+:32] = $urandom();
    return word;
  endfunction

  // BUFFER MODEL
  logic [HDATA_W-1:0] buf_data                [NumChunks][128];
  logic [   PI_W-1:0] buf_pi                  [NumChunks][  8];
  int                 rd_ready_pct = 80;
  int                 wr_ready_pct = 80;
  int                 read_latency_min = 2;
  int                 read_latency_spread = 4;

  typedef struct {
    int                 due;
    logic [HDATA_W-1:0] data;
  } read_rsp_t;

  // Writes reach the model's RAM some cycles after they are taken, in order on each port, and
  // each port reports them as the buffer does
  typedef struct {
    int                     due;
    logic [BUF_WADDR_W-1:0] addr;
    logic [HDATA_W-1:0]     data;
  } pending_wr_t;

  pending_wr_t data_pending[$];
  pending_wr_t pi_pending[$];
  int write_last_due = 0;
  int pi_write_last_due = 0;
  int write_latency_min = 1;
  int write_latency_spread = 5;
  localparam int unsigned MaxDone = 4;  // writes the buffer reports in one cycle at most

  function automatic int write_due(int last);
    int due;
    due = cycle + write_latency_min + $urandom_range(write_latency_spread);
    return (due < last) ? last : due;
  endfunction

  always @(negedge clk) begin
    int count;
    count = 0;
    while (data_pending.size() != 0 && data_pending[0].due <= cycle && count < MaxDone) begin
      pending_wr_t item;
      item = data_pending.pop_front();
      buf_data[item.addr[BUF_WADDR_W-1:WORD_OFF_W]][item.addr[WORD_OFF_W-1:0]] = item.data;
      count++;
    end
    ing_wr.done = BUF_DONE_W'(count);
    count = 0;
    while (pi_pending.size() != 0 && pi_pending[0].due <= cycle && count < MaxDone) begin
      pending_wr_t item;
      item = pi_pending.pop_front();
      for (int slot = 0; slot < 4; slot++) begin
        buf_pi[item.addr[PI_WADDR_W-1:1]][item.addr[0]*4+slot] = item.data[slot*PI_W+:PI_W];
      end
      count++;
    end
    ing_pi_wr.done = BUF_DONE_W'(count);
  end

  // A landed piece is in the RAM: no write to it still waits
  always @(posedge clk) begin
    if (rst_n && blkchk.land_valid) begin
      foreach (data_pending[index]) begin
        if (data_pending[index].addr[BUF_WADDR_W-1:WORD_OFF_W] == blkchk.land_chunk &&
            int'(data_pending[index].addr[WORD_OFF_W-1:0]) < 16 * int'(blkchk.land_count)) begin
          $error("chunk %0d reported %0d pieces landed while word %0d still waits",
                 blkchk.land_chunk, blkchk.land_count, data_pending[index].addr[WORD_OFF_W-1:0]);
          errors++;
          break;
        end
      end
    end
  end

  read_rsp_t read_queue      [$];
  read_rsp_t pi_queue        [$];
  int        last_due = 0;
  int        pi_last_due = 0;

  // The unit's own clear and abort flops follow the sequencer's signals a cycle later
  bit unit_clear_q = 1'b1;
  bit discard_q = 1'b0;

  always @(posedge clk) begin
    unit_clear_q <= !rst_n || ctrl.clear_next;
    discard_q    <= rst_n && ctrl.ftl_discard;
  end

  // Like the buffer, nothing is taken during clear
  always @(negedge clk) begin
    egr_rd.req_ready = !ctrl.clear_next && ($urandom_range(99) < rd_ready_pct);
    egr_pi_rd.req_ready = !ctrl.clear_next && ($urandom_range(99) < rd_ready_pct);
    ing_wr.ready = !ctrl.clear_next && ($urandom_range(99) < wr_ready_pct);
    ing_pi_wr.ready = !ctrl.clear_next && ($urandom_range(99) < wr_ready_pct);
  end

  function automatic int read_due(int last);
    int due;
    due = cycle + read_latency_min + $urandom_range(read_latency_spread);
    return (due <= last) ? last + 1 : due;
  endfunction

  always @(posedge clk) begin
    if (rst_n && unit_clear_q && (egr_rd.req_valid || egr_pi_rd.req_valid || ing_wr.valid ||
                                ing_pi_wr.valid)) begin
      $error("buffer request during clear");
      errors++;
    end
    if (rst_n && egr_rd.req_valid && egr_rd.req_ready) begin
      read_rsp_t   item;
      int unsigned addr;
      addr = egr_rd.req_addr;
      if (egr_rd.req_pi) begin
        $error("PI read on the data port");
        errors++;
      end
      item.data = buf_data[addr[BUF_WADDR_W-1:WORD_OFF_W]][addr[WORD_OFF_W-1:0]];
      item.due  = read_due(last_due);
      last_due  = item.due;
      read_queue.push_back(item);
    end
    if (rst_n && egr_pi_rd.req_valid && egr_pi_rd.req_ready) begin
      read_rsp_t   item;
      int unsigned addr;
      addr = egr_pi_rd.req_addr;
      if (!egr_pi_rd.req_pi) begin
        $error("data read on the PI port");
        errors++;
      end
      for (int slot = 0; slot < 4; slot++) begin
        item.data[slot*PI_W+:PI_W] = buf_pi[addr[PI_WADDR_W-1:1]][addr[0]*4+slot];
      end
      item.due = read_due(pi_last_due);
      pi_last_due = item.due;
      pi_queue.push_back(item);
    end
    if (rst_n && ing_pi_wr.valid && ing_pi_wr.ready) begin
      pending_wr_t item;
      if (!ing_pi_wr.pi) begin
        $error("data write on the PI port");
        errors++;
      end
      if (ing_pi_wr.be != '1) begin
        $error("PI write is not a whole PI word");
        errors++;
      end
      item.addr = ing_pi_wr.addr;
      item.data = ing_pi_wr.data;
      item.due = write_due(pi_write_last_due);
      pi_write_last_due = item.due;
      pi_pending.push_back(item);
    end
    if (rst_n && ing_wr.valid && ing_wr.ready) begin
      pending_wr_t item;
      if (ing_wr.pi || ing_wr.be != '1) begin
        $error("ingress data write is not a full data word");
        errors++;
      end
      item.addr = ing_wr.addr;
      item.data = ing_wr.data;
      item.due = write_due(write_last_due);
      write_last_due = item.due;
      data_pending.push_back(item);
      ing_writes++;
    end
  end

  always @(negedge clk) begin
    egr_rd.rsp_valid = 1'b0;
    egr_pi_rd.rsp_valid = 1'b0;
    if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
      read_rsp_t item;
      item = read_queue.pop_front();
      egr_rd.rsp_valid = 1'b1;
      egr_rd.rsp_data = item.data;
    end
    if (pi_queue.size() != 0 && pi_queue[0].due <= cycle) begin
      read_rsp_t item;
      item = pi_queue.pop_front();
      egr_pi_rd.rsp_valid = 1'b1;
      egr_pi_rd.rsp_data = item.data;
    end
  end

  // CHUNK ALLOCATION MODEL
  int chunk_pool[$];
  int granted[$];  // chunks in grant order, one a packet
  int alloc_ready_pct = 60;
  bit alloc_on_request = 1'b0;  // offer only while unv_pi already asks
  bit alloc_offer;

  always @(negedge clk) begin
    if (!alloc_offer || alloc_taken) begin
      alloc_offer = chunk_pool.size() != 0 && $urandom_range(99) < alloc_ready_pct &&
          (!alloc_on_request || chunk.alloc_valid);
      if (alloc_offer) begin
        int pick;
        pick = $urandom_range(chunk_pool.size() - 1);
        chunk.alloc_chunk = CHUNK_W'(chunk_pool[pick]);
        chunk_pool.delete(pick);
      end
    end
    chunk.alloc_ready = alloc_offer;
    alloc_taken = 1'b0;
  end


  always @(posedge clk) begin
    if (rst_n && chunk.alloc_valid && chunk.alloc_ready) begin
      granted.push_back(chunk.alloc_chunk);
      alloc_taken = 1'b1;
      alloc_offer = 1'b0;
      if (discard_q) begin
        $error("chunk taken during ftl_discard");
        errors++;
      end
    end
    if (rst_n && chunk.free_valid) begin
      $error("unv_pi freed a chunk");
      errors++;
    end
  end

  // EGRESS STIMULUS AND EXPECTED STREAM
  typedef struct {
    logic [HDATA_W-1:0]     data;
    logic [CTX_W-1:0]       tid;
    logic [FTL_TUSER_W-1:0] tuser;
    logic                   tlast;
  } beat_t;

  typedef struct {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    unv_status_t        status;
    int                 pos;     // failing block within the command
  } done_t;

  typedef struct {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    int                 nblk;
    bit                 lba4k;
    bit                 pi_en;
    unv_picfg_t         picfg;
    int                 first_blk;
    bit                 abandon;
  } unit_t;

  beat_t expect_wr[$];
  done_t expect_done[$];
  unit_t unit_queue[$];
  int    egr_units_done = 0;
  int    wr_ready_ftl_pct = 80;

  function automatic unv_status_t generic(logic [7:0] code);
    unv_status_t status;
    status = '0;
    status.sct = SCT_GENERIC;
    status.sc = code;
    status.dnr = 1'b1;
    return status;
  endfunction

  function automatic unv_status_t media(logic [7:0] code);
    unv_status_t status;
    status = '0;
    status.sct = SCT_MEDIA;
    status.sc = code;
    status.dnr = 1'b1;
    return status;
  endfunction

  // Makes one block's tuple fail a check, several checks, or carry the escape value
  task automatic corrupt(int kind, logic [1:0] pit, logic [15:0] mask, ref logic [15:0] guard,
                         ref logic [15:0] app_seen, ref logic [31:0] ref_seen);
    case (kind)
      0: guard = guard ^ (16'h1 << $urandom_range(15));
      1: app_seen = app_seen ^ (mask & (~mask + 16'd1));
      2: ref_seen = ref_seen ^ (32'h1 << $urandom_range(31));
      3: begin
        // Escape: a broken guard that no check may see
        guard = ~guard;
        app_seen = 16'hFFFF;
        if (pit == 2'd3) ref_seen = 32'hFFFF_FFFF;
      end
      4: begin
        // Escape for types 1 and 2 only: type 3 also needs the reference tag all ones
        guard = ~guard;
        app_seen = 16'hFFFF;
        if (ref_seen == 32'hFFFF_FFFF) ref_seen = 32'h0;
      end
      default: begin
        guard = guard ^ 16'h8000;
        app_seen = app_seen ^ (mask & (~mask + 16'd1));
        ref_seen = ~ref_seen;
      end
    endcase
  endtask

  // Fills the unit's chunk and predicts its packet
  task automatic egress_unit(int ctx, int chunk_index, int nblk, bit lba4k, bit pi_en, bit pract,
                             logic [2:0] prchk, logic [1:0] pit, int bad_block, int bad_kind,
                             bit abandon);
    unit_t unit;
    int words_per_block;
    bit failed;
    unv_status_t status;
    logic [15:0] app;
    logic [15:0] mask;
    logic [31:0] ref_base;
    bit check_on;
    bit insert;
    int pos;

    app = $urandom();
    mask = $urandom_range(1) ? 16'hFFFF : 16'h0FF0;
    ref_base = $urandom();
    words_per_block = lba4k ? 128 : 16;
    if (lba4k) nblk = 1;
    unit.ctx = CTX_W'(ctx);
    unit.chunk = CHUNK_W'(chunk_index);
    unit.nblk = nblk;
    unit.lba4k = lba4k;
    unit.pi_en = pi_en;
    unit.picfg = '0;
    unit.picfg.pit = pit;
    unit.picfg.pract = pract;
    unit.picfg.prchk = prchk;
    unit.picfg.apptag = app;
    unit.picfg.appmask = mask;
    unit.picfg.reftag = ref_base;
    unit.abandon = abandon;
    unit.first_blk = $urandom_range(0, 8000);
    unit_queue.push_back(unit);
    status = '0;
    pos = 0;

    if (abandon) begin
      beat_t beat;
      beat.data = '0;
      beat.tid = CTX_W'(ctx);
      beat.tuser = '0;
      beat.tuser[TUSER_ABANDON] = 1'b1;
      beat.tlast = 1'b1;
      expect_wr.push_back(beat);
      expect_done.push_back('{ctx: CTX_W'(ctx), chunk: CHUNK_W'(chunk_index), status: status,
                            pos: pos});
      return;
    end

    // A PI type turns the checks and PRACT on; without one the tuple is carried as it is
    check_on = pi_en && (pit != 2'd0);
    insert   = check_on && pract;
    failed   = 1'b0;
    for (int blk = 0; blk < nblk && !failed; blk++) begin
      logic [HDATA_W-1:0] beats[$];
      logic [15:0] guard;
      logic [31:0] ref_expect;
      logic [15:0] app_seen;
      logic [31:0] ref_seen;
      logic [PI_W-1:0] tuple;
      bit bad;
      bit escape;
      for (int word = 0; word < words_per_block; word++) begin
        logic [HDATA_W-1:0] value;
        value = random_word();
        buf_data[chunk_index][blk*words_per_block+word] = value;
        beats.push_back(value);
      end
      guard = block_guard(beats);
      ref_expect = (pit == 2'd3) ? ref_base : ref_base + blk;
      app_seen = (app & mask) | (16'($urandom()) & ~mask);
      ref_seen = (pit == 2'd3) ? $urandom() : ref_expect;
      if (blk == bad_block) corrupt(bad_kind, pit, mask, guard, app_seen, ref_seen);
      tuple = make_tuple(guard, app_seen, ref_seen);
      buf_pi[chunk_index][blk] = insert ? PI_W'(random_word()) : tuple;

      // Predicted outcome from the rules alone
      bad = 1'b0;
      escape = (app_seen == 16'hFFFF) && (pit != 2'd3 || ref_seen == '1);
      if (check_on && !insert && !escape) begin
        if (prchk[2] && guard != block_guard(beats)) begin
          bad = 1'b1;
          status = media(SC_GUARD_CHECK);
        end else if (prchk[1] && ((app_seen & mask) != (app & mask))) begin
          bad = 1'b1;
          status = media(SC_APPTAG_CHECK);
        end else if (prchk[0] && pit != 2'd3 && (ref_seen != ref_expect)) begin
          bad = 1'b1;
          status = media(SC_REFTAG_CHECK);
        end
      end

      for (int word = 0; word < words_per_block; word++) begin
        beat_t beat;
        bit block_end;
        block_end = word == words_per_block - 1;
        beat.data = beats[word];
        beat.tid = CTX_W'(ctx);
        beat.tuser = '0;
        beat.tuser[TUSER_BLK_END] = block_end;
        if (block_end && pi_en) begin
          beat.tuser[PI_W-1:0] = insert ? user_tuple(block_guard(beats), app, ref_expect) :
              user_tuple(guard, app_seen, ref_seen);
        end
        beat.tuser[TUSER_ABANDON] = block_end && bad;
        beat.tlast = (block_end && (bad || blk == nblk - 1));
        expect_wr.push_back(beat);
      end
      failed = bad;
      if (bad) pos = unit.first_blk + blk;
    end
    expect_done.push_back('{ctx: CTX_W'(ctx), chunk: CHUNK_W'(chunk_index), status: status,
                          pos: pos});
  endtask

  // Presents queued units to the DUT
  initial begin
    egr.valid = 1'b0;
    forever begin
      @(negedge clk);
      if (egr.valid && egr_taken) begin
        egr.valid = 1'b0;
        void'(unit_queue.pop_front());
      end
      egr_taken = 1'b0;
      if (!egr.valid && unit_queue.size() != 0 && egr_enable) begin
        unit_t unit;
        unit = unit_queue[0];
        egr.valid = 1'b1;
        egr.ctx = unit.ctx;
        egr.chunk = unit.chunk;
        egr.nblk = (BLK_IN_UNIT_W + 1)'(unit.nblk);
        egr.lba4k = unit.lba4k;
        egr.pi_en = unit.pi_en;
        egr.picfg = unit.picfg;
        egr.first_blk = NLB_W'(unit.first_blk);
        egr.abandon = unit.abandon;
      end
    end
  end


  always @(posedge clk) begin
    if (rst_n && egr.valid && egr.ready) egr_taken = 1'b1;
  end

  // FTL WRITE STREAM SINK
  int wr_beats = 0;
  int wr_first_cycle = -1;
  int wr_last_cycle = 0;

  always @(negedge clk) ftl_wr_tready = ($urandom_range(99) < wr_ready_ftl_pct);

  always @(posedge clk) begin
    if (rst_n && ftl_wr_tvalid && ftl_wr_tready) begin
      beat_t want;
      if (wr_first_cycle < 0) wr_first_cycle = cycle;
      wr_last_cycle = cycle;
      wr_beats++;
      if (expect_wr.size() == 0) begin
        $error("unexpected FTL write beat, tid %0d", ftl_wr_tid);
        errors++;
      end else begin
        want = expect_wr.pop_front();
        checks++;
        if (ftl_wr_tdata !== want.data || ftl_wr_tid !== want.tid ||
            ftl_wr_tuser !== want.tuser || ftl_wr_tlast !== want.tlast) begin
          $error("FTL write beat: got tid %0d tuser %h tlast %0d, expected %0d %h %0d%s",
                 ftl_wr_tid, ftl_wr_tuser, ftl_wr_tlast, want.tid, want.tuser, want.tlast,
                 ftl_wr_tdata !== want.data ? ", data differs" : "");
          errors++;
        end
      end
    end
    if (rst_n && egr.done_valid) begin
      done_t want;
      if (expect_done.size() == 0) begin
        $error("unexpected egress done");
        errors++;
      end else begin
        want = expect_done.pop_front();
        checks++;
        if (egr.done_ctx !== want.ctx || egr.done_chunk !== want.chunk ||
            egr.done_status !== want.status ||
            (want.status != '0 && int'(egr.done_pos) != want.pos)) begin
          $error("egress done: got ctx %0d chunk %0d status %h pos %0d, expected %0d %0d %h %0d",
                 egr.done_ctx, egr.done_chunk, egr.done_status, egr.done_pos, want.ctx, want.chunk,
                 want.status, want.pos);
          errors++;
        end
        egr_units_done++;
      end
    end
  end

  // pi_busy follows an offered beat and the packets the FTL has seen start. From the second
  // cycle of quiesce no new packet may be offered; a first beat offered before it must still
  // be held.
  bit packet_open = 1'b0;
  bit wr_pending = 1'b0;
  bit quiesce_q = 1'b0;

  always @(posedge clk) begin
    if (unit_clear_q) packet_open = 1'b0;
    if (rst_n && !unit_clear_q) begin
      if (ctrl.pi_busy !== (packet_open || ftl_wr_tvalid)) begin
        $error("pi_busy is %0d with a packet %s and TVALID %0d", ctrl.pi_busy,
               packet_open ? "open" : "closed", ftl_wr_tvalid);
        errors++;
      end
      if (ftl_wr_tvalid && !packet_open && !wr_pending && ctrl.quiesce && quiesce_q) begin
        $error("FTL write packet offered during quiesce");
        errors++;
      end
      if (ftl_wr_tvalid && ftl_wr_tready) packet_open = !ftl_wr_tlast;
    end
    wr_pending = ftl_wr_tvalid && !ftl_wr_tready;
    quiesce_q  = ctrl.quiesce;
  end

  // INGRESS
  typedef struct {
    logic [CTX_W-1:0]         ctx;
    int                       packet;
    logic [BLK_IN_UNIT_W-1:0] blk;
    bit                       last;
    unv_status_t              status;
    int                       pos;       // failing block within the command
    logic [HDATA_W-1:0]       words[$];
    int                       stride;    // words a block in the chunk
    logic [PI_W-1:0]          tuple;
    bit                       pi_en;
  } report_t;

  typedef struct {
    bit         pi_en;
    unv_picfg_t picfg;
    bit         lba4k;
    int         blocks;  // blocks of the context's command
  } ctx_cfg_t;

  report_t expect_rep[$];
  beat_t rd_stream[$];
  ctx_cfg_t ctx_cfg[NumCtx];
  int ctx_blocks[NumCtx];  // blocks already read by the context's command
  int packets_sent = 0;
  int rd_valid_pct = 85;
  int blk_ready_pct = 80;
  int reports_seen = 0;
  int wrong_packets = 0;  // read packets sent short or long
  int packet_blocks_left[$];

  task automatic set_cfg(int ctx, bit pi_en, logic [2:0] prchk, logic [1:0] pit, int lba4k = -1,
                         int blocks = 0);
    if (lba4k < 0) lba4k = $urandom_range(3) == 0;
    if (blocks == 0) blocks = lba4k ? $urandom_range(1, 6) : $urandom_range(1, 40);
    @(negedge clk);
    ing.cfg_valid = 1'b1;
    ing.cfg_ctx = CTX_W'(ctx);
    ing.cfg_lba4k = lba4k[0];
    ing.cfg_nlb = NLB_W'(blocks - 1);
    ctx_cfg[ctx].lba4k = lba4k[0];
    ctx_cfg[ctx].blocks = blocks;
    ing.cfg_pi_en = pi_en;
    ing.cfg_picfg = '0;
    ing.cfg_picfg.pit = pit;
    ing.cfg_picfg.prchk = prchk;
    ing.cfg_picfg.apptag = $urandom();
    ing.cfg_picfg.appmask = $urandom_range(1) ? 16'hFFFF : 16'hF00F;
    // Some commands start just below the reference tag wrap
    ing.cfg_picfg.reftag = ($urandom_range(3) == 0) ? 32'hFFFF_FFF0 + $urandom_range(15) :
        $urandom();
    ctx_cfg[ctx].pi_en = pi_en;
    ctx_blocks[ctx] = 0;
    ctx_cfg[ctx].picfg = ing.cfg_picfg;
    @(negedge clk);
    ing.cfg_valid = 1'b0;
  endtask

  // Queues one read packet and predicts its block reports. A negative extra cuts that many
  // beats off the end and a positive one adds beats, and the packet then ends with an error.
  task automatic ingress_packet(int ctx, int nblk, bit lba4k, int bad_block, int bad_kind,
                                bit report, int extra = 0);
    int words_per_block;
    int total;
    int end_blk;
    ctx_cfg_t cfg;
    report_t reps[$];
    beat_t beats[$];
    cfg = ctx_cfg[ctx];
    words_per_block = lba4k ? 128 : 16;
    if (lba4k) nblk = 1;
    for (int blk = 0; blk < nblk; blk++) begin
      report_t rep;
      logic [15:0] guard;
      logic [15:0] app_seen;
      logic [31:0] ref_seen;
      logic [31:0] ref_expect;
      bit check_on;
      bit escape;
      rep.ctx = CTX_W'(ctx);
      rep.packet = packets_sent;
      rep.blk = BLK_IN_UNIT_W'(blk);
      rep.last = blk == nblk - 1;
      rep.pi_en = cfg.pi_en;
      rep.stride = words_per_block;
      rep.pos = ctx_blocks[ctx] + blk;
      for (int word = 0; word < words_per_block; word++) rep.words.push_back(random_word());
      guard = block_guard(rep.words);
      ref_expect = cfg.picfg.reftag + ctx_blocks[ctx] + blk;
      app_seen = (cfg.picfg.apptag & cfg.picfg.appmask) | (16'($urandom()) & ~cfg.picfg.appmask);
      ref_seen = (cfg.picfg.pit == 2'd3) ? $urandom() : ref_expect;
      if (blk == bad_block)
        corrupt(bad_kind, cfg.picfg.pit, cfg.picfg.appmask, guard, app_seen, ref_seen);
      rep.tuple = make_tuple(guard, app_seen, ref_seen);
      rep.status = '0;
      check_on = cfg.pi_en && (cfg.picfg.pit != 2'd0);
      escape = (app_seen == 16'hFFFF) && (cfg.picfg.pit != 2'd3 || ref_seen == '1);
      if (check_on && !escape) begin
        if (cfg.picfg.prchk[2] && guard != block_guard(rep.words)) begin
          rep.status = media(SC_GUARD_CHECK);
        end else if (cfg.picfg.prchk[1] && ((app_seen ^ cfg.picfg.apptag) & cfg.picfg.appmask) != 0)
        begin
          rep.status = media(SC_APPTAG_CHECK);
        end else if (cfg.picfg.prchk[0] && cfg.picfg.pit != 2'd3 && ref_seen != ref_expect) begin
          rep.status = media(SC_REFTAG_CHECK);
        end
      end
      for (int word = 0; word < words_per_block; word++) begin
        beat_t beat;
        beat.data  = rep.words[word];
        beat.tid   = CTX_W'(ctx);
        beat.tuser = '0;
        if (word == words_per_block - 1) begin
          beat.tuser[TUSER_BLK_END] = 1'b1;
          beat.tuser[PI_W-1:0] = cfg.pi_en ? user_tuple(guard, app_seen, ref_seen) : '0;
        end
        beat.tlast = (word == words_per_block - 1) && (blk == nblk - 1);
        beats.push_back(beat);
      end
      reps.push_back(rep);
    end

    // Wrong length: the block that holds the end fails, and the rest of a long packet is
    // dropped
    total = beats.size() + extra;
    if (total < 1) total = 1;
    if (extra < 0) begin
      end_blk = (total - 1) / words_per_block;
      while (beats.size() > total) void'(beats.pop_back());
      beats[total-1].tlast = 1'b1;
      while (reps.size() > end_blk + 1) void'(reps.pop_back());
      while (reps[end_blk].words.size() > total - end_blk * words_per_block)
      void'(reps[end_blk].words.pop_back());
    end else if (extra > 0) begin
      end_blk = nblk - 1;
      beats[beats.size()-1].tlast = 1'b0;
      for (int index = 0; index < extra; index++) begin
        beat_t beat;
        beat.data  = random_word();
        beat.tid   = CTX_W'(ctx);
        beat.tuser = '0;
        beat.tlast = index == extra - 1;
        beats.push_back(beat);
      end
    end
    if (extra != 0) begin
      if (report) wrong_packets++;
      reps[end_blk].last   = 1'b1;
      reps[end_blk].status = generic(SC_INTERNAL_ERROR);
      reps[end_blk].pos    = ctx_blocks[ctx];
      reps[end_blk].pi_en  = 1'b0;
    end

    foreach (beats[index]) rd_stream.push_back(beats[index]);
    if (report) foreach (reps[index]) expect_rep.push_back(reps[index]);
    // A failed command sends nothing more, so the context takes a new one next
    ctx_blocks[ctx] = (extra != 0) ? cfg.blocks : ctx_blocks[ctx] + nblk;
    if (report) packets_sent++;
  endtask

  // The next packet of a context's command, which is set up anew once it has had every block
  task automatic ingress_next(int ctx, int error_pct, bit report);
    int nblk;
    int bad_block;
    int extra;
    if (ctx_blocks[ctx] >= ctx_cfg[ctx].blocks) begin
      // The settings change only once the last packet's blocks have been counted
      bit pending;
      do begin
        pending = 1'b0;
        foreach (rd_stream[index]) if (int'(rd_stream[index].tid) == ctx) pending = 1'b1;
        if (pending) @(posedge clk);
      end while (pending);
      repeat (8) @(posedge clk);
      set_cfg(ctx, $urandom_range(3) != 0, 3'($urandom()), 2'($urandom_range(3)));
    end
    nblk = ctx_cfg[ctx].lba4k ? 1 : ctx_cfg[ctx].blocks - ctx_blocks[ctx];
    if (nblk > 8) nblk = 8;
    bad_block = ($urandom_range(99) < error_pct) ? $urandom_range(nblk - 1) : -1;
    extra = 0;
    if ($urandom_range(99) < error_pct / 4) begin
      extra = $urandom_range(1) ? $urandom_range(1, 40) :
          -$urandom_range(1, nblk * (ctx_cfg[ctx].lba4k ? 128 : 16) - 1);
    end
    ingress_packet(ctx, nblk, ctx_cfg[ctx].lba4k, bad_block, $urandom_range(5), report, extra);
  endtask

  // FTL read stream source
  always @(negedge clk) begin
    if (!ftl_rd_tvalid || rd_taken) begin
      if (ftl_rd_tvalid) void'(rd_stream.pop_front());
      ftl_rd_tvalid = 1'b0;
      if (rd_stream.size() != 0 && $urandom_range(99) < rd_valid_pct) begin
        ftl_rd_tvalid = 1'b1;
        ftl_rd_tdata = rd_stream[0].data;
        ftl_rd_tid = rd_stream[0].tid;
        ftl_rd_tuser = rd_stream[0].tuser;
        ftl_rd_tlast = rd_stream[0].tlast;
      end
    end
    rd_taken = 1'b0;
    ing.blk_ready = ($urandom_range(99) < blk_ready_pct);
  end

  int rd_beats = 0;
  int rd_first_cycle = -1;
  int rd_last_cycle = 0;
  int packets_opened = 0;
  bit rd_mid_packet = 1'b0;

  // A packet's first beat may be taken only once a chunk has been granted for it
  always @(posedge clk) begin
    if (rst_n && ftl_rd_tvalid && ftl_rd_tready && !discard_q && !unit_clear_q) begin
      if (!rd_mid_packet) begin
        packets_opened++;
        if (granted.size() < packets_opened) begin
          $error("read packet %0d taken with %0d chunks granted", packets_opened, granted.size());
          errors++;
        end
      end
      rd_mid_packet = !ftl_rd_tlast;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ftl_rd_tvalid && ftl_rd_tready) begin
      rd_taken = 1'b1;
      rd_beats++;
      if (rd_first_cycle < 0) rd_first_cycle = cycle;
      rd_last_cycle = cycle;
    end
    if (rst_n && discard_q && ftl_rd_tvalid && !ftl_rd_tready) begin
      $error("FTL read beat held during ftl_discard");
      errors++;
    end
    if (rst_n && ctrl.ftl_discard && ing_wr.valid && ing_wr.ready && discard_quiet) begin
      $error("buffer write during ftl_discard");
      errors++;
    end
  end


  // Block reports: status, position, and the words and tuple already in the chunk
  always @(posedge clk) begin
    if (rst_n && ing.blk_valid && ing.blk_ready) begin
      report_t want;
      reports_seen++;
      if (expect_rep.size() == 0) begin
        $error("unexpected block report for ctx %0d", ing.blk_ctx);
        errors++;
      end else begin
        int chunk_index;
        int words;
        want = expect_rep.pop_front();
        chunk_index = want.packet < granted.size() ? granted[want.packet] : -1;
        checks++;
        if (ing.blk_ctx !== want.ctx || int'(ing.blk_chunk) !== chunk_index ||
            ing.blk_idx !== want.blk || ing.blk_last !== want.last ||
            ing.blk_status !== want.status ||
            (want.status != '0 && int'(ing.blk_pos) != want.pos)) begin
          $error(
              "report ctx %0d chunk %0d blk %0d last %0d status %h pos %0d, expected %0d %0d %0d %0d %h %0d",
              ing.blk_ctx, ing.blk_chunk, ing.blk_idx, ing.blk_last, ing.blk_status, ing.blk_pos,
              want.ctx, chunk_index, want.blk, want.last, want.status, want.pos);
          errors++;
        end else begin
          words = want.words.size();
          for (int word = 0; word < words; word++) begin
            if (buf_data[chunk_index][int'(want.blk)*want.stride+word] !== want.words[word]) begin
              $error("ctx %0d block %0d word %0d not in chunk %0d at its report", want.ctx,
                     want.blk, word, chunk_index);
              errors++;
              break;
            end
          end
          if (want.pi_en && buf_pi[chunk_index][want.blk] !== want.tuple) begin
            $error("ctx %0d block %0d PI tuple not in chunk %0d at its report", want.ctx, want.blk,
                   chunk_index);
            errors++;
          end
          if (want.last) chunk_pool.push_back(chunk_index);
        end
      end
    end
  end

  // PHASES
  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    while ((expect_wr.size() != 0 || expect_done.size() != 0 || expect_rep.size() != 0 ||
            rd_stream.size() != 0 || unit_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (expect_wr.size() != 0 || expect_done.size() != 0 || expect_rep.size() != 0 ||
        rd_stream.size() != 0) begin
      $error("traffic did not finish: %0d beats, %0d dones, %0d reports, %0d read beats left",
             expect_wr.size(), expect_done.size(), expect_rep.size(), rd_stream.size());
      errors++;
    end
  endtask

  int egress_chunk = 1;

  task automatic random_egress(int unit_count, int error_pct);
    for (int unit = 0; unit < unit_count; unit++) begin
      bit lba4k;
      bit pi_en;
      bit pract;
      logic [2:0] prchk;
      logic [1:0] pit;
      int bad_block;
      int bad_kind;
      lba4k = $urandom_range(3) == 0;
      pi_en = $urandom_range(3) != 0;
      pract = $urandom_range(5) == 0;
      prchk = 3'($urandom());
      pit = 2'($urandom_range(3));
      bad_block = ($urandom_range(99) < error_pct) ? $urandom_range(lba4k ? 0 : 7) : -1;
      bad_kind = $urandom_range(5);
      // A chunk is reused only long after its unit has left
      egress_unit($urandom_range(NumCtx - 1), egress_chunk, $urandom_range(1, 8), lba4k, pi_en,
                  pract, prchk, pit, bad_block, bad_kind, $urandom_range(15) == 0);
      egress_chunk = (egress_chunk % (FirstReadChunk - 1)) + 1;
      while (unit_queue.size() > 2) @(posedge clk);
    end
  endtask

  task automatic random_ingress(int packets, int error_pct);
    for (int packet = 0; packet < packets; packet++) begin
      ingress_next($urandom_range(7), error_pct, 1'b1);
      while (rd_stream.size() > 300) @(posedge clk);
    end
  endtask

  // MAIN
  initial begin
    int seed;
    int max_cycles;
    int rate_only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("rate=%d", rate_only)) rate_only = 0;
    rate_check = rate_only != 0;
    void'($urandom(seed));

    ctrl.clear_next = 1'b0;
    ctrl.quiesce = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ing.cfg_valid = 1'b0;
    ftl_rd_tvalid = 1'b0;
    for (int index = FirstReadChunk; index < NumChunks; index++) chunk_pool.push_back(index);

    // Model self-check: the T10-DIF check value of "123456789"
    begin
      logic [15:0] crc;
      string text;
      text = "123456789";
      crc  = '0;
      for (int index = 0; index < text.len(); index++) crc = crc_bits(crc, text[index]);
      if (crc != 16'hD0DB) begin
        $error("model CRC of 123456789 is %h, expected d0db", crc);
        errors++;
      end
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      set_cfg(ctx, $urandom_range(3) != 0, 3'($urandom()), 2'($urandom_range(3)));
    end

    fork
      begin
        if (!rate_only) begin
          // Clean traffic on both streams, then errors, then both at once
          $display("egress: 60 units, no errors");
          random_egress(60, 0);
          wait_quiet(100000);
          $display("egress: 120 units with check errors and abandons");
          random_egress(120, 40);
          wait_quiet(100000);
          $display("ingress: 60 packets, no errors");
          random_ingress(60, 0);
          wait_quiet(100000);
          $display("ingress: 120 packets with check errors");
          random_ingress(120, 40);
          wait_quiet(100000);
          $display("both streams at once");
          fork
            random_egress(100, 20);
            random_ingress(100, 20);
          join
          wait_quiet(100000);
          sweep_phase();
          chunk_wait_phase();
          clear_phase();
          discard_phase();
          $display("after clear");
          fork
            random_egress(30, 20);
            random_ingress(30, 20);
          join
          wait_quiet(100000);
        end
        rate_phase(1'b0);
        rate_phase(1'b1);
      end
      begin
        repeat (max_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    $display("%0d checks, %0d egress units, %0d block reports, %0d read packets of a wrong length",
             checks, egr_units_done, reports_seen, wrong_packets);
    if (!rate_only && wrong_packets < 5) begin
      $error("only %0d read packets of a wrong length were sent", wrong_packets);
      errors++;
    end
    if (checks < 100) begin
      $error("only %0d checks were made", checks);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "pi test failed");
    end
    $finish;
  end

  // FTL abort: every beat is taken and dropped, then a soft clear
  task automatic discard_phase();
    int granted_before;
    int reports_before;
    $display("ftl_discard with packets in flight");
    granted_before = granted.size();
    reports_before = reports_seen;
    @(negedge clk);
    ctrl.ftl_discard = 1'b1;
    repeat (4) @(posedge clk);
    discard_quiet  = 1'b1;
    granted_before = granted.size();
    reports_before = reports_seen;
    for (int packet = 0; packet < 6; packet++) begin
      ingress_packet($urandom_range(7), $urandom_range(1, 8), $urandom_range(1), -1, 0, 1'b0);
    end
    while (rd_stream.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (granted.size() != granted_before || reports_seen != reports_before) begin
      $error("ftl_discard took a chunk or reported a block");
      errors++;
    end
    @(negedge clk);
    ctrl.ftl_discard = 1'b0;
    discard_quiet = 1'b0;
    ctrl.clear_next = 1'b1;
    repeat (NumCtx + 64) @(posedge clk);
    @(negedge clk);
    ctrl.clear_next = 1'b0;
    restart_after_clear();
  endtask

  // The clear dropped every packet position and context, so grants restart with the next
  // packet and every context is set up again, as after a controller reset
  task automatic restart_after_clear();
    granted.delete();
    packets_sent   = 0;
    packets_opened = 0;
    rd_mid_packet  = 1'b0;
    expect_rep.delete();
    chunk_pool.delete();
    alloc_offer = 1'b0;
    for (int index = FirstReadChunk; index < NumChunks; index++) chunk_pool.push_back(index);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      set_cfg(ctx, $urandom_range(3) != 0, 3'($urandom()), 2'($urandom_range(3)));
    end
  endtask

  // Clear raised while both streams move, with beats inside every stage
  task automatic clear_phase();
    $display("clear in mid-traffic");
    fork
      random_egress(30, 20);
      random_ingress(30, 20);
    join_none
    repeat ($urandom_range(150, 400)) @(posedge clk);

    // The drain: the open packet finishes, then nothing starts until the clear
    @(negedge clk);
    ctrl.quiesce = 1'b1;
    disable fork;
    begin
      int waited;
      waited = 0;
      while ((ctrl.pi_busy || ftl_wr_tvalid) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited == 2000) begin
        $error("the open FTL write packet did not finish during quiesce");
        errors++;
      end
    end
    repeat (200) @(posedge clk);
    if (ctrl.pi_busy) begin
      $error("an FTL write packet started during quiesce");
      errors++;
    end
    @(negedge clk);
    ctrl.clear_next   = 1'b1;
    ctrl.quiesce = 1'b0;
    unit_queue.delete();
    rd_stream.delete();
    egr.valid = 1'b0;
    ftl_rd_tvalid = 1'b0;
    repeat (40) @(posedge clk);
    expect_wr.delete();
    expect_done.delete();
    read_queue.delete();
    pi_queue.delete();
    @(negedge clk);
    ctrl.clear_next   = 1'b0;
    egress_chunk = 1;
    restart_after_clear();
    $display("after the mid-traffic clear");
    fork
      random_egress(30, 20);
      random_ingress(30, 20);
    join
    wait_quiet(100000);
  endtask

  // Every type on both block sizes, PRACT on and off, each failure kind, in both directions
  task automatic sweep_phase();
    int ctx;
    $display("sweep of types, formats, PRACT and failures");
    ctx = 0;
    for (int pit = 0; pit < 4; pit++) begin
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        for (int pract = 0; pract < 2; pract++) begin
          for (int kind = -1; kind < 6; kind++) begin
            egress_unit(ctx % NumCtx, egress_chunk, 8, lba4k[0], 1'b1, pract[0], 3'b111, 2'(pit),
                        (kind < 0) ? -1 : $urandom_range(lba4k ? 0 : 7), (kind < 0) ? 0 : kind,
                        1'b0);
            egress_chunk = (egress_chunk % (FirstReadChunk - 1)) + 1;
            ctx++;
            while (unit_queue.size() > 2) @(posedge clk);
          end
        end
      end
    end
    wait_quiet(100000);
    for (int pit = 0; pit < 4; pit++) begin
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        for (int kind = -1; kind < 6; kind++) begin
          set_cfg(8, 1'b1, 3'b111, 2'(pit), lba4k, lba4k ? 2 : 16);
          // Two packets of one command, the second checked from where the first ended
          ingress_packet(8, 8, lba4k[0], -1, 0, 1'b1);
          ingress_packet(8, 8, lba4k[0], (kind < 0) ? -1 : $urandom_range(lba4k ? 0 : 7),
                         (kind < 0) ? 0 : kind, 1'b1);
          wait_quiet(100000);
        end
      end
    end
  endtask

  // Chunks are granted late and sometimes not at all for a while
  task automatic chunk_wait_phase();
    $display("ingress with chunks granted late");
    alloc_ready_pct = 5;
    alloc_on_request = 1'b1;
    random_ingress(40, 10);
    wait_quiet(200000);
    alloc_on_request = 1'b0;
    alloc_ready_pct = 60;
  endtask

  // Both streams with no backpressure, measured from first to last beat
  task automatic rate_phase(bit pi_on);
    real wr_rate;
    real rd_rate;
    wr_ready_ftl_pct = 100;
    rd_ready_pct = 100;
    // The buffer answers a read four cycles after taking it
    read_latency_min = 4;
    read_latency_spread = 0;
    wr_ready_pct = 100;
    rd_valid_pct = 100;
    blk_ready_pct = 100;
    alloc_ready_pct = 100;
    wr_beats = 0;
    rd_beats = 0;
    wr_first_cycle = -1;
    rd_first_cycle = -1;
    for (int ctx = 0; ctx < 8; ctx++)
      set_cfg(ctx, pi_on, 3'b111, 2'd1, ctx % 2, (ctx % 2) ? 5 : 40);
    fork
      for (int unit = 0; unit < 40; unit++) begin
        egress_unit(unit % 8, (unit % (FirstReadChunk - 1)) + 1, 8, unit % 2, pi_on, 1'b0, 3'b111,
                    2'd1, -1, 0, 1'b0);
        while (unit_queue.size() > 2) @(posedge clk);
      end
      for (int packet = 0; packet < 40; packet++) begin
        ingress_packet(packet % 8, 8, packet % 2, -1, 0, 1'b1);
        while (rd_stream.size() > 300) @(posedge clk);
      end
    join
    wait_quiet(100000);
    wr_rate = real'(wr_beats) / real'(wr_last_cycle - wr_first_cycle + 1);
    rd_rate = real'(rd_beats) / real'(rd_last_cycle - rd_first_cycle + 1);
    $display("throughput with PI %0s, both streams busy: write %0.3f, read %0.3f beats a cycle",
             pi_on ? "on" : "off", wr_rate, rd_rate);
    if (rate_check && (wr_rate < 1.0 || rd_rate < 1.0)) begin
      $error("below 32 bytes a cycle on a stream");
      errors++;
    end
  endtask

endmodule
