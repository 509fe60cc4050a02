// FTL read stream: lands each packet in a fresh chunk and checks every block.
module unv_pi_ing
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit PI_EN = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 clear_next,
    input  logic                                 discard_next,   // the FTL abort, a cycle ahead
           unv_ing_if.pi                         ing,
           unv_blkchk_if.pi                      blkchk,
           unv_bufwr_if.src                      ing_wr,
           unv_bufwr_if.src                      ing_pi_wr,
           unv_chunk_if.client                   chunk,
    input  logic                                 ftl_rd_tvalid,
    output logic                                 ftl_rd_tready,
    input  logic               [    HDATA_W-1:0] ftl_rd_tdata,
    input  logic               [      CTX_W-1:0] ftl_rd_tid,
    input  logic               [FTL_TUSER_W-1:0] ftl_rd_tuser,
    input  logic                                 ftl_rd_tlast
);

  localparam int unsigned CtxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned Depth = 4;
  localparam int unsigned ReportDepth = 4;

  // Block ends come from the stream; the block size and count set each packet's length
  typedef struct packed {
    logic             lba4k;
    logic [NLB_W-1:0] nlb;
    logic             pi_en;
    unv_picfg_t       picfg;
  } cfg_t;

  localparam int unsigned CfgW = $bits(cfg_t);

  typedef struct packed {
    logic [HDATA_W-1:0]       data;
    logic [PI_W-1:0]          tuple;
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [WORD_OFF_W-1:0]    word;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     blk_first;
    logic                     blk_end;
    logic                     last;
    logic                     bad;        // a packet of the wrong length ends here
  } beat_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     last;
    unv_status_t              status;
    logic [NLB_W-1:0]         pos;
  } report_t;

  typedef struct packed {
    logic [PI_W-1:0]          tuple;
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     blk_first;
    logic                     blk_end;
    logic                     last;
    logic                     bad;
    logic [NLB_W-1:0]         pos;
    logic                     check_guard;
    logic                     check_app;
    logic                     check_ref;
    logic                     type3;
    logic [15:0]              apptag;
    logic [15:0]              appmask;
    logic [31:0]              ref_expected;
  } check_t;

  // PACKET OPEN
  // One empty chunk is held ahead of the next packet, so a packet's first beat is taken in
  // the cycle after the previous packet's last beat.
  logic                     open;
  logic                     grant;
  logic                     spare_valid;
  logic [      CHUNK_W-1:0] spare_chunk;
  logic [      CHUNK_W-1:0] packet_chunk;
  logic                     packets_full_unused;
  logic                     accept;
  logic                     take;
  logic                     first;
  logic [      CHUNK_W-1:0] beat_chunk;
  logic [   WORD_OFF_W-1:0] in_word;
  logic [BLK_IN_UNIT_W-1:0] in_blk;
  logic                     in_first;
  logic                     skip;  // beats of a long packet past its end, dropped
  logic                     in_end;
  logic                     in_bad;

  // READY AND ALLOCATION FLOPS
  // Both come from the next state. During the FTL abort the read stream takes every beat and
  // drops it, and in the clear it takes none.
  logic                     discard;  // own copy of the FTL abort
  logic                     alloc_valid_q;
  logic                     tready_q;
  logic                     open_next;
  logic                     spare_next;
  logic                     skip_next;
  logic                     room_next;
  logic                     packets_full_next;

  assign chunk.alloc_valid = alloc_valid_q;
  assign ftl_rd_tready = tready_q;
  assign grant = alloc_valid_q && chunk.alloc_ready;
  assign chunk.free_valid = 1'b0;
  assign chunk.free_dir = DIR_C2H;
  assign chunk.free_chunk = '0;

  assign take = ftl_rd_tvalid && tready_q;
  assign accept = take && !discard && !skip;
  assign first = accept && !open;
  assign beat_chunk = open ? packet_chunk : spare_chunk;

  always_comb begin
    open_next  = open;
    spare_next = spare_valid;
    skip_next  = skip;
    if (discard || (accept && in_end)) open_next = 1'b0;
    else if (first) open_next = 1'b1;
    if (grant) spare_next = 1'b1;
    else if (first) spare_next = 1'b0;
    if (discard || (skip && take && ftl_rd_tlast)) skip_next = 1'b0;
    else if (accept && in_end && !ftl_rd_tlast) skip_next = 1'b1;
    if (clear) begin
      open_next  = 1'b0;
      spare_next = 1'b0;
      skip_next  = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open          <= 1'b0;
      spare_valid   <= 1'b0;
      skip          <= 1'b0;
      discard       <= 1'b0;
      alloc_valid_q <= 1'b0;
      tready_q      <= 1'b0;
    end else begin
      open <= open_next;
      spare_valid <= spare_next;
      skip <= skip_next;
      discard <= discard_next;
      alloc_valid_q <= !clear_next && !discard_next && !spare_next;
      tready_q      <= !clear_next && (discard_next || skip_next ||
                                       (room_next && (open_next || (spare_next && !packets_full_next))));
    end
  end

  // Packet opened at its first beat, for the unit's host segments
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      ing.open_valid <= 1'b0;
      blkchk.open_valid <= 1'b0;
    end else begin
      ing.open_valid <= first;
      blkchk.open_valid <= first;
    end
  end

  always_ff @(posedge clk) begin
    if (first) begin
      ing.open_ctx <= ftl_rd_tid;
      ing.open_chunk <= spare_chunk;
      blkchk.open_chunk <= spare_chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) spare_chunk <= chunk.alloc_chunk;
    if (first) packet_chunk <= spare_chunk;
    if (accept) begin
      in_word  <= (first ? '0 : in_word) + WORD_OFF_W'(1);
      in_first <= ftl_rd_tuser[TUSER_BLK_END];
      in_blk   <= (first ? '0 : in_blk) + BLK_IN_UNIT_W'(ftl_rd_tuser[TUSER_BLK_END]);
    end
  end

  // CHECK SETTINGS BY CONTEXT
  cfg_t cfg_write;
  cfg_t cfg_read;

  assign cfg_write = '{
          lba4k: ing.cfg_lba4k,
          nlb: ing.cfg_nlb,
          pi_en: ing.cfg_pi_en,
          picfg: ing.cfg_picfg
      };

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CfgW)
  ) u_cfg (
      .clk  (clk),
      .re   (first),
      .raddr(ftl_rd_tid[CtxW-1:0]),
      .rdata(cfg_read),
      .we   (ing.cfg_valid && !clear),
      .waddr(ing.cfg_ctx[CtxW-1:0]),
      .wdata(cfg_write)
  );

  // REFERENCE TAG AND BLOCK COUNT OF EACH PACKET
  // A packet's first block follows the blocks of the command's earlier packets. The tag and
  // the count after each packet are written back by context. A context's own flag says
  // whether the RAM holds them yet, and the last write-back is forwarded to a packet that
  // opens before it lands.
  localparam int unsigned BlocksW = NLB_W + 1;

  logic [       NUM_CTX-1:0] ref_held;
  logic [              31:0] ref_read;
  logic [       BlocksW-1:0] blocks_read;
  logic [       BlocksW-1:0] back_count;
  logic [       BlocksW-1:0] open_count;
  logic [       BlocksW-1:0] packet_count;
  logic [         CTX_W-1:0] open_ctx;
  logic                      open_q;
  logic                      back_valid;
  logic [         CTX_W-1:0] back_ctx;
  logic [              31:0] back_ref;
  logic                      back_due;
  logic                      back_write;
  logic [   BLK_IN_UNIT_W:0] back_blocks;
  logic [              31:0] packet_ref;
  logic [31:BLK_IN_UNIT_W+1] packet_ref_carried;  // upper bits of packet_ref plus one
  logic [ BLK_IN_UNIT_W+1:0] back_low;
  logic [              31:0] open_ref;
  logic                      back_match;
  logic                      ref_in_ram;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(BlocksW + 32)
  ) u_ref (
      .clk  (clk),
      .re   (first),
      .raddr(ftl_rd_tid[CtxW-1:0]),
      .rdata({blocks_read, ref_read}),
      .we   (back_write && !clear),
      .waddr(back_ctx[CtxW-1:0]),
      .wdata({back_count, back_ref})
  );

  assign ref_in_ram = ref_held[open_ctx[CtxW-1:0]];
  assign back_match = back_valid && (back_ctx == open_ctx);
  assign open_ref   = back_match ? back_ref : (ref_in_ram ? ref_read : cfg_read.picfg.reftag);
  assign open_count = back_match ? back_count : (ref_in_ram ? blocks_read : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_held   <= '0;
      open_q     <= 1'b0;
      back_valid <= 1'b0;
      back_due   <= 1'b0;
      back_write <= 1'b0;
    end else begin
      open_q     <= first;
      back_due   <= accept && in_end;
      back_write <= back_due;
      if (ing.cfg_valid && (ing.cfg_ctx == back_ctx)) back_valid <= 1'b0;
      else if (back_due) back_valid <= 1'b1;
      if (back_write) ref_held[back_ctx[CtxW-1:0]] <= 1'b1;
      if (ing.cfg_valid) ref_held[ing.cfg_ctx[CtxW-1:0]] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first) begin
      open_ctx <= ftl_rd_tid;
    end
    if (open_q) begin
      packet_ref         <= open_ref;
      packet_ref_carried <= open_ref[31:BLK_IN_UNIT_W+1] + 1'b1;
      packet_count       <= open_count;
    end
    if (accept && in_end) back_blocks <= {1'b0, first ? '0 : in_blk} + 1'b1;
    if (back_due) begin
      back_ctx <= open_ctx;
      back_count <= packet_count + BlocksW'(back_blocks);
      back_ref <= {
        back_low[BLK_IN_UNIT_W+1] ? packet_ref_carried : packet_ref[31:BLK_IN_UNIT_W+1],
        back_low[BLK_IN_UNIT_W:0]
      };
    end
  end

  // At most eight blocks are added, so the low sum carries at most once into the upper bits,
  // whose increment is made a cycle ahead
  assign back_low = {1'b0, packet_ref[BLK_IN_UNIT_W:0]} + {1'b0, back_blocks};

  // PACKET LENGTH
  // A packet holds eight 512 B blocks, one 4 KiB block or the blocks left in the command.
  // Its last word is known from its fourth beat on, and a tlast before then is always short.
  // A long packet is ended at its last word and the rest, up to tlast, is dropped.
  logic                     length_q;
  logic                     packet_lba4k;
  logic [        NLB_W-1:0] packet_nlb;
  logic [        NLB_W-1:0] left_less_one;  // blocks left in the command, minus one
  logic [BLK_IN_UNIT_W-1:0] size_less_one;
  logic                     exp_none;  // the command has had all its blocks
  logic [   WORD_OFF_W-1:0] exp_last;  // word of the packet's last beat
  logic [   WORD_OFF_W-1:0] in_index;
  logic                     in_at_last;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      length_q <= 1'b0;
    end else begin
      length_q <= open_q;
    end
  end

  assign left_less_one = packet_nlb - packet_count[NLB_W-1:0];
  assign size_less_one = (left_less_one >= NLB_W'(7)) ? '1 : left_less_one[BLK_IN_UNIT_W-1:0];

  always_ff @(posedge clk) begin
    if (open_q) begin
      packet_lba4k <= cfg_read.lba4k;
      packet_nlb   <= cfg_read.nlb;
    end
    if (length_q) begin
      exp_none <= packet_count > BlocksW'(packet_nlb);
      if (packet_lba4k) exp_last <= '1;
      else if (packet_count > BlocksW'(packet_nlb)) exp_last <= WORD_OFF_W'(15);
      else exp_last <= {size_less_one, 4'b1111};
    end
  end

  assign in_index = open ? in_word : '0;
  assign in_at_last = (in_index >= WORD_OFF_W'(3)) && (in_index == exp_last);
  assign in_end = ftl_rd_tlast || in_at_last;
  assign in_bad = (ftl_rd_tlast != in_at_last) || (in_at_last && exp_none);

  // Settings of the packets between the stream and stage 1, the newest bypassed
  typedef struct packed {
    cfg_t             cfg;
    logic [31:0]      ref_first;
    logic [NLB_W-1:0] first_blk;
  } packet_t;

  packet_t packet_new;
  packet_t packet_head;
  logic    packet_empty;
  logic    packet_pop;
  logic    packet_push;

  assign packet_new = '{cfg: cfg_read, ref_first: open_ref, first_blk: open_count[NLB_W-1:0]};

  logic [1:0] packets_count;
  packet_t packets_entries_unused[2];
  logic [1:0] packets_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(packet_t)),
      .DEPTH(2)
  ) u_packets (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (packet_push),
      .push_data  (packet_new),
      .pop        (packet_pop),
      .head       (packet_head),
      .empty      (packet_empty),
      .full       (packets_full_unused),
      .count      (packets_count),
      .entries    (packets_entries_unused),
      .entry_valid(packets_entry_valid_unused)
  );

  // LANDING QUEUE
  beat_t queue_new;
  beat_t queue_head;
  logic  queue_empty;
  logic  queue_full_unused;
  logic  queue_pop;

  always_comb begin
    queue_new.data      = ftl_rd_tdata;
    queue_new.tuple     = ftl_rd_tuser[PI_W-1:0];
    queue_new.ctx       = ftl_rd_tid;
    queue_new.chunk     = beat_chunk;
    queue_new.word      = in_index;
    queue_new.blk       = open ? in_blk : '0;
    queue_new.blk_first = open ? in_first : 1'b1;
    queue_new.blk_end   = ftl_rd_tuser[TUSER_BLK_END] || in_end;
    queue_new.last      = in_end;
    queue_new.bad       = in_bad;
  end

  logic [$clog2(Depth + 1)-1:0] landing_count;
  beat_t landing_entries_unused[Depth];
  logic [Depth-1:0] landing_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(Depth)
  ) u_landing (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (accept),
      .push_data  (queue_new),
      .pop        (queue_pop),
      .head       (queue_head),
      .empty      (queue_empty),
      .full       (queue_full_unused),
      .count      (landing_count),
      .entries    (landing_entries_unused),
      .entry_valid(landing_entry_valid_unused)
  );

  assign room_next = clear || ((landing_count + ($clog2(
      Depth + 1
  ))'(accept) - ($clog2(
      Depth + 1
  ))'(queue_pop)) != ($clog2(
      Depth + 1
  ))'(Depth));
  assign packets_full_next = !clear && ((packets_count + 2'(packet_push) - 2'(packet_pop)) == 2'd2);

  // STAGE 1: BUFFER WRITES
  // The data word and the block's tuple go out on their own ports, and the beat moves on
  // only when both are taken, so no strobe or report precedes either write.
  logic    track_full;
  logic    s1_valid;
  logic    s1_ready;
  logic    s1_advance;
  logic    s1_hold;  // data word taken, waiting for the tuple or stage 2
  logic    s1_pi_hold;  // tuple taken
  logic    s1_done;
  beat_t   s1_beat;
  packet_t s1_packet;
  logic    s1_pi_write;
  logic    s1_data_ok;
  logic    s1_pi_ok;
  logic    s2_ready;

  assign queue_pop   = !queue_empty && s1_ready;
  assign packet_pop  = queue_pop && queue_head.last && !packet_empty;

  // A one-beat packet can leave for stage 1 as its settings are read, and is never queued
  assign packet_push = open_q && !(packet_empty && queue_pop && queue_head.last);

  // The write valids are flops of the next stage 1 state
  logic    wr_valid_q;
  logic    pi_wr_valid_q;
  logic    data_fire;
  logic    pi_fire;
  logic    s1_valid_next;
  logic    s1_hold_next;
  logic    s1_pi_hold_next;
  logic    s1_pi_write_next;
  packet_t s1_packet_new;

  assign data_fire     = wr_valid_q && ing_wr.ready;
  assign pi_fire       = pi_wr_valid_q && ing_pi_wr.ready;
  assign s1_pi_write   = PI_EN && s1_packet.cfg.pi_en && s1_beat.blk_end;
  assign s1_data_ok    = s1_hold || data_fire;
  assign s1_pi_ok      = !s1_pi_write || s1_pi_hold || pi_fire;
  assign s1_packet_new = packet_empty ? packet_new : packet_head;
  assign s1_done       = s1_data_ok && s1_pi_ok && !track_full;
  assign s1_advance    = s1_valid && s1_done && s2_ready;

  always_comb begin
    s1_valid_next   = s1_valid;
    s1_hold_next    = s1_hold || data_fire;
    s1_pi_hold_next = s1_pi_hold || pi_fire;
    if (s1_ready) begin
      s1_valid_next   = queue_pop;
      s1_hold_next    = 1'b0;
      s1_pi_hold_next = 1'b0;
    end
    if (clear) begin
      s1_valid_next   = 1'b0;
      s1_hold_next    = 1'b0;
      s1_pi_hold_next = 1'b0;
    end
    s1_pi_write_next = queue_pop ?
        (PI_EN && s1_packet_new.cfg.pi_en && queue_head.blk_end) : s1_pi_write;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_hold       <= 1'b0;
      s1_pi_hold    <= 1'b0;
      wr_valid_q    <= 1'b0;
      pi_wr_valid_q <= 1'b0;
    end else begin
      s1_valid      <= s1_valid_next;
      s1_hold       <= s1_hold_next;
      s1_pi_hold    <= s1_pi_hold_next;
      wr_valid_q    <= !clear_next && s1_valid_next && !s1_hold_next;
      pi_wr_valid_q <= !clear_next && s1_valid_next && s1_pi_write_next && !s1_pi_hold_next;
    end
  end

  // A packet's first beat can reach stage 1 in the cycle its settings are read
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      s1_beat   <= queue_head;
      s1_packet <= s1_packet_new;
    end
  end

  // The PI store keeps host byte order (byte 0 in the low lane) with big-endian fields,
  // and TUSER carries the fields as numbers
  logic [PI_W-1:0] host_tuple;

  always_comb begin
    for (int index = 0; index < PI_W / 8; index++) begin
      host_tuple[index*8+:8] = s1_beat.tuple[PI_W-8-index*8+:8];
    end
  end

  assign ing_wr.valid = wr_valid_q;
  assign ing_wr.pi = 1'b0;
  assign ing_wr.addr = {s1_beat.chunk, s1_beat.word};
  assign ing_wr.data = s1_beat.data;
  assign ing_wr.be = '1;

  assign ing_pi_wr.valid = pi_wr_valid_q;
  assign ing_pi_wr.pi = 1'b1;
  assign ing_pi_wr.addr = BUF_WADDR_W'({s1_beat.chunk, s1_beat.blk[BLK_IN_UNIT_W-1]});
  assign ing_pi_wr.be = '1;

  // The tuple goes out in a whole PI word, beside the tuples of the earlier blocks that share
  // the word, so the buffer writes it without a read-merge-write and reports it a cycle after
  // its pop. Slots of later blocks carry stale tuples until those blocks write the word again.
  localparam int unsigned Slots = HDATA_W / PI_W;

  logic [PI_W-1:0] word_tuples[Slots];
  logic [Slots-1:0] s1_slot;  // the beat's block slot, one-hot, to spread the select's load

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      for (int slot = 0; slot < Slots; slot++) begin
        s1_slot[slot] <= (queue_head.blk[1:0] == 2'(slot));
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      ing_pi_wr.data[slot*PI_W+:PI_W] = s1_slot[slot] ? host_tuple : word_tuples[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (pi_fire) word_tuples[s1_beat.blk[1:0]] <= host_tuple;
  end

  // STAGE 2: BEAT CRC
  logic          s2_valid;
  check_t        s2_beat;
  logic          s1_check_on;
  logic   [15:0] s1_beat_crc;
  logic   [15:0] s2_beat_crc;
  logic   [15:0] running;
  logic   [15:0] running_shifted;

  unv_pi_crc u_crc (
      .beat_data    (s1_beat.data),
      .beat_crc     (s1_beat_crc),
      .prior_crc    (running),
      .prior_shifted(running_shifted)
  );

  assign s1_ready = !s1_valid || (s1_done && s2_ready);
  assign s1_check_on = PI_EN && s1_packet.cfg.pi_en && (s1_packet.cfg.picfg.pit != 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid && s1_done;
    end
  end

  // Loaded whenever stage 2 can take a beat, also one that is not done and leaves stage 2
  // empty, which keeps the buffer's ready off these enables
  always_ff @(posedge clk) begin
    if (s2_ready) begin
      s2_beat <= '{
          tuple: s1_beat.tuple,
          ctx: s1_beat.ctx,
          chunk: s1_beat.chunk,
          blk: s1_beat.blk,
          blk_first: s1_beat.blk_first,
          blk_end: s1_beat.blk_end,
          last: s1_beat.last,
          bad: s1_beat.bad,
          pos: s1_packet.first_blk + (s1_beat.bad ? '0 : NLB_W'(s1_beat.blk)),
          check_guard: s1_check_on && s1_packet.cfg.picfg.prchk[2],
          check_app: s1_check_on && s1_packet.cfg.picfg.prchk[1],
          check_ref:
          s1_check_on
          &&
          s1_packet.cfg.picfg.prchk[0]
          && (
          s1_packet.cfg.picfg.pit != 2'd3
          ),
          type3: s1_packet.cfg.picfg.pit == 2'd3,
          apptag: s1_packet.cfg.picfg.apptag,
          appmask: s1_packet.cfg.picfg.appmask,
          ref_expected: s1_packet.ref_first + 32'(s1_beat.blk)
      };
      s2_beat_crc <= s1_beat_crc;
    end
  end

  // BLOCK CHECK
  logic           report_full;
  logic           report_push;
  report_t        report_new;
  logic    [15:0] block_crc;
  logic    [15:0] guard_seen;
  logic    [15:0] app_seen;
  logic    [31:0] ref_seen;
  logic           escape;
  logic           guard_bad;
  logic           app_bad;
  logic           ref_bad;
  logic           s2_take;

  assign s2_ready = !s2_valid || !report_full;
  assign s2_take = s2_valid && !report_full;
  assign block_crc = s2_beat.blk_first ? s2_beat_crc : (running_shifted ^ s2_beat_crc);

  assign guard_seen = s2_beat.tuple[63:48];
  assign app_seen = s2_beat.tuple[47:32];
  assign ref_seen = s2_beat.tuple[31:0];

  // Types 1 and 2 skip a block whose application tag is all ones; type 3 also needs the
  // reference tag all ones
  assign escape = (app_seen == 16'hFFFF) && (!s2_beat.type3 || (ref_seen == 32'hFFFF_FFFF));
  assign guard_bad = s2_beat.check_guard && (guard_seen != block_crc);
  assign app_bad = s2_beat.check_app &&
      ((app_seen & s2_beat.appmask) != (s2_beat.apptag & s2_beat.appmask));
  assign ref_bad = s2_beat.check_ref && (ref_seen != s2_beat.ref_expected);
  assign report_push = s2_take && s2_beat.blk_end;

  always_comb begin
    report_new.ctx    = s2_beat.ctx;
    report_new.chunk  = s2_beat.chunk;
    report_new.blk    = s2_beat.blk;
    report_new.last   = s2_beat.last;
    report_new.pos    = s2_beat.pos;
    report_new.status = STATUS_OK;
    if (s2_beat.bad) report_new.status = mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
    else if (!escape && guard_bad) report_new.status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
    else if (!escape && app_bad) report_new.status = mk_status(SCT_MEDIA, SC_APPTAG_CHECK);
    else if (!escape && ref_bad) report_new.status = mk_status(SCT_MEDIA, SC_REFTAG_CHECK);
  end

  always_ff @(posedge clk) begin
    if (s2_take) running <= block_crc;
  end

  // Taken and checked strobes. The host write side lets a piece's write addresses go once the
  // buffer has taken it, and stops a read's later writes when a block fails.
  logic                   s1_piece_end;
  logic [BLK_IN_UNIT_W:0] s1_piece_count;

  assign s1_piece_end = (s1_beat.word[WORD_OFF_W-BLK_IN_UNIT_W-1:0] == '1);
  assign s1_piece_count = {1'b0, s1_beat.word[WORD_OFF_W-1-:BLK_IN_UNIT_W]} +
      (BLK_IN_UNIT_W + 1)'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      blkchk.taken_valid <= 1'b0;
      blkchk.blk_valid   <= 1'b0;
    end else begin
      blkchk.taken_valid <= s1_advance && s1_piece_end;
      blkchk.blk_valid   <= report_push;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance && s1_piece_end) begin
      blkchk.taken_chunk <= s1_beat.chunk;
      blkchk.taken_count <= s1_piece_count;
    end
    if (report_push) begin
      blkchk.blk_ctx   <= s2_beat.ctx;
      blkchk.blk_chunk <= s2_beat.chunk;
      blkchk.blk_ok    <= (report_new.status == STATUS_OK);
    end
  end

  // LANDING
  // A piece or block end waits here until the buffer has reported its writes in the RAM
  logic blocks_landed_next;
  logic blk_valid_q;
  logic report_pop;

  assign report_pop = blk_valid_q && ing.blk_ready;

  unv_pi_land u_land (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .clear_next        (clear_next),
      .data_take         (data_fire),
      .data_done         (ing_wr.done),
      .pi_take           (pi_fire),
      .pi_done           (ing_pi_wr.done),
      .push              (s1_advance && (s1_piece_end || s1_beat.blk_end)),
      .push_chunk        (s1_beat.chunk),
      .push_count        (s1_piece_count),
      .push_piece        (s1_piece_end),
      .push_block        (s1_beat.blk_end),
      .full              (track_full),
      .land_valid        (blkchk.land_valid),
      .land_chunk        (blkchk.land_chunk),
      .land_count        (blkchk.land_count),
      .report_taken      (report_pop),
      .blocks_landed_next(blocks_landed_next)
  );

  // BLOCK REPORTS
  report_t report_head;
  logic    report_empty_unused;

  logic [$clog2(ReportDepth + 1)-1:0] reports_count;
  report_t reports_entries_unused[ReportDepth];
  logic [ReportDepth-1:0] reports_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(report_t)),
      .DEPTH(ReportDepth),
      .HEAD_REG(1'b1)
  ) u_reports (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (report_push),
      .push_data  (report_new),
      .pop        (report_pop),
      .head       (report_head),
      .empty      (report_empty_unused),
      .full       (report_full),
      .count      (reports_count),
      .entries    (reports_entries_unused),
      .entry_valid(reports_entry_valid_unused)
  );

  // A block is reported once checked and landed
  localparam int unsigned ReportCountW = $clog2(ReportDepth + 1);

  logic report_waiting_next;

  assign report_waiting_next = !clear && ((reports_count + ReportCountW'(report_push) -
                                           ReportCountW'(report_pop)) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_valid_q <= 1'b0;
    end else begin
      blk_valid_q <= !clear_next && report_waiting_next && blocks_landed_next;
    end
  end

  assign ing.blk_valid  = blk_valid_q;
  assign ing.blk_ctx    = report_head.ctx;
  assign ing.blk_chunk  = report_head.chunk;
  assign ing.blk_idx    = report_head.blk;
  assign ing.blk_last   = report_head.last;
  assign ing.blk_status = report_head.status;
  assign ing.blk_pos    = report_head.pos;

endmodule
