// Unit testbench of unv_xlat against a byte-level PRP reference walker.
module tb_unv_xlat;
  import unv_pkg::*;

  localparam int unsigned NumCtx = 32;
  localparam longint PageMask = 64'hFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  unv_ctrl_if ctrl ();
  unv_xreq_if xreq ();
  unv_seg_if seg ();
  unv_rd_if #(.TAG_W(LTAG_W)) rd ();

  unv_xlat #(
      .NUM_CTX(NumCtx),
      .SGL_EN (1'b0)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (ctrl.unit),
      .xreq (xreq.xlat),
      .seg  (seg.xlat),
      .rd   (rd.client)
  );

  // SETTINGS
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned cycle = 0;
  int unsigned num_commands;
  int unsigned errors = 0;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // HOST MEMORY: qwords of PRP lists, and list pages that answer with an error
  longint unsigned mem[longint unsigned];
  bit bad_frame[longint unsigned];
  longint unsigned next_frame = 64'h0010_0000;

  function automatic longint unsigned new_frame();
    next_frame += 64'h1000 * rnd(1, 3);
    return next_frame + (longint'(rnd(0, 15)) << 40);
  endfunction

  function automatic longint unsigned read_qword(longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return {32'hBAD0_0000, addr[31:0]};
  endfunction

  // COMMANDS
  typedef struct {
    int unsigned ctx;
    unv_dir_e dir;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned frames[$];  // frame of every host page, page 0 from PRP1
    longint unsigned entry_slot[$];  // list slot of every page's entry, from page 1
    unv_layout_t layout;
    int unsigned total;
    int unsigned unit;
    int unsigned bad_page;  // first page that must fail, or ~0
    unv_status_t bad_status;
  } command_t;

  typedef struct {
    int unsigned ctx;
    int unsigned chunk;
    unv_dir_e dir;
    bit fail;
    unv_status_t status;
    longint unsigned map[int unsigned];  // target key to host address
  } expect_t;

  expect_t expected[NumCtx][$];
  bit ctx_failed[NumCtx];
  unv_status_t ctx_status[NumCtx];
  int unsigned requests_sent = 0;
  int unsigned requests_checked = 0;

  function automatic int unsigned block_bytes(unv_layout_t layout);
    return layout.lba4k ? 4096 : 512;
  endfunction

  function automatic bit ext_pi(unv_layout_t layout);
    return layout.ms8 && layout.ext && layout.pi_xfer;
  endfunction

  function automatic bit sep_pi(unv_layout_t layout);
    return layout.ms8 && !layout.ext && layout.pi_xfer;
  endfunction

  function automatic int unsigned host_bytes(unv_layout_t layout, int unsigned data_bytes);
    return data_bytes + (ext_pi(layout) ? (data_bytes / block_bytes(layout)) * 8 : 0);
  endfunction

  // Build PRP1, PRP2 and the lists in host memory; errors as asked
  task automatic build_command(inout command_t cmd, input int unsigned list_off,
                               input int unsigned prp1_off, input int unsigned fault);
    int unsigned pages;
    int unsigned page;
    longint unsigned slot;
    longint unsigned frame;
    cmd.frames.delete();
    cmd.entry_slot.delete();
    cmd.bad_page = 32'hFFFF_FFFF;
    cmd.bad_status = STATUS_OK;
    cmd.prp1 = new_frame() + prp1_off;
    cmd.frames.push_back(cmd.prp1 & ~PageMask);
    pages = (prp1_off + host_bytes(cmd.layout, cmd.total) + 4095) / 4096;
    for (int p = 1; p < int'(pages); p++) cmd.frames.push_back(new_frame());
    if (fault == 1) begin
      cmd.prp1 += 2;
      cmd.bad_page   = 0;
      cmd.bad_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
    end
    if (pages <= 1) begin
      cmd.prp2 = {$urandom, $urandom};
    end else if (pages == 2) begin
      cmd.prp2 = cmd.frames[1];
      if (fault == 2) begin
        cmd.prp2 += 64'h100;
        if (cmd.bad_page > 1) begin
          cmd.bad_page   = 1;
          cmd.bad_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
        end
      end
    end else begin
      int unsigned fault_page;
      int unsigned error_list;
      int unsigned list_index;
      fault_page = rnd(1, pages - 1);
      error_list = rnd(0, 3);
      list_index = 0;
      cmd.prp2 = new_frame() + list_off;
      slot = cmd.prp2;
      if (fault == 4 && error_list == 0) bad_frame[slot>>12] = 1'b1;
      page = 1;
      while (page < pages) begin
        if ((slot & PageMask) == 64'hFF8 && (pages - page) > 1) begin
          frame = new_frame();
          mem[slot>>3] = frame;
          if (fault == 5 && page == fault_page) begin
            mem[slot>>3] = frame + 64'h40;
            if (cmd.bad_page > page) begin
              cmd.bad_page   = page;
              cmd.bad_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
            end
          end
          slot = frame;
          list_index++;
          if (fault == 4 && error_list == list_index) bad_frame[slot>>12] = 1'b1;
        end
        mem[slot>>3] = cmd.frames[page];
        cmd.entry_slot.push_back(slot);
        if (fault == 3 && page == fault_page) begin
          mem[slot>>3] = cmd.frames[page] + 64'h200;
          if (cmd.bad_page > page) begin
            cmd.bad_page   = page;
            cmd.bad_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
          end
        end
        if (bad_frame.exists(slot >> 12) && cmd.bad_page > page) begin
          cmd.bad_page   = page;
          cmd.bad_status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
        end
        slot += 8;
        page++;
      end
    end
  endtask

  function automatic longint unsigned host_addr(command_t cmd, longint unsigned linear);
    longint unsigned position;
    position = linear + (cmd.prp1 & PageMask);
    return cmd.frames[position>>12] + (position & PageMask);
  endfunction

  // Expected target map of one request
  task automatic expect_request(command_t cmd, int unsigned byte_off, int unsigned nbytes,
                                int unsigned chunk);
    expect_t entry;
    int unsigned bs;
    int unsigned first_block;
    longint unsigned last_linear;
    int unsigned last_page;
    bs = block_bytes(cmd.layout);
    first_block = byte_off / bs;
    entry.ctx = cmd.ctx;
    entry.chunk = chunk;
    entry.dir = cmd.dir;
    for (int unsigned b = 0; b < nbytes / bs; b++) begin
      int unsigned block;
      int unsigned slot;
      block = first_block + b;
      slot  = (block * bs % 4096) / bs;
      for (int unsigned d = 0; d < bs; d++) begin
        longint unsigned linear;
        linear = ext_pi(cmd.layout) ? longint'(block) * (bs + 8) + d : longint'(block) * bs + d;
        entry.map[(block*bs+d)%4096] = host_addr(cmd, linear);
      end
      for (int unsigned k = 0; k < 8; k++) begin
        if (ext_pi(cmd.layout)) begin
          entry.map[32'h10000+slot*8+k] = host_addr(cmd, longint'(block) * (bs + 8) + bs + k);
        end else if (sep_pi(cmd.layout)) begin
          entry.map[32'h10000+slot*8+k] = cmd.layout.mptr + longint'(block) * 8 + k;
        end
      end
    end
    last_linear = (ext_pi(cmd.layout) ? longint'(first_block + nbytes / bs) * (bs + 8) :
                   longint'(byte_off + nbytes)) - 1;
    last_page = int'((last_linear + (cmd.prp1 & PageMask)) >> 12);
    entry.fail = ctx_failed[cmd.ctx] || (cmd.bad_page <= last_page);
    entry.status = ctx_failed[cmd.ctx] ? ctx_status[cmd.ctx] : cmd.bad_status;
    if (entry.fail && !ctx_failed[cmd.ctx]) begin
      ctx_failed[cmd.ctx] = 1'b1;
      ctx_status[cmd.ctx] = entry.status;
    end
    expected[cmd.ctx].push_back(entry);
  endtask

  // REQUEST DRIVER
  task automatic send_request(command_t cmd, bit first, int unsigned byte_off, int unsigned nbytes);
    int unsigned chunk;
    chunk = rnd(1, 31);
    expect_request(cmd, byte_off, nbytes, chunk);
    @(negedge clk);
    xreq.valid = 1'b1;
    xreq.ctx = CTX_W'(cmd.ctx);
    xreq.dir = cmd.dir;
    xreq.first = first;
    xreq.chunk = CHUNK_W'(chunk);
    xreq.byte_off = byte_off;
    xreq.nbytes = XLEN_W'(nbytes);
    xreq.total_bytes = cmd.total;
    xreq.prp1 = cmd.prp1;
    xreq.prp2 = cmd.prp2;
    xreq.layout = cmd.layout;
    // Inputs change at the falling edge and ready is sampled at the rising edge
    forever begin
      bit taken;
      @(posedge clk);
      taken = xreq.ready;
      @(negedge clk);
      if (taken) break;
    end
    xreq.valid = 1'b0;
    requests_sent++;
    repeat (rnd(0, 2)) @(negedge clk);
  endtask

  function automatic command_t random_command(int unsigned ctx);
    command_t cmd;
    int unsigned blocks;
    cmd.ctx = ctx;
    cmd.dir = unv_dir_e'(rnd(0, 1));
    cmd.layout.lba4k = rnd(0, 3) == 0;
    cmd.layout.ms8 = rnd(0, 2) != 0;
    cmd.layout.ext = rnd(0, 1);
    cmd.layout.pi_xfer = cmd.layout.ms8 && (rnd(0, 3) != 0);
    cmd.layout.mptr = {$urandom, $urandom} & ~64'h3;
    blocks = cmd.layout.lba4k ? rnd(1, 32) : rnd(1, 256);
    if (rnd(0, 3) == 0) blocks = cmd.layout.lba4k ? 1 : rnd(1, 8);
    cmd.total = blocks * block_bytes(cmd.layout);
    cmd.unit  = (cmd.dir == DIR_H2C) ? 4096 : block_bytes(cmd.layout);
    return cmd;
  endfunction

  task automatic run_command(command_t cmd);
    for (int unsigned offset = 0; offset < cmd.total; offset += cmd.unit) begin
      int unsigned nbytes;
      nbytes = (cmd.total - offset < cmd.unit) ? cmd.total - offset : cmd.unit;
      send_request(cmd, offset == 0, offset, nbytes);
    end
  endtask

  // Interleave the requests of several commands on distinct contexts
  task automatic run_mix(command_t cmds[$]);
    int unsigned offsets[$];
    int unsigned live;
    foreach (cmds[i]) offsets.push_back(0);
    live = cmds.size();
    while (live > 0) begin
      int unsigned pick;
      int unsigned nbytes;
      pick = rnd(0, cmds.size() - 1);
      if (offsets[pick] < cmds[pick].total) begin
        nbytes = cmds[pick].total - offsets[pick];
        if (nbytes > cmds[pick].unit) nbytes = cmds[pick].unit;
        send_request(cmds[pick], offsets[pick] == 0, offsets[pick], nbytes);
        offsets[pick] += nbytes;
        if (offsets[pick] >= cmds[pick].total) live--;
      end
    end
  endtask

  // LIST READ RESPONDER: random latency, out of order, beats interleaved
  typedef struct {
    int unsigned tag;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit err;
  } read_t;

  read_t reads[$];
  bit tag_busy[LTAG_NUM];
  int unsigned forbidden[longint unsigned];  // list slots a new walk must not read, and their page

  always @(posedge clk) begin
    rd.req_ready <= ($urandom % 4) != 0;
    rd.rsp_valid <= 1'b0;
    if (rst_n && rd.req_valid && rd.req_ready) begin
      read_t r;
      if (rd.req_len == 0 || (rd.req_addr[11:0] + rd.req_len > 4096) || rd.req_addr[2:0] != 0) begin
        $error("list read %h len %0d is malformed", rd.req_addr, rd.req_len);
        errors++;
      end
      if (tag_busy[rd.req_tag]) begin
        $error("list tag %0d reused while busy", rd.req_tag);
        errors++;
      end
      for (longint unsigned a = rd.req_addr; a < rd.req_addr + rd.req_len; a += 8) begin
        if (forbidden.exists(a)) begin
          $error("list read %h of %0d bytes holds the entry of page %0d, before its request",
                 rd.req_addr, rd.req_len, forbidden[a]);
          errors++;
        end
      end
      tag_busy[rd.req_tag] = 1'b1;
      r.tag = rd.req_tag;
      r.addr = rd.req_addr;
      r.beats = (rd.req_addr[4:0] + rd.req_len + 31) / 32;
      r.sent = 0;
      r.due = cycle + rnd(2, 60);
      r.err = bad_frame.exists(rd.req_addr >> 12);
      reads.push_back(r);
    end
    if (reads.size() > 0 && ($urandom % 3) != 0) begin
      int unsigned pick;
      pick = rnd(0, reads.size() - 1);
      if (reads[pick].due <= cycle) begin
        longint unsigned window;
        window = (reads[pick].addr & ~64'h1F) + 32 * reads[pick].sent;
        rd.rsp_valid <= 1'b1;
        rd.rsp_tag   <= LTAG_W'(reads[pick].tag);
        for (int k = 0; k < 4; k++) rd.rsp_data[k*64+:64] <= read_qword(window + 8 * k);
        reads[pick].sent++;
        rd.rsp_last <= reads[pick].sent == reads[pick].beats;
        rd.rsp_err  <= reads[pick].err;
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

  always @(posedge clk) begin
    seg.ready <= ($urandom % 4) != 0;
    seg.h2c_room <= ($urandom % 4) != 0;
    seg.c2h_room <= ($urandom % 4) != 0;
    seg.fail_valid <= 1'b0;
    if (rst_n && seg.valid && seg.ready) begin
      int unsigned ctx;
      ctx = seg.ctx;
      if (in_request[seg.dir] && ctx != current_ctx[seg.dir]) begin
        $error("segments of two requests mixed: ctx %0d inside ctx %0d", ctx,
               current_ctx[seg.dir]);
        errors++;
      end
      in_request[seg.dir]  = !seg.last;
      current_ctx[seg.dir] = ctx;
      if (seg.more) begin
        $error("ctx %0d: a PRP request was cut in pieces", ctx);
        errors++;
      end
      if (expected[ctx].size() == 0) begin
        $error("segment for ctx %0d with no request outstanding", ctx);
        errors++;
      end else if (expected[ctx][0].chunk != seg.chunk || expected[ctx][0].dir != seg.dir) begin
        $error("ctx %0d segment chunk %0d dir %0d, expected %0d %0d", ctx, seg.chunk, seg.dir,
               expected[ctx][0].chunk, expected[ctx][0].dir);
        errors++;
      end else if (expected[ctx][0].fail) begin
        if (!seg.err || !seg.last || seg.status != expected[ctx][0].status) begin
          $error("ctx %0d expected a failed request with status %h, got err %0d last %0d %h", ctx,
                 expected[ctx][0].status, seg.err, seg.last, seg.status);
          errors++;
        end
        void'(expected[ctx].pop_front());
        requests_checked++;
      end else begin
        if (seg.err) begin
          $error("ctx %0d request failed with %h, expected success", ctx, seg.status);
          errors++;
        end
        if (seg.len == 0 || int'(seg.haddr[11:0]) + int'(seg.len) > 4096) begin
          $error("segment %h len %0d is empty or crosses a host page", seg.haddr, seg.len);
          errors++;
        end
        for (int unsigned i = 0; i < seg.len; i++) begin
          int unsigned key;
          key = (seg.target == SEG_PI ? 32'h10000 : 0) + seg.boff + i;
          if (!expected[ctx][0].map.exists(key)) begin
            $error("ctx %0d target %h byte %0d not expected or given twice", ctx, seg.target,
                   seg.boff + i);
            errors++;
            break;
          end else if (expected[ctx][0].map[key] != seg.haddr + i) begin
            $error("ctx %0d target %h byte %0d host %h, expected %h", ctx, seg.target,
                   seg.boff + i, seg.haddr + i, expected[ctx][0].map[key]);
            errors++;
            break;
          end
          expected[ctx][0].map.delete(key);
        end
        if (seg.last) begin
          if (expected[ctx][0].map.size() != 0) begin
            $error("ctx %0d request ended with %0d bytes unmapped", ctx,
                   expected[ctx][0].map.size());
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

  // A command whose PRP1 is not dword aligned fails in every request, so its list page is
  // never read
  longint unsigned unread_page = ~64'h0;

  always @(posedge clk) begin
    if (rst_n && rd.req_valid && rd.req_ready && (rd.req_addr >> 12) == unread_page) begin
      $error("list read %h of a command that fails at PRP1", rd.req_addr);
      errors++;
    end
  end

  // SCENARIOS
  task automatic directed();
    command_t cmd;

    // 128 KiB with PRP1 at 0x200 and the list at 0xF00: the last slot is data, not a chain
    cmd = random_command(0);
    cmd.dir = DIR_H2C;
    cmd.layout = '0;
    cmd.total = 128 * 1024;
    cmd.unit = 4096;
    build_command(cmd, 12'hF00, 12'h200, 0);
    run_command(cmd);

    // List whose last slot chains to the next list page
    cmd.ctx = 1;
    build_command(cmd, 12'hF80, 12'h000, 0);
    run_command(cmd);

    // 4 KiB at an offset, two pages
    cmd.ctx   = 2;
    cmd.dir   = DIR_C2H;
    cmd.total = 4096;
    cmd.unit  = 512;
    build_command(cmd, 0, 12'h804, 0);
    run_command(cmd);

    // Extended LBA with PI in the host buffer
    cmd = random_command(3);
    cmd.layout.lba4k = 1'b0;
    cmd.layout.ms8 = 1'b1;
    cmd.layout.ext = 1'b1;
    cmd.layout.pi_xfer = 1'b1;
    cmd.total = 64 * 512;
    cmd.unit = 4096;
    build_command(cmd, 12'h7F0, 12'h1FC, 0);
    run_command(cmd);

    // Separate metadata
    cmd.ctx = 4;
    cmd.layout.ext = 1'b0;
    cmd.layout.mptr = 64'h0000_0042_0000_0FF4;
    build_command(cmd, 12'h010, 12'h000, 0);
    run_command(cmd);

    // Errors: PRP1 alignment, PRP2 offset, list entry offset, list read error, chain offset
    for (int fault = 1; fault <= 5; fault++) begin
      cmd = random_command(5 + fault);
      cmd.layout = '0;
      cmd.total = (fault == 2) ? 8192 : 64 * 1024;
      cmd.unit = 4096;
      build_command(cmd, (fault == 5) ? 12'hFC0 : 12'h100, 12'h000, fault);
      run_command(cmd);
    end

    // PRP1 not dword aligned with a list, in both directions
    for (int dir = 0; dir < 2; dir++) begin
      cmd = random_command(12 + dir);
      cmd.dir = unv_dir_e'(dir);
      cmd.layout = '0;
      cmd.total = 64 * 1024;
      cmd.unit = 4096;
      build_command(cmd, 12'h100, 12'h000, 1);
      unread_page = cmd.prp2 >> 12;
      run_command(cmd);
      while (requests_checked != requests_sent) @(posedge clk);
      repeat (200) @(posedge clk);
      unread_page = ~64'h0;
    end

    // Firmware transfers: lists that chain after 7 and 1 entries, a two-page command, a
    // bad entry and a bad chain entry, and a list of four pages
    firmware_order(12, 64 * 1024, 12'hFC0, 12'h000, 0, 16);
    firmware_order(13, 48 * 1024, 12'hFF0, 12'h200, 0, 12);
    firmware_order(14, 8 * 1024, 12'h000, 12'h000, 0, 2);
    firmware_order(15, 64 * 1024, 12'hFC0, 12'h000, 3, 16);
    firmware_order(12, 64 * 1024, 12'hFC0, 12'h000, 5, 16);
    firmware_order(13, 1100 * 4096, 12'hFF8 - 8 * rnd(0, 3), 12'h000, 0, 12);
  endtask

  // FIRMWARE TRANSFER ORDER
  // Requests at 4 KiB offsets in a random order, one at a time, as unv_cmd makes them for
  // firmware transfers. Each is a new walk unless it goes on from a successful one before it
  // by at most 4 KiB. A new walk reads the chain entries of the list pages before its
  // request's entry and no entry of a page before it. A request fails only for a bad entry
  // under its own pages or a bad chain entry before its last page.
  task automatic firmware_order(int unsigned ctx, int unsigned total, int unsigned list_off,
                                int unsigned prp1_off, int unsigned fault, int unsigned count);
    command_t cmd;
    int unsigned order[$];
    int unsigned last_off;
    bit last_ok;
    cmd = random_command(ctx);
    cmd.layout = '0;
    cmd.total = total;
    cmd.unit = 4096;
    // a chain entry's fault lands on a random page, which must be a chain's
    do build_command(cmd, list_off, prp1_off, fault); while (fault != 0 && cmd.bad_page == '1);
    for (int unsigned offset = 0; offset < total; offset += 4096) order.push_back(offset);
    order.shuffle();
    while (order.size() > count) void'(order.pop_back());
    repeat (4) order.push_back(4096 * rnd(0, (total - 1) / 4096));
    last_ok = 1'b0;
    last_off = 0;
    foreach (order[k]) begin
      command_t request;
      int unsigned nbytes;
      int unsigned first_page;
      int unsigned last_page;
      int unsigned quiet;
      bit fresh;
      bit fail;
      request = cmd;
      request.dir = unv_dir_e'(rnd(0, 1));
      nbytes = (total - order[k] < 4096) ? total - order[k] : 4096;
      if (rnd(0, 1)) nbytes = 512 * rnd(1, nbytes / 512);
      fresh = !(last_ok && order[k] >= last_off && order[k] <= last_off + 4096);
      first_page = (order[k] + (cmd.prp1 & PageMask)) >> 12;
      last_page = (order[k] + nbytes - 1 + (cmd.prp1 & PageMask)) >> 12;
      if (fault == 3) begin
        fail = cmd.bad_page >= first_page && cmd.bad_page <= last_page;
      end else begin
        fail = cmd.bad_page <= last_page;
      end

      // The list port is quiet, so every read from here on belongs to this request's walk
      quiet = 0;
      while (quiet < 100) begin
        @(posedge clk);
        quiet = (rd.req_valid || reads.size() != 0) ? 0 : quiet + 1;
      end
      forbidden.delete();
      if (fresh) begin
        for (int unsigned page = 1; page < first_page; page++) begin
          forbidden[cmd.entry_slot[page-1]] = page;
        end
      end
      ctx_failed[ctx] = fail;
      ctx_status[ctx] = cmd.bad_status;
      request.bad_page = 32'hFFFF_FFFF;
      send_request(request, fresh, order[k], nbytes);
      while (requests_checked != requests_sent) @(posedge clk);
      last_ok  = !fail;
      last_off = order[k];
    end
    forbidden.delete();
    ctx_failed[ctx] = 1'b0;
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("commands=%d", num_commands)) num_commands = 200;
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

    // Random mixes over more contexts than walker engines
    for (int unsigned done = 0; done < num_commands;) begin
      int unsigned width;
      width = rnd(1, 16);
      mix.delete();
      for (int unsigned k = 0; k < width; k++) begin
        command_t cmd;
        int unsigned fault;
        cmd   = random_command(k * 2 + rnd(0, 1));
        fault = (rnd(0, 9) == 0) ? rnd(1, 5) : 0;
        build_command(cmd, rnd(0, 511) * 8, rnd(0, 1) ? 0 : rnd(0, 1023) * 4, fault);
        ctx_failed[cmd.ctx] = 1'b0;
        mix.push_back(cmd);
      end
      // Contexts are reused only once their earlier requests are checked
      while (requests_checked != requests_sent) @(posedge clk);
      run_mix(mix);
      done += width;
    end

    while (requests_checked != requests_sent) @(posedge clk);
    repeat (20) @(posedge clk);

    // Soft clear, then the same contexts again from their first request
    soft_clear();
    mix.delete();
    for (int unsigned k = 0; k < 6; k++) begin
      command_t cmd;
      cmd = random_command(k);
      build_command(cmd, rnd(0, 511) * 8, rnd(0, 1023) * 4, 0);
      ctx_failed[cmd.ctx] = 1'b0;
      mix.push_back(cmd);
    end
    run_mix(mix);
    while (requests_checked != requests_sent) @(posedge clk);
    repeat (20) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d requests checked in %0d cycles", requests_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
