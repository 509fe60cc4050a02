// Unit testbench of unv_xlat with SGL commands against a byte-level SGL reference walker.
module tb_unv_xlat_sgl;
  import unv_pkg::*;

  localparam int unsigned NumCtx = 32;
  localparam longint unsigned Discard = 64'hFFFF_FFFF_FFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  unv_ctrl_if ctrl ();
  unv_xreq_if xreq ();
  unv_seg_if seg ();
  unv_rd_if #(.TAG_W(LTAG_W)) rd ();

  unv_xlat #(
      .NUM_CTX(NumCtx),
      .SGL_EN (1'b1)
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

  // HOST MEMORY: SGL segments as qwords, 32-byte blocks that fail or answer late
  longint unsigned mem[longint unsigned];
  bit bad_block[longint unsigned];
  bit slow_block[longint unsigned];
  longint unsigned next_free = 64'h0000_0100_0000_0000;

  function automatic longint unsigned alloc(int unsigned bytes, int unsigned align);
    longint unsigned addr;
    next_free += rnd(1, 3) * 64'h1000 + rnd(0, 4095);
    addr = (next_free + align - 1) / align * align;
    next_free = addr + bytes;
    return addr;
  endfunction

  function automatic longint unsigned read_qword(longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return {32'hBAD0_0000, addr[31:0]};
  endfunction

  function automatic bit range_bad(longint unsigned addr, int unsigned bytes);
    for (longint unsigned b = addr >> 5; b <= (addr + bytes - 1) >> 5; b++) begin
      if (bad_block.exists(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void put_desc(longint unsigned addr, longint unsigned address,
                                   longint unsigned length, int unsigned kind);
    mem[addr>>3] = address;
    mem[(addr>>3)+1] = {kind[3:0], 4'h0, 24'h0, length[31:0]};
  endfunction

  // REFERENCE WALK
  // The walk of one SGL as the interface specification gives it: the extents it maps and
  // the stream position at which it fails or ends.
  typedef struct {
    longint unsigned start;
    longint unsigned len;
    longint unsigned addr;  // Discard for a bit bucket
  } extent_t;

  typedef struct {
    extent_t ext[$];
    longint unsigned fail_pos;
    unv_status_t fail_status;
  } walk_t;

  function automatic walk_t walk_sgl(longint unsigned desc_lo, longint unsigned desc_hi,
                                     bit inline_first, longint unsigned first_addr,
                                     unv_dir_e dir, bit meta);
    walk_t w;
    longint unsigned pos;
    longint unsigned seg_addr;
    longint unsigned seg_count;
    bit seg_inline;
    bit in_last;
    int unsigned chain_run;
    pos = 0;
    chain_run = 0;
    seg_inline = inline_first;
    seg_addr = first_addr;
    seg_count = 1;
    in_last = 1'b0;
    w.fail_status = mk_status(SCT_GENERIC, meta ? SC_SGL_META_LEN : SC_SGL_DATA_LEN);
    if (!inline_first && first_addr[2:0] != 0) begin
      w.fail_pos = 0;
      w.fail_status = mk_status(SCT_GENERIC, SC_SGL_SEG_DESC);
      return w;
    end
    for (int guard = 0; guard < 4096; guard++) begin
      bit chained;
      chained = 1'b0;
      for (longint unsigned i = 0; i < seg_count; i++) begin
        longint unsigned lo;
        longint unsigned hi;
        int unsigned kind;
        int unsigned subtype;
        longint unsigned length;
        if (seg_inline) begin
          lo = desc_lo;
          hi = desc_hi;
        end else begin
          if (range_bad(seg_addr + 16 * i, 16)) begin
            w.fail_pos = pos;
            w.fail_status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
            return w;
          end
          lo = read_qword(seg_addr + 16 * i);
          hi = read_qword(seg_addr + 16 * i + 8);
        end
        kind = hi[63:60];
        subtype = hi[59:56];
        length = hi[31:0];
        if (subtype != 0 || kind > 3) begin
          w.fail_pos = pos;
          w.fail_status = mk_status(SCT_GENERIC, SC_SGL_DESC_TYPE);
          return w;
        end
        if (kind >= 2) begin
          if (in_last) begin
            w.fail_pos = pos;
            w.fail_status = mk_status(SCT_GENERIC, SC_SGL_SEG_DESC);
            return w;
          end
          if (i != seg_count - 1) begin
            w.fail_pos = pos;
            w.fail_status = mk_status(SCT_GENERIC, SC_SGL_DESC_COUNT);
            return w;
          end
          if (length == 0 || length % 16 != 0 || lo[2:0] != 0) begin
            w.fail_pos = pos;
            w.fail_status = mk_status(SCT_GENERIC, SC_SGL_SEG_DESC);
            return w;
          end
          // At most 16 segment descriptors in a row without bytes between them
          if (chain_run == 16) begin
            w.fail_pos = pos;
            w.fail_status = mk_status(SCT_GENERIC, SC_SGL_SEG_DESC);
            return w;
          end
          chain_run++;
          seg_inline = 1'b0;
          seg_addr = lo;
          seg_count = length / 16;
          in_last = (kind == 3);
          chained = 1'b1;
          break;
        end else if (length != 0 && (kind == 0 || dir == DIR_C2H)) begin
          extent_t e;
          e.start = pos;
          e.len = length;
          e.addr = (kind == 0) ? lo : Discard;
          w.ext.push_back(e);
          pos += length;
          chain_run = 0;
        end
      end
      if (!chained) begin
        w.fail_pos = pos;
        return w;
      end
    end
    $fatal(1, "reference walk did not end");
    return w;
  endfunction

  function automatic longint unsigned walk_addr(walk_t w, longint unsigned pos);
    foreach (w.ext[i]) begin
      if (pos >= w.ext[i].start && pos < w.ext[i].start + w.ext[i].len) begin
        return (w.ext[i].addr == Discard) ? Discard : w.ext[i].addr + (pos - w.ext[i].start);
      end
    end
    return Discard;
  endfunction

  // SGL BUILDER
  // Regions of random length (some zero, some ending mid-page, mid-block or mid-PI piece)
  // spread over chained segments. Faults: 1 descriptor type, 2 chain in the last segment,
  // 3 chain not last, 4 bad segment length, 5 SGL short, 6 segment read error, 7 segment
  // address not qword aligned.
  function automatic int unsigned region_len(int unsigned style);
    case (style)
      0: return rnd(1, 64);
      1: return rnd(100, 900);
      2: return 512 * rnd(1, 8) + rnd(0, 1) * 8 * rnd(1, 4) + rnd(0, 1) * rnd(1, 7);
      3: return 4096 * rnd(1, 3);
      default: return rnd(1, 9000);
    endcase
  endfunction

  task automatic build_sgl(input longint unsigned stream_len, input unv_dir_e dir,
                           input int unsigned fault, input int unsigned style,
                           input int unsigned max_segs, output longint unsigned desc_lo,
                           output longint unsigned desc_hi);
    longint unsigned r_addr[$];
    longint unsigned r_len[$];
    int unsigned r_kind[$];
    longint unsigned counted;
    longint unsigned target;
    int unsigned nsegs;
    int unsigned per_seg[$];
    longint unsigned seg_base[$];
    int unsigned next_region;
    target = stream_len + (rnd(0, 2) == 0 ? rnd(1, 5000) : 0);
    if (fault == 5) target = (stream_len > 1) ? rnd(0, int'(stream_len) - 1) : 0;
    counted = 0;
    while (counted < target || r_len.size() == 0) begin
      int unsigned len;
      int unsigned kind;
      len = (rnd(0, 15) == 0) ? 0 : region_len(style == 9 ? rnd(0, 4) : style);
      if (counted + len > target && (fault == 5 || rnd(0, 1))) len = target - counted;
      kind = (rnd(0, 5) == 0) ? 1 : 0;
      r_addr.push_back(kind == 0 ? alloc(len, 1) : {$urandom, $urandom});
      r_len.push_back(len);
      r_kind.push_back(kind);
      if (kind == 0 || dir == DIR_C2H) counted += len;
      if (target == 0) break;
    end

    // One inline Data Block, or segments reached from SGL1
    if (r_len.size() == 1 && fault == 0 && rnd(0, 1)) begin
      desc_lo = r_addr[0];
      desc_hi = {r_kind[0][3:0], 4'h0, 24'h0, r_len[0][31:0]};
      return;
    end
    nsegs = rnd(1, max_segs);
    if (nsegs > r_len.size()) nsegs = r_len.size();
    for (int s = 0; s < int'(nsegs); s++) per_seg.push_back(1);
    for (int r = int'(nsegs); r < r_len.size(); r++) per_seg[rnd(0, nsegs - 1)]++;
    for (int s = 0; s < int'(nsegs); s++) begin
      int unsigned bytes;
      bytes = 16 * (per_seg[s] + 1);
      if (rnd(0, 3) == 0) begin
        seg_base.push_back(alloc(bytes + 4096, 4096) + 4096 - 8 * rnd(1, 4));
      end else begin
        seg_base.push_back(alloc(bytes, rnd(0, 1) ? 8 : 16));
      end
    end
    next_region = 0;
    for (int s = 0; s < int'(nsegs); s++) begin
      for (int d = 0; d < int'(per_seg[s]); d++) begin
        put_desc(seg_base[s] + 16 * d, r_addr[next_region], r_len[next_region],
                 r_kind[next_region]);
        next_region++;
      end
      if (s + 1 < int'(nsegs)) begin
        put_desc(seg_base[s] + 16 * per_seg[s], seg_base[s+1],
                 16 * (per_seg[s+1] + ((s + 2 < int'(nsegs)) ? 1 : 0)),
                 (s + 2 == int'(nsegs)) ? 3 : 2);
      end
    end
    desc_lo = seg_base[0];
    desc_hi = {(nsegs == 1 && rnd(0, 1)) ? 4'h2 : (nsegs == 1 ? 4'h3 : 4'h2), 4'h0, 24'h0,
               32'(16 * (per_seg[0] + ((nsegs > 1) ? 1 : 0)))};

    // Faults on a random segment. A misplaced chain points to a fresh segment of one Data
    // Block, so that a chain the rules allow never makes a loop.
    begin
      int unsigned s;
      int unsigned d;
      longint unsigned spare;
      s = rnd(0, nsegs - 1);
      d = rnd(0, per_seg[s] - 1);
      spare = alloc(16, 16);
      put_desc(spare, alloc(1000, 1), 1000, 0);
      case (fault)
        1: mem[(seg_base[s]+16*d+8)>>3][63:56] = rnd(0, 1) ? 8'h40 : 8'h01;
        2: begin
          if (nsegs > 1 || desc_hi[63:60] == 3) begin
            put_desc(seg_base[nsegs-1] + 16 * (per_seg[nsegs-1] - 1), spare, 16, 2);
          end else begin
            desc_hi[63:60] = 3;
            put_desc(seg_base[0] + 16 * (per_seg[0] - 1), spare, 16, 2);
          end
        end
        3: put_desc(seg_base[s] + 16 * d, spare, 16, rnd(2, 3));
        4: begin
          if (nsegs > 1) begin
            mem[(seg_base[0]+16*per_seg[0]+8)>>3][31:0] = rnd(0, 1) ? 0 : 16 * per_seg[1] + 8;
          end else begin
            desc_hi[31:0] = 16 * per_seg[0] + 4;
          end
        end
        6: bad_block[(seg_base[s]+16*d)>>5] = 1'b1;
        7: begin
          if (nsegs > 1) begin
            mem[(seg_base[0]+16*per_seg[0])>>3] = seg_base[1] + 4;
          end else begin
            desc_lo += 4;
          end
        end
        default: ;
      endcase
    end
  endtask

  // COMMANDS
  typedef struct {
    int unsigned ctx;
    unv_dir_e dir;
    unv_layout_t layout;
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned total;
    int unsigned unit;
    walk_t data;
    walk_t meta;
  } command_t;

  typedef struct {
    int unsigned key;  // chunk byte, or 10000h plus PI byte
    longint unsigned addr;
  } item_t;

  typedef struct {
    int unsigned chunk;
    unv_dir_e dir;
    bit sticky;  // an earlier request failed: one error segment
    item_t items[$];
    int unsigned fail_at;  // items before the error, or ~0
    unv_status_t status;
    int unsigned next;
    bit told;  // a failed data read was told: the request may end early with 0/04h
  } expect_t;

  expect_t expected[NumCtx][$];
  bit ctx_failed[NumCtx];
  unv_status_t ctx_status[NumCtx];
  int unsigned requests_sent = 0;
  int unsigned requests_checked = 0;
  int unsigned failed_seen = 0;

  function automatic int unsigned block_bytes(unv_layout_t layout);
    return layout.lba4k ? 4096 : 512;
  endfunction

  function automatic bit ext_pi(unv_layout_t layout);
    return layout.ms8 && layout.ext && layout.pi_xfer;
  endfunction

  function automatic bit sep_pi(unv_layout_t layout);
    return layout.ms8 && !layout.ext && layout.pi_xfer;
  endfunction

  function automatic longint unsigned stream_bytes(command_t cmd);
    return cmd.total + (ext_pi(cmd.layout) ? (cmd.total / block_bytes(cmd.layout)) * 8 : 0);
  endfunction

  task automatic make_command(inout command_t cmd, input int unsigned fault,
                              input bit meta_fault, input int unsigned style,
                              input int unsigned max_segs);
    longint unsigned meta_lo;
    longint unsigned meta_hi;
    cmd.layout.sgl = 1'b1;
    build_sgl(stream_bytes(cmd), cmd.dir, meta_fault ? 0 : fault, style, max_segs, cmd.prp1,
              cmd.prp2);
    cmd.data = walk_sgl(cmd.prp1, cmd.prp2, 1'b1, 0, cmd.dir, 1'b0);
    cmd.meta.ext.delete();
    cmd.meta.fail_pos = ~64'h0;
    if (sep_pi(cmd.layout) && cmd.layout.msgl) begin
      // MPTR holds one descriptor, the metadata SGL's first
      cmd.layout.mptr = alloc(16, 8);
      build_sgl((cmd.total / block_bytes(cmd.layout)) * 8, cmd.dir, meta_fault ? fault : 0,
                rnd(0, 1) ? 0 : 9, 2, meta_lo, meta_hi);
      mem[cmd.layout.mptr>>3] = meta_lo;
      mem[(cmd.layout.mptr>>3)+1] = meta_hi;
      if (meta_fault && fault == 7) cmd.layout.mptr += 4;
      if (meta_fault && fault == 6) bad_block[cmd.layout.mptr>>5] = 1'b1;
      cmd.meta = walk_sgl(0, 0, 1'b0, cmd.layout.mptr, cmd.dir, 1'b1);
    end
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
    cmd.layout.sgl = 1'b1;
    cmd.layout.msgl = rnd(0, 1);
    cmd.layout.mptr = {$urandom, $urandom};
    blocks = cmd.layout.lba4k ? rnd(1, 16) : rnd(1, 96);
    if (rnd(0, 3) == 0) blocks = cmd.layout.lba4k ? 1 : rnd(1, 8);
    cmd.total = blocks * block_bytes(cmd.layout);
    cmd.unit  = (cmd.dir == DIR_H2C) ? 4096 : block_bytes(cmd.layout);
    return cmd;
  endfunction

  // PRP command of one or two pages, no list
  function automatic command_t prp_command(int unsigned ctx);
    command_t cmd;
    cmd.ctx = ctx;
    cmd.dir = unv_dir_e'(rnd(0, 1));
    cmd.layout = '0;
    cmd.total = 512 * rnd(1, 8);
    cmd.unit = 512;
    cmd.prp1 = alloc(8192, 4096) + 4 * rnd(0, 1023);
    cmd.prp2 = (cmd.prp1 & ~64'hFFF) + 64'h1000;
    cmd.data.ext.delete();
    cmd.data.ext.push_back('{start: 0, len: 8192 - (cmd.prp1 & 64'hFFF), addr: cmd.prp1});
    cmd.data.fail_pos = ~64'h0;
    cmd.meta.fail_pos = ~64'h0;
    return cmd;
  endfunction

  // Expected items of one request, data stream first and then the metadata stream
  task automatic expect_request(command_t cmd, int unsigned byte_off, int unsigned nbytes,
                                int unsigned chunk);
    expect_t entry;
    int unsigned bs;
    int unsigned first_block;
    bit data_fail;
    bs = block_bytes(cmd.layout);
    first_block = byte_off / bs;
    entry.chunk = chunk;
    entry.dir = cmd.dir;
    entry.next = 0;
    entry.fail_at = 32'hFFFF_FFFF;
    entry.told = 1'b0;
    entry.sticky = ctx_failed[cmd.ctx];
    entry.status = ctx_status[cmd.ctx];
    // A request after a failed one gives only the first status
    data_fail = entry.sticky;
    for (int unsigned b = 0; b < nbytes / bs; b++) begin
      int unsigned block;
      int unsigned slot;
      longint unsigned base;
      block = first_block + b;
      slot = (block * bs % 4096) / bs;
      base = ext_pi(cmd.layout) ? longint'(block) * (bs + 8) : longint'(block) * bs;
      for (int unsigned d = 0; d < bs + (ext_pi(cmd.layout) ? 8 : 0); d++) begin
        item_t it;
        if (base + d >= cmd.data.fail_pos && !data_fail) begin
          data_fail = 1'b1;
          entry.fail_at = entry.items.size();
          entry.status = cmd.data.fail_status;
        end
        it.key = (d < bs) ? (block * bs + d) % 4096 : 32'h10000 + slot * 8 + (d - bs);
        it.addr = walk_addr(cmd.data, base + d);
        entry.items.push_back(it);
      end
    end
    if (sep_pi(cmd.layout)) begin
      for (int unsigned b = 0; b < nbytes / bs; b++) begin
        int unsigned block;
        int unsigned slot;
        block = first_block + b;
        slot  = (block * bs % 4096) / bs;
        for (int unsigned k = 0; k < 8; k++) begin
          item_t it;
          longint unsigned pos;
          pos = longint'(block) * 8 + k;
          if (cmd.layout.msgl && pos >= cmd.meta.fail_pos && !data_fail &&
              entry.fail_at == 32'hFFFF_FFFF) begin
            entry.fail_at = entry.items.size();
            entry.status  = cmd.meta.fail_status;
          end
          it.key  = 32'h10000 + slot * 8 + k;
          it.addr = cmd.layout.msgl ? walk_addr(cmd.meta, pos) : cmd.layout.mptr + pos;
          entry.items.push_back(it);
        end
      end
    end
    if (!entry.sticky && entry.fail_at != 32'hFFFF_FFFF) begin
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

  task automatic run_mix(command_t cmds[$]);
    int unsigned offsets[$];
    int unsigned live;
    foreach (cmds[i]) begin
      offsets.push_back(0);
      ctx_failed[cmds[i].ctx] = 1'b0;
    end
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

  task automatic drain();
    while (requests_checked != requests_sent) @(posedge clk);
  endtask

  `include "tb_unv_xlat_sgl_check.svh"

endmodule
