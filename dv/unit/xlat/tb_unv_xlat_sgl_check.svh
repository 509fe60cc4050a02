  // SEGMENT READ RESPONDER: random latency, 600 cycles on slow blocks, out of order,
  // beats interleaved, an error on each beat whose requested bytes meet a bad block
  typedef struct {
    int unsigned tag;
    longint unsigned addr;
    int unsigned len;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  bit tag_busy[LTAG_NUM];

  function automatic bit range_slow(longint unsigned addr, int unsigned bytes);
    for (longint unsigned b = addr >> 5; b <= (addr + bytes - 1) >> 5; b++) begin
      if (slow_block.exists(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    rd.req_ready <= ($urandom % 4) != 0;
    rd.rsp_valid <= 1'b0;
    if (rst_n && rd.req_valid && rd.req_ready) begin
      read_t r;
      if (tag_busy[rd.req_tag]) begin
        $error("list tag %0d reused while busy", rd.req_tag);
        errors++;
      end
      tag_busy[rd.req_tag] = 1'b1;
      r.tag = rd.req_tag;
      r.addr = rd.req_addr;
      r.len = rd.req_len;
      r.beats = (rd.req_addr[4:0] + rd.req_len + 31) / 32;
      r.sent = 0;
      r.due = cycle + (range_slow(rd.req_addr, rd.req_len) ? 600 : rnd(2, 60));
      reads.push_back(r);
    end
    if (reads.size() > 0 && ($urandom % 3) != 0) begin
      int unsigned pick;
      pick = rnd(0, reads.size() - 1);
      if (reads[pick].due <= cycle) begin
        longint unsigned window;
        longint unsigned first;
        longint unsigned last;
        window = (reads[pick].addr & ~64'h1F) + 32 * reads[pick].sent;
        first = (window > reads[pick].addr) ? window : reads[pick].addr;
        last = ((window + 31) < (reads[pick].addr + reads[pick].len - 1)) ? window + 31 :
            reads[pick].addr + reads[pick].len - 1;
        rd.rsp_valid <= 1'b1;
        rd.rsp_tag   <= LTAG_W'(reads[pick].tag);
        for (int k = 0; k < 4; k++) rd.rsp_data[k*64+:64] <= read_qword(window + 8 * k);
        reads[pick].sent++;
        rd.rsp_last <= reads[pick].sent == reads[pick].beats;
        rd.rsp_err  <= range_bad(first, int'(last - first + 1));
        if (reads[pick].sent == reads[pick].beats) begin
          tag_busy[reads[pick].tag] = 1'b0;
          reads.delete(pick);
        end
      end
    end
  end

  // SEGMENT CHECKER
  bit in_request[2] = '{1'b0, 1'b0};
  int unsigned current_ctx[2];
  longint unsigned first_segment[NumCtx];
  int unsigned pieces_seen = 0;
  int unsigned fail_pulse = 0;  // cycles of a failed data read told for fail_ctx_tb
  int unsigned fail_ctx_tb = 0;

  always @(posedge clk) begin
    seg.ready <= ($urandom % 4) != 0;
    seg.h2c_room <= ($urandom % 4) != 0;
    seg.c2h_room <= ($urandom % 4) != 0;
    seg.fail_valid <= (fail_pulse != 0);
    seg.fail_ctx <= CTX_W'(fail_ctx_tb);
    if (fail_pulse != 0) fail_pulse--;
    if (rst_n && seg.valid && seg.ready) begin
      int unsigned ctx;
      ctx = seg.ctx;
      if (first_segment[ctx] == 0) first_segment[ctx] = cycle;
      if (in_request[seg.dir] && ctx != current_ctx[seg.dir]) begin
        $error("segments of two requests mixed: ctx %0d inside ctx %0d", ctx,
               current_ctx[seg.dir]);
        errors++;
      end
      in_request[seg.dir]  = !seg.last;
      current_ctx[seg.dir] = ctx;
      if (expected[ctx].size() == 0) begin
        $error("segment for ctx %0d with no request outstanding", ctx);
        errors++;
      end else if (expected[ctx][0].chunk != seg.chunk || expected[ctx][0].dir != seg.dir) begin
        $error("ctx %0d segment chunk %0d dir %0d, expected %0d %0d", ctx, seg.chunk, seg.dir,
               expected[ctx][0].chunk, expected[ctx][0].dir);
        errors++;
      end else if (seg.err && expected[ctx][0].told) begin
        if (!seg.last || seg.status != mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR)) begin
          $error("ctx %0d failed with %h after its data read was told failed", ctx, seg.status);
          errors++;
        end
        failed_seen++;
        void'(expected[ctx].pop_front());
        requests_checked++;
      end else if (seg.err) begin
        int unsigned fail_at;
        fail_at = expected[ctx][0].sticky ? 0 : expected[ctx][0].fail_at;
        if (!seg.last || seg.status != expected[ctx][0].status ||
            expected[ctx][0].next != fail_at || (!expected[ctx][0].sticky &&
            expected[ctx][0].fail_at == 32'hFFFF_FFFF)) begin
          $error("ctx %0d failed with %h after %0d bytes, expected %h after %0d", ctx,
                 seg.status, expected[ctx][0].next, expected[ctx][0].status, fail_at);
          errors++;
        end
        failed_seen++;
        void'(expected[ctx].pop_front());
        requests_checked++;
      end else begin
        if (expected[ctx][0].sticky) begin
          $error("ctx %0d gave data after its command failed", ctx);
          errors++;
        end
        if (seg.len == 0 || int'(seg.haddr[11:0]) + int'(seg.len) > 4096) begin
          $error("segment %h len %0d is empty or crosses a host page", seg.haddr, seg.len);
          errors++;
        end
        if (seg.target == SEG_DISCARD && seg.dir != DIR_C2H) begin
          $error("ctx %0d bit bucket on a host read", ctx);
          errors++;
        end
        for (int unsigned i = 0; i < seg.len; i++) begin
          item_t it;
          int unsigned n;
          n = expected[ctx][0].next;
          if (n >= expected[ctx][0].items.size() || n >= expected[ctx][0].fail_at) begin
            $error("ctx %0d segment runs past the request's bytes", ctx);
            errors++;
            break;
          end
          it = expected[ctx][0].items[n];
          if (it.addr == Discard) begin
            if (seg.target != SEG_DISCARD || (it.key & 32'hFFF) != ((seg.boff + i) & 32'hFFF)) begin
              $error("ctx %0d byte %0d (key %h) should be discarded, got target %0d boff %0d",
                     ctx, n, it.key, seg.target, seg.boff + i);
              errors++;
              break;
            end
          end else if (seg.target == SEG_DISCARD ||
                       it.key != (seg.target == SEG_PI ? 32'h10000 : 0) + seg.boff + i ||
                       it.addr != seg.haddr + i) begin
            $error("ctx %0d byte %0d: key %h host %h, expected key %h host %h", ctx, n,
                   (seg.target == SEG_PI ? 32'h10000 : 0) + seg.boff + i, seg.haddr + i,
                   it.key, it.addr);
            errors++;
            break;
          end
          expected[ctx][0].next++;
        end
        if (seg.more) begin
          // A piece ends where the walk ran out of descriptors, never at the request's end
          if (!seg.last || expected[ctx][0].next >= expected[ctx][0].items.size()) begin
            $error("ctx %0d piece ended after %0d of %0d bytes (last %0d)", ctx,
                   expected[ctx][0].next, expected[ctx][0].items.size(), seg.last);
            errors++;
          end
          pieces_seen++;
        end else if (seg.last) begin
          if (expected[ctx][0].next != expected[ctx][0].items.size()) begin
            $error("ctx %0d request ended after %0d of %0d bytes", ctx, expected[ctx][0].next,
                   expected[ctx][0].items.size());
            errors++;
          end
          void'(expected[ctx].pop_front());
          requests_checked++;
        end
      end
      if (errors > 20) $fatal(1, "too many errors");
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // SCENARIOS
  // The 13 KB read of the reference article: three regions of 3, 4 and 4 KiB. They add to
  // 11 KiB, so the last 2 KiB is taken as a bit bucket. SGL1 is a Last Segment descriptor
  // and the segment holds the four descriptors.
  task automatic article_read();
    command_t cmd;
    longint unsigned segment;
    cmd.ctx = 0;
    cmd.dir = DIR_C2H;
    cmd.layout = '0;
    cmd.layout.sgl = 1'b1;
    cmd.total = 13 * 1024;
    cmd.unit = 512;
    segment = alloc(64, 16);
    put_desc(segment, alloc(3072, 1), 3072, 0);
    put_desc(segment + 16, alloc(4096, 1), 4096, 0);
    put_desc(segment + 32, alloc(4096, 1), 4096, 0);
    put_desc(segment + 48, 0, 2048, 1);
    cmd.prp1 = segment;
    cmd.prp2 = {4'h3, 4'h0, 24'h0, 32'd64};
    cmd.data = walk_sgl(cmd.prp1, cmd.prp2, 1'b1, 0, cmd.dir, 1'b0);
    if (cmd.data.ext.size() != 4 || cmd.data.ext[3].addr != Discard ||
        cmd.data.fail_pos != 13 * 1024) begin
      $error("article SGL walked to %0d extents ending at %0d", cmd.data.ext.size(),
             cmd.data.fail_pos);
      errors++;
    end
    run_mix('{cmd});
    drain();
  endtask

  // A request whose segment read takes 600 cycles must not hold up other contexts. The slow
  // command has two requests, so the second waits for its busy walker while ctx 6 passes.
  task automatic pass_by();
    command_t slow;
    command_t fast;
    longint unsigned segment;
    longint unsigned sent;
    slow = random_command(5);
    slow.dir = DIR_C2H;
    slow.layout = '0;
    slow.layout.sgl = 1'b1;
    slow.total = 1024;
    slow.unit = 512;
    segment = alloc(32, 32);
    put_desc(segment, alloc(1024, 1), 1024, 0);
    slow_block[segment>>5] = 1'b1;
    slow.prp1 = segment;
    slow.prp2 = {4'h3, 4'h0, 24'h0, 32'd16};
    slow.data = walk_sgl(slow.prp1, slow.prp2, 1'b1, 0, slow.dir, 1'b0);
    fast = (rnd(0, 1) != 0) ? prp_command(6) : random_command(6);
    if (fast.layout.sgl) begin
      fast.layout.ms8 = 1'b0;
      fast.total = 4096;
      make_command(fast, 0, 1'b0, 3, 1);
    end
    first_segment[5] = 0;
    first_segment[6] = 0;
    run_mix('{slow});
    sent = cycle;
    run_mix('{fast});
    drain();
    if (first_segment[6] == 0 || first_segment[6] > first_segment[5] ||
        first_segment[6] > sent + 300) begin
      $error("request of ctx 6 sent at %0d gave its first segment at %0d, the slow one at %0d",
             sent, first_segment[6], first_segment[5]);
      errors++;
    end
  endtask

  // Requests that skip ahead and go back: the walk skips forward, or restarts from SGL1
  task automatic out_of_order();
    command_t cmd;
    cmd = random_command(7);
    cmd.dir = DIR_C2H;
    cmd.layout.ms8 = 1'b1;
    cmd.layout.ext = rnd(0, 1);
    cmd.layout.pi_xfer = 1'b1;
    cmd.layout.msgl = 1'b1;
    cmd.layout.lba4k = 1'b0;
    cmd.total = 16384;
    make_command(cmd, 0, 1'b0, 9, 4);
    ctx_failed[7] = 1'b0;
    send_request(cmd, 1'b1, 0, 4096);
    send_request(cmd, 1'b0, 8192, 4096);
    send_request(cmd, 1'b0, 4096, 4096);
    send_request(cmd, 1'b0, 12288, 4096);
    drain();
  endtask

  // Chains of segments that hold no bytes: 16 segment descriptors in a row are followed and
  // the 17th fails with 0/0Dh. A segment that points to itself fails the same way, and its
  // walker is free again for the next command.
  task automatic chain_sgl(inout command_t cmd, input int unsigned links, input bit empty_data,
                           input bit loop);
    longint unsigned seg_addr[$];
    for (int unsigned k = 0; k < links; k++) seg_addr.push_back(alloc(32, 16));
    for (int unsigned k = 0; k + 1 < links; k++) begin
      if (empty_data) begin
        put_desc(seg_addr[k], alloc(16, 1), 0, 0);
        put_desc(seg_addr[k] + 16, loop ? seg_addr[k] : seg_addr[k+1],
                 (loop || k + 2 < links) ? 32 : 16, 2);
      end else begin
        put_desc(seg_addr[k], loop ? seg_addr[k] : seg_addr[k+1], 16, 2);
      end
    end
    put_desc(seg_addr[links-1], alloc(cmd.total, 1), cmd.total, 0);
    cmd.prp1 = seg_addr[0];
    cmd.prp2 = {4'h2, 4'h0, 24'h0, empty_data && links > 1 ? 32'd32 : 32'd16};
    cmd.data = walk_sgl(cmd.prp1, cmd.prp2, 1'b1, 0, cmd.dir, 1'b0);
  endtask

  task automatic chain_bound();
    command_t cmd;
    int unsigned links[4] = '{16, 17, 17, 3};
    bit empty[4] = '{1'b0, 1'b0, 1'b1, 1'b0};
    bit loop[4] = '{1'b0, 1'b0, 1'b0, 1'b1};
    int unsigned failed_before;
    for (int k = 0; k < 4; k++) begin
      for (int dir = 0; dir < 2; dir++) begin
        cmd.ctx = 12;
        cmd.dir = unv_dir_e'(dir);
        cmd.layout = '0;
        cmd.layout.sgl = 1'b1;
        cmd.total = 2048;
        cmd.unit = 1024;
        cmd.meta.ext.delete();
        cmd.meta.fail_pos = ~64'h0;
        chain_sgl(cmd, links[k], empty[k], loop[k]);
        if ((links[k] == 16) != (cmd.data.fail_pos == 2048 &&
            cmd.data.fail_status == mk_status(SCT_GENERIC, SC_SGL_DATA_LEN))) begin
          $error("chain of %0d links walked to %0d with %h", links[k], cmd.data.fail_pos,
                 cmd.data.fail_status);
          errors++;
        end
        failed_before = failed_seen;
        run_mix('{cmd});
        drain();
        if ((links[k] != 16) != (failed_seen != failed_before)) begin
          $error("chain of %0d links (empty %0d, loop %0d) gave %0d failed requests", links[k],
                 empty[k], loop[k], failed_seen - failed_before);
          errors++;
        end
      end
    end
  endtask

  // A new command on a context restarts its walker while the old command's segment read is
  // still out. The old read's descriptors must never be used, and the new command must not
  // wait for it unless it needs the same list tag.
  task automatic stale_read();
    command_t old_cmd;
    command_t new_cmd;
    longint unsigned first_seg;
    longint unsigned slow_seg;
    longint unsigned next_seg;
    longint unsigned sent;
    for (int variant = 0; variant < 2; variant++) begin
      old_cmd.ctx = 13;
      old_cmd.dir = DIR_C2H;
      old_cmd.layout = '0;
      old_cmd.layout.sgl = 1'b1;
      old_cmd.total = 8192;
      old_cmd.unit = 4096;
      old_cmd.meta.ext.delete();
      old_cmd.meta.fail_pos = ~64'h0;
      first_seg = alloc(32, 32);
      slow_seg = alloc(32, 32);
      put_desc(first_seg, alloc(4096, 1), 4096, 0);
      put_desc(first_seg + 16, slow_seg, 16, 3);
      put_desc(slow_seg, alloc(4096, 1), 4096, 0);
      slow_block[slow_seg>>5] = 1'b1;
      old_cmd.prp1 = first_seg;
      old_cmd.prp2 = {4'h2, 4'h0, 24'h0, 32'd32};
      old_cmd.data = walk_sgl(old_cmd.prp1, old_cmd.prp2, 1'b1, 0, old_cmd.dir, 1'b0);
      ctx_failed[13] = 1'b0;
      send_request(old_cmd, 1'b1, 0, 4096);
      drain();
      repeat (20) @(posedge clk);

      // The old command ends here, with its read-ahead of the slow segment still out
      new_cmd = old_cmd;
      new_cmd.dir = unv_dir_e'(variant);
      if (variant == 0) begin
        new_cmd.prp1 = alloc(8192, 1);
        new_cmd.prp2 = {4'h0, 4'h0, 24'h0, 32'd8192};
      end else begin
        next_seg = alloc(32, 32);
        put_desc(next_seg, alloc(8192, 1), 8192, 0);
        new_cmd.prp1 = next_seg;
        new_cmd.prp2 = {4'h3, 4'h0, 24'h0, 32'd16};
      end
      new_cmd.data = walk_sgl(new_cmd.prp1, new_cmd.prp2, 1'b1, 0, new_cmd.dir, 1'b0);
      ctx_failed[13] = 1'b0;
      first_segment[13] = 0;
      sent = cycle;
      send_request(new_cmd, 1'b1, 0, 4096);
      send_request(new_cmd, 1'b0, 4096, 4096);
      drain();
      if (variant == 0 && first_segment[13] > sent + 300) begin
        $error("new command on ctx 13 sent at %0d waited for the stale read until %0d", sent,
               first_segment[13]);
        errors++;
      end
      slow_block.delete(slow_seg >> 5);
    end
  endtask

  // A read request that needs more descriptors than its walk holds runs out of them while a
  // 600-cycle segment read is out. Later requests of both directions, one of them a read like
  // it, must still get their segments at once, and the long request ends in pieces.
  task automatic no_stall();
    command_t long_cmd;
    command_t other;
    command_t same;
    longint unsigned seg_a;
    longint unsigned seg_b;
    longint unsigned sent;
    int unsigned pieces_before;
    long_cmd.ctx = 14;
    long_cmd.dir = DIR_C2H;
    long_cmd.layout = '0;
    long_cmd.layout.sgl = 1'b1;
    long_cmd.total = 4096;
    long_cmd.unit = 4096;
    long_cmd.meta.ext.delete();
    long_cmd.meta.fail_pos = ~64'h0;
    seg_a = alloc(16 * 21, 16);
    seg_b = alloc(16 * 20, 32);
    for (int k = 0; k < 20; k++) put_desc(seg_a + 16 * k, alloc(100, 1), 100, 0);
    put_desc(seg_a + 16 * 20, seg_b, 16 * 20, 3);
    for (int k = 0; k < 20; k++) put_desc(seg_b + 16 * k, alloc(200, 1), k == 19 ? 296 : 100, 0);
    slow_block[seg_b>>5] = 1'b1;
    long_cmd.prp1 = seg_a;
    long_cmd.prp2 = {4'h2, 4'h0, 24'h0, 32'(16 * 21)};
    long_cmd.data = walk_sgl(long_cmd.prp1, long_cmd.prp2, 1'b1, 0, long_cmd.dir, 1'b0);

    other = prp_command(15);
    other.dir = DIR_H2C;
    same = prp_command(11);
    same.dir = DIR_C2H;

    ctx_failed[11] = 1'b0;
    ctx_failed[14] = 1'b0;
    ctx_failed[15] = 1'b0;
    first_segment[11] = 0;
    first_segment[14] = 0;
    first_segment[15] = 0;
    pieces_before = pieces_seen;
    send_request(long_cmd, 1'b1, 0, 4096);
    while (first_segment[14] == 0) @(posedge clk);
    // Long enough for the walk to use up its queue, well short of the slow read
    repeat (150) @(posedge clk);
    sent = cycle;
    send_request(other, 1'b1, 0, other.total);
    send_request(same, 1'b1, 0, same.total);
    while ((first_segment[15] == 0 || first_segment[11] == 0) && cycle < sent + 2000) begin
      @(posedge clk);
    end
    if (first_segment[15] == 0 || first_segment[15] > sent + 100 || first_segment[11] == 0 ||
        first_segment[11] > sent + 100 || expected[14].size() == 0) begin
      $error("ctx 15 and 11 sent at %0d gave their first segments at %0d and %0d, ctx 14 still open %0d",
             sent, first_segment[15], first_segment[11], expected[14].size());
      errors++;
    end
    drain();
    if (pieces_seen == pieces_before) begin
      $error("ctx 14 needed 41 descriptors and came in one piece");
      errors++;
    end
    slow_block.delete(seg_b >> 5);
  endtask

  // A six-unit read whose first unit waits for a 600-cycle segment read, with its five later
  // requests sent at once. They must not take the request port from other contexts, whose
  // first segments must come within 200 cycles.
  task automatic held_context();
    command_t long_cmd;
    command_t other;
    command_t same;
    longint unsigned seg_a;
    longint unsigned seg_b;
    longint unsigned sent;
    long_cmd.ctx = 12;
    long_cmd.dir = DIR_C2H;
    long_cmd.layout = '0;
    long_cmd.layout.sgl = 1'b1;
    long_cmd.total = 6 * 4096;
    long_cmd.unit = 4096;
    long_cmd.meta.ext.delete();
    long_cmd.meta.fail_pos = ~64'h0;
    seg_a = alloc(16 * 21, 16);
    seg_b = alloc(16, 32);
    for (int k = 0; k < 20; k++) put_desc(seg_a + 16 * k, alloc(100, 1), 100, 0);
    put_desc(seg_a + 16 * 20, seg_b, 16, 3);
    put_desc(seg_b, alloc(6 * 4096 - 2000, 1), 6 * 4096 - 2000, 0);
    slow_block[seg_b>>5] = 1'b1;
    long_cmd.prp1 = seg_a;
    long_cmd.prp2 = {4'h2, 4'h0, 24'h0, 32'(16 * 21)};
    long_cmd.data = walk_sgl(long_cmd.prp1, long_cmd.prp2, 1'b1, 0, long_cmd.dir, 1'b0);

    other = prp_command(15);
    other.dir = DIR_H2C;
    same = prp_command(11);
    same.dir = DIR_C2H;

    ctx_failed[11] = 1'b0;
    ctx_failed[12] = 1'b0;
    ctx_failed[15] = 1'b0;
    first_segment[11] = 0;
    first_segment[12] = 0;
    first_segment[15] = 0;
    send_request(long_cmd, 1'b1, 0, 4096);
    while (first_segment[12] == 0) @(posedge clk);
    repeat (150) @(posedge clk);
    sent = cycle;
    for (int unit = 1; unit < 6; unit++) send_request(long_cmd, 1'b0, 4096 * unit, 4096);
    send_request(other, 1'b1, 0, other.total);
    send_request(same, 1'b1, 0, same.total);
    while ((first_segment[15] == 0 || first_segment[11] == 0) && cycle < sent + 2000) begin
      @(posedge clk);
    end
    if (first_segment[15] == 0 || first_segment[15] > sent + 200 || first_segment[11] == 0 ||
        first_segment[11] > sent + 200 || expected[12].size() == 0) begin
      $error("ctx 15 and 11 sent behind five held requests of ctx 12 from %0d gave their first segments at %0d and %0d, ctx 12 still open %0d",
             sent, first_segment[15], first_segment[11], expected[12].size());
      errors++;
    end
    drain();
    slow_block.delete(seg_b >> 5);
  endtask

  // The same long read, told of a failed data read of its command while the walk waits for
  // the held segment. The rest of the request must end at once with 0/04h.
  task automatic told_failed();
    command_t long_cmd;
    longint unsigned seg_a;
    longint unsigned seg_b;
    longint unsigned told_at;
    long_cmd.ctx = 9;
    long_cmd.dir = DIR_C2H;
    long_cmd.layout = '0;
    long_cmd.layout.sgl = 1'b1;
    long_cmd.total = 4096;
    long_cmd.unit = 4096;
    long_cmd.meta.ext.delete();
    long_cmd.meta.fail_pos = ~64'h0;
    seg_a = alloc(16 * 21, 16);
    seg_b = alloc(16 * 20, 32);
    for (int k = 0; k < 20; k++) put_desc(seg_a + 16 * k, alloc(100, 1), 100, 0);
    put_desc(seg_a + 16 * 20, seg_b, 16 * 20, 3);
    for (int k = 0; k < 20; k++) put_desc(seg_b + 16 * k, alloc(200, 1), k == 19 ? 296 : 100, 0);
    slow_block[seg_b>>5] = 1'b1;
    long_cmd.prp1 = seg_a;
    long_cmd.prp2 = {4'h2, 4'h0, 24'h0, 32'(16 * 21)};
    long_cmd.data = walk_sgl(long_cmd.prp1, long_cmd.prp2, 1'b1, 0, long_cmd.dir, 1'b0);

    ctx_failed[9] = 1'b0;
    first_segment[9] = 0;
    send_request(long_cmd, 1'b1, 0, 4096);
    while (first_segment[9] == 0) @(posedge clk);
    repeat (150) @(posedge clk);
    if (expected[9].size() == 0) begin
      $error("ctx 9 ended before its held segment read returned");
      errors++;
    end else begin
      expected[9][0].told = 1'b1;
      ctx_failed[9] = 1'b1;
      ctx_status[9] = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      @(negedge clk);
      fail_ctx_tb = 9;
      fail_pulse = 1;
      told_at = cycle;
      while (expected[9].size() != 0 && cycle < told_at + 2000) @(posedge clk);
      if (expected[9].size() != 0 || cycle > told_at + 50) begin
        $error("ctx 9 told at %0d ended at %0d, open %0d", told_at, cycle, expected[9].size());
        errors++;
      end
    end
    drain();
    repeat (700) @(posedge clk);
    slow_block.delete(seg_b >> 5);
  endtask

  // WALK END
  // A chain of two-descriptor segments, each a 512-byte Data Block and the pointer to the
  // next, which runs far past a 4 KiB request. Once the walk is ended, by its completion or
  // by a failed data read told to it, no segment read of it may start. A read already on the
  // port then is let through.
  longint unsigned watch_seg[$];
  bit watch_arm = 1'b0;
  bit watching = 1'b0;
  longint unsigned watch_allow;
  int unsigned late_reads = 0;

  function automatic bit watched(longint unsigned addr);
    foreach (watch_seg[i]) begin
      if (addr >= watch_seg[i] && addr < watch_seg[i] + 32) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (watch_arm) begin
      watch_arm = 1'b0;
      watching = 1'b1;
      watch_allow = rd.req_valid ? rd.req_addr : ~64'h0;
    end
    if (watching && rd.req_valid && rd.req_ready && watched(rd.req_addr) &&
        rd.req_addr != watch_allow) begin
      $error("segment read %h of an ended walk", rd.req_addr);
      late_reads++;
      errors++;
    end
  end

  task automatic chain_command(inout command_t cmd, input int unsigned segments);
    longint unsigned base[$];
    watch_seg.delete();
    for (int k = 0; k < int'(segments); k++) begin
      base.push_back(alloc(32, 16));
      watch_seg.push_back(base[k]);
    end
    for (int k = 0; k < int'(segments); k++) begin
      put_desc(base[k], alloc(512, 1), 512, 0);
      if (k + 1 < int'(segments)) begin
        put_desc(base[k] + 16, base[k+1], 32, (k + 2 == int'(segments)) ? 3 : 2);
      end else begin
        put_desc(base[k] + 16, alloc(512, 1), 512, 0);
      end
    end
    cmd.layout = '0;
    cmd.layout.sgl = 1'b1;
    cmd.dir = DIR_C2H;
    cmd.total = 4096;
    cmd.unit = 4096;
    cmd.meta.ext.delete();
    cmd.meta.fail_pos = ~64'h0;
    cmd.prp1 = base[0];
    cmd.prp2 = {4'h2, 4'h0, 24'h0, 32'd32};
    cmd.data = walk_sgl(cmd.prp1, cmd.prp2, 1'b1, 0, cmd.dir, 1'b0);
  endtask

  task automatic walk_end();
    command_t cmd;

    // Completed command, then its completion released
    cmd.ctx = 5;
    chain_command(cmd, 40);
    ctx_failed[5] = 1'b0;
    send_request(cmd, 1'b1, 0, 4096);
    while (expected[5].size() != 0) @(posedge clk);
    @(negedge clk);
    xreq.end_valid = 1'b1;
    xreq.end_ctx = CTX_W'(5);
    watch_arm = 1'b1;
    @(negedge clk);
    xreq.end_valid = 1'b0;
    repeat (1500) @(posedge clk);
    watching = 1'b0;

    // Failed data read told while the request waits for descriptors
    cmd.ctx = 6;
    chain_command(cmd, 40);
    ctx_failed[6] = 1'b0;
    send_request(cmd, 1'b1, 0, 4096);
    repeat (20) @(posedge clk);
    if (expected[6].size() != 0) begin
      expected[6][0].told = 1'b1;
    end
    ctx_failed[6] = 1'b1;
    ctx_status[6] = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
    @(negedge clk);
    fail_ctx_tb = 6;
    fail_pulse = 1;
    repeat (3) @(negedge clk);
    watch_arm = 1'b1;
    drain();
    repeat (1500) @(posedge clk);
    watching = 1'b0;
    watch_seg.delete();
  endtask

  task automatic directed();
    command_t cmd;
    command_t mix[$];
    int unsigned pieces_before;

    article_read();
    pass_by();
    out_of_order();
    chain_bound();
    stale_read();
    no_stall();
    held_context();
    told_failed();
    walk_end();

    // Descriptors of 1 to 64 bytes, so that requests are cut in pieces in every layout, inside
    // a block's data, inside its PI and in a metadata SGL's walk
    pieces_before = pieces_seen;
    for (int k = 0; k < 8; k++) begin
      mix.delete();
      for (int dir = 0; dir < 2; dir++) begin
        cmd = random_command(2 * dir + (k % 2));
        cmd.dir = unv_dir_e'(dir);
        cmd.layout.lba4k = 1'b0;
        cmd.layout.ms8 = 1'b1;
        cmd.layout.ext = k[1];
        cmd.layout.pi_xfer = 1'b1;
        cmd.layout.msgl = k[2];
        cmd.total = 512 * rnd(2, 8);
        cmd.unit = (cmd.dir == DIR_H2C) ? 4096 : 512;
        make_command(cmd, 0, 1'b0, 0, 8);
        mix.push_back(cmd);
      end
      run_mix(mix);
      drain();
    end
    if (pieces_seen < pieces_before + 20) begin
      $error("descriptors of up to 64 bytes cut only %0d requests", pieces_seen - pieces_before);
      errors++;
    end

    // Long chains, descriptors ending mid-block and mid-PI piece in extended LBA
    for (int k = 0; k < 4; k++) begin
      cmd = random_command(k);
      cmd.dir = unv_dir_e'(k % 2);
      cmd.layout.lba4k = 1'b0;
      cmd.layout.ms8 = 1'b1;
      cmd.layout.ext = (k < 2);
      cmd.layout.pi_xfer = 1'b1;
      cmd.layout.msgl = 1'b1;
      cmd.total = (k == 0) ? 128 * 1024 : 16 * 1024;
      cmd.unit = (cmd.dir == DIR_H2C) ? 4096 : 512;
      make_command(cmd, 0, 1'b0, (k == 0) ? 9 : 2, 8);
      run_mix('{cmd});
      drain();
    end

    // Each error, on the data SGL and on a metadata SGL, in both directions
    for (int fault = 1; fault <= 7; fault++) begin
      for (int meta = 0; meta < 2; meta++) begin
        mix.delete();
        for (int dir = 0; dir < 2; dir++) begin
          cmd = random_command(2 * dir + meta + 8);
          cmd.dir = unv_dir_e'(dir);
          cmd.layout.ms8 = meta[0];
          cmd.layout.ext = 1'b0;
          cmd.layout.pi_xfer = meta[0];
          cmd.layout.msgl = meta[0];
          make_command(cmd, fault, meta[0], 9, 4);
          mix.push_back(cmd);
        end
        run_mix(mix);
        drain();
      end
    end
  endtask

  // Controller clear as the sequencer announces it, a cycle ahead. Every handshake output is
  // low in each cleared cycle, and the request port opens in the first cycle after.
  task automatic soft_clear();
    @(negedge clk);
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b1;
    for (int unsigned k = 1; k <= NumCtx + 64; k++) begin
      @(negedge clk);
      ctrl.clear_start_next = 1'b0;
      if (k == NumCtx + 64) ctrl.clear_next = 1'b0;
      if (xreq.ready || seg.valid || rd.req_valid) begin
        $error("handshake output high in clear cycle %0d", k);
        errors++;
      end
    end
    @(negedge clk);
    if (!xreq.ready) begin
      $error("request port closed in the first cycle after the clear");
      errors++;
    end
  endtask

  initial begin
    command_t mix[$];
    int unsigned failed_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("commands=%d", num_commands)) num_commands = 150;
    void'($urandom(seed));

    ctrl.run = 1'b0;
    ctrl.quiesce = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b1;
    ctrl.clear_func_next = 1'b0;
    ctrl.gen = '0;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    ctrl.ams = '0;
    ctrl.shutdown = 1'b0;
    xreq.valid = 1'b0;
    xreq.end_valid = 1'b0;
    xreq.end_ctx = '0;
    rd.rsp_valid = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ctrl.clear_start_next <= 1'b0;
    repeat (NumCtx + 64) @(posedge clk);
    ctrl.clear_next <= 1'b0;
    ctrl.run   <= 1'b1;
    @(posedge clk);

    directed();
    failed_before = failed_seen;
    if (failed_seen == 0) begin
      $error("no directed error case failed a request");
      errors++;
    end

    // Random mixes of SGL and PRP commands over more contexts than walker engines
    for (int unsigned done = 0; done < num_commands;) begin
      int unsigned width;
      width = rnd(1, 16);
      mix.delete();
      drain();
      for (int unsigned k = 0; k < width; k++) begin
        command_t cmd;
        int unsigned fault;
        if (rnd(0, 4) == 0) begin
          cmd = prp_command(k * 2 + rnd(0, 1));
        end else begin
          cmd = random_command(k * 2 + rnd(0, 1));
          fault = (rnd(0, 9) == 0) ? rnd(1, 7) : 0;
          make_command(cmd, fault, rnd(0, 1), 9, 5);
        end
        mix.push_back(cmd);
      end
      run_mix(mix);
      done += width;
    end
    drain();
    repeat (20) @(posedge clk);

    // Soft clear, then the same contexts again from their first request
    soft_clear();
    mix.delete();
    for (int unsigned k = 0; k < 6; k++) begin
      command_t cmd;
      cmd = random_command(k);
      make_command(cmd, 0, 1'b0, 9, 4);
      mix.push_back(cmd);
    end
    run_mix(mix);
    drain();
    repeat (20) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d requests checked (%0d failed, %0d pieces cut) in %0d cycles", requests_checked,
             failed_seen, pieces_seen, cycle);
    $display("TEST PASSED");
    $finish;
  end
