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
  bit in_request = 1'b0;
  int unsigned current_ctx;
  longint unsigned first_segment[NumCtx];

  always @(posedge clk) begin
    seg.ready <= ($urandom % 4) != 0;
    seg.h2c_room <= ($urandom % 4) != 0;
    seg.c2h_room <= ($urandom % 4) != 0;
    if (rst_n && seg.valid && seg.ready) begin
      int unsigned ctx;
      ctx = seg.ctx;
      if (first_segment[ctx] == 0) first_segment[ctx] = cycle;
      if (in_request && ctx != current_ctx) begin
        $error("segments of two requests mixed: ctx %0d inside ctx %0d", ctx, current_ctx);
        errors++;
      end
      in_request  = !seg.last;
      current_ctx = ctx;
      if (expected[ctx].size() == 0) begin
        $error("segment for ctx %0d with no request outstanding", ctx);
        errors++;
      end else if (expected[ctx][0].chunk != seg.chunk || expected[ctx][0].dir != seg.dir) begin
        $error("ctx %0d segment chunk %0d dir %0d, expected %0d %0d", ctx, seg.chunk, seg.dir,
               expected[ctx][0].chunk, expected[ctx][0].dir);
        errors++;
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
        if (seg.last) begin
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

  task automatic directed();
    command_t cmd;
    command_t mix[$];

    article_read();
    pass_by();
    out_of_order();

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
    ctrl.clear = 1'b0;
    ctrl.clear_func = 1'b0;
    ctrl.gen = '0;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    ctrl.ams = '0;
    ctrl.shutdown = 1'b0;
    xreq.valid = 1'b0;
    rd.rsp_valid = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ctrl.clear <= 1'b1;
    repeat (NumCtx + 64) @(posedge clk);
    ctrl.clear <= 1'b0;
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
      width = rnd(1, 8);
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
    @(negedge clk);
    ctrl.clear = 1'b1;
    repeat (NumCtx + 64) @(negedge clk);
    ctrl.clear = 1'b0;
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
    $display("%0d requests checked (%0d failed) in %0d cycles", requests_checked, failed_seen,
             cycle);
    $display("TEST PASSED");
    $finish;
  end
