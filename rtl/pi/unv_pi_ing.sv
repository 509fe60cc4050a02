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
    input  logic                                 discard,
           unv_ing_if.pi                         ing,
           unv_blkchk_if.pi                      blkchk,
           unv_bufwr_if.src                      ing_wr,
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
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned ReportDepth = 4;
  localparam int unsigned ReportPtrW = $clog2(ReportDepth);

  // Block ends come from the stream, so the block size is not kept
  typedef struct packed {
    logic       pi_en;
    unv_picfg_t picfg;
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
  } beat_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     last;
    unv_status_t              status;
  } report_t;

  typedef struct packed {
    logic [PI_W-1:0]          tuple;
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic [BLK_IN_UNIT_W-1:0] piece;      // 512 B piece of the chunk
    logic                     piece_end;
    logic                     blk_first;
    logic                     blk_end;
    logic                     last;
    logic                     pi_en;
    unv_picfg_t               picfg;
  } check_t;

  // CHECK SETTINGS BY CONTEXT
  cfg_t cfg_write;
  cfg_t cfg_read;
  logic cfg_re;

  assign cfg_write = '{pi_en: ing.cfg_pi_en, picfg: ing.cfg_picfg};

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CfgW)
  ) u_cfg (
      .clk  (clk),
      .re   (cfg_re),
      .raddr(ftl_rd_tid[CtxW-1:0]),
      .rdata(cfg_read),
      .we   (ing.cfg_valid && !clear),
      .waddr(ing.cfg_ctx[CtxW-1:0]),
      .wdata(cfg_write)
  );

  // PACKET OPEN
  // A packet is taken only once it holds a chunk. Two packets can be open between the
  // stream and the write stage, each with its own copy of the settings.
  logic                     open;
  logic                     grant;
  logic                     grant_q;
  logic [      CHUNK_W-1:0] packet_chunk;
  logic [        CTX_W-1:0] packet_ctx;
  logic [              1:0] cfg_count;
  logic                     cfg_wr;
  logic                     cfg_rd;
  cfg_t                     cfg_slot     [2];
  logic                     room;
  logic                     accept;
  logic                     take;
  logic [   WORD_OFF_W-1:0] in_word;
  logic [BLK_IN_UNIT_W-1:0] in_blk;
  logic                     in_first;

  assign chunk.alloc_valid = !open && !grant_q && ftl_rd_tvalid && !discard && !clear &&
      (cfg_count != 2'd2);
  assign grant = chunk.alloc_valid && chunk.alloc_ready;
  assign cfg_re = chunk.alloc_valid;
  assign chunk.free_valid = 1'b0;
  assign chunk.free_dir = DIR_C2H;
  assign chunk.free_chunk = '0;

  assign ftl_rd_tready = !clear && (discard || (open && room));
  assign take = ftl_rd_tvalid && ftl_rd_tready;
  assign accept = take && !discard;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open    <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant;
      if (discard || (accept && ftl_rd_tlast)) open <= 1'b0;
      else if (grant) open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      packet_chunk <= chunk.alloc_chunk;
      packet_ctx   <= ftl_rd_tid;
      in_word      <= '0;
      in_blk       <= '0;
      in_first     <= 1'b1;
    end else if (accept) begin
      in_word  <= in_word + WORD_OFF_W'(1);
      in_first <= ftl_rd_tuser[TUSER_BLK_END];
      if (ftl_rd_tuser[TUSER_BLK_END]) in_blk <= in_blk + BLK_IN_UNIT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_q) cfg_slot[cfg_wr] <= cfg_read;
  end

  // Packet opened, for the unit's host segments
  assign ing.open_valid = grant_q;
  assign ing.open_ctx = packet_ctx;
  assign ing.open_chunk = packet_chunk;
  assign blkchk.open_valid = grant_q;
  assign blkchk.open_chunk = packet_chunk;

  // LANDING QUEUE
  beat_t            queue       [Depth];
  beat_t            queue_new;
  beat_t            queue_head;
  logic  [PtrW-1:0] queue_wr;
  logic  [PtrW-1:0] queue_rd;
  logic  [  PtrW:0] queue_count;
  logic  [  PtrW:0] queue_next;
  logic             queue_pop;

  always_comb begin
    queue_new.data      = ftl_rd_tdata;
    queue_new.tuple     = ftl_rd_tuser[PI_W-1:0];
    queue_new.ctx       = ftl_rd_tid;
    queue_new.chunk     = packet_chunk;
    queue_new.word      = in_word;
    queue_new.blk       = in_blk;
    queue_new.blk_first = in_first;
    queue_new.blk_end   = ftl_rd_tuser[TUSER_BLK_END] || ftl_rd_tlast;
    queue_new.last      = ftl_rd_tlast;
  end

  assign queue_head = queue[queue_rd];
  assign queue_next = queue_count + (PtrW + 1)'(accept) - (PtrW + 1)'(queue_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
      room        <= 1'b0;
      cfg_wr      <= 1'b0;
      cfg_rd      <= 1'b0;
      cfg_count   <= '0;
    end else begin
      queue_count <= queue_next;
      room        <= queue_next < (PtrW + 1)'(Depth);
      if (accept) queue_wr <= queue_wr + PtrW'(1);
      if (queue_pop) queue_rd <= queue_rd + PtrW'(1);
      if (grant_q) cfg_wr <= !cfg_wr;
      if (queue_pop && queue_head.last) cfg_rd <= !cfg_rd;
      cfg_count <= cfg_count + 2'(grant) - 2'(queue_pop && queue_head.last);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) queue[queue_wr] <= queue_new;
  end

  // STAGE 1: BUFFER WRITES
  // The PI tuple goes to the PI store right after the block's last word, so the block
  // report never precedes either write.
  logic  s1_valid;
  logic  s1_ready;
  logic  s1_pi_phase;
  logic  s1_hold;  // both writes taken, waiting for stage 2
  logic  s1_final;
  logic  s1_wrote;
  logic  s1_done;
  beat_t s1_beat;
  cfg_t  s1_cfg;
  logic  s1_pi_write;

  assign s1_pi_write = PI_EN && s1_cfg.pi_en && s1_beat.blk_end;
  assign s1_final    = s1_pi_phase || !s1_pi_write;
  assign s1_wrote    = ing_wr.valid && ing_wr.ready;
  assign s1_done     = s1_hold || (s1_wrote && s1_final);
  assign queue_pop   = (queue_count != '0) && s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid    <= 1'b0;
      s1_pi_phase <= 1'b0;
      s1_hold     <= 1'b0;
    end else if (s1_ready) begin
      s1_valid    <= queue_pop;
      s1_pi_phase <= 1'b0;
      s1_hold     <= 1'b0;
    end else if (s1_wrote) begin
      s1_pi_phase <= !s1_final;
      s1_hold     <= s1_final;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      s1_beat <= queue_head;
      s1_cfg  <= cfg_slot[cfg_rd];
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

  assign ing_wr.valid = s1_valid && !s1_hold && !clear;
  assign ing_wr.pi = s1_pi_phase;
  assign ing_wr.addr  = s1_pi_phase ?
      BUF_WADDR_W'({s1_beat.chunk, s1_beat.blk[BLK_IN_UNIT_W-1]}) :
      {s1_beat.chunk, s1_beat.word};
  assign ing_wr.data = s1_pi_phase ? {(HDATA_W / PI_W) {host_tuple}} : s1_beat.data;
  assign ing_wr.be = s1_pi_phase ? (HSTRB_W'(8'hFF) << {s1_beat.blk[1:0], 3'b000}) : '1;

  // STAGE 2: BEAT CRC
  logic          s2_valid;
  logic          s2_ready;
  check_t        s2_beat;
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

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid && s1_done;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_ready && s1_done) begin
      s2_beat <= '{
          tuple: s1_beat.tuple,
          ctx: s1_beat.ctx,
          chunk: s1_beat.chunk,
          blk: s1_beat.blk,
          piece: s1_beat.word[WORD_OFF_W-1-:BLK_IN_UNIT_W],
          piece_end: (s1_beat.word[WORD_OFF_W-BLK_IN_UNIT_W-1:0] == '1),
          blk_first: s1_beat.blk_first,
          blk_end: s1_beat.blk_end,
          last: s1_beat.last,
          pi_en: s1_cfg.pi_en,
          picfg: s1_cfg.picfg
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
  logic           check_on;
  logic           app_escape;
  logic           guard_bad;
  logic           app_bad;
  logic           s2_take;

  assign s2_ready = !s2_valid || !report_full;
  assign s2_take = s2_valid && !report_full;
  assign block_crc = s2_beat.blk_first ? s2_beat_crc : (running_shifted ^ s2_beat_crc);

  assign guard_seen = s2_beat.tuple[63:48];
  assign app_seen = s2_beat.tuple[47:32];
  assign ref_seen = s2_beat.tuple[31:0];
  assign check_on = PI_EN && s2_beat.pi_en;
  assign app_escape  = (app_seen == 16'hFFFF) &&
      ((s2_beat.picfg.pit != 2'd3) || (ref_seen == 32'hFFFF_FFFF));
  assign guard_bad = check_on && s2_beat.picfg.prchk[2] && !app_escape && (guard_seen != block_crc);
  assign app_bad     = check_on && s2_beat.picfg.prchk[1] && !app_escape &&
      ((app_seen & s2_beat.picfg.appmask) != (s2_beat.picfg.apptag & s2_beat.picfg.appmask));
  assign report_push = s2_take && s2_beat.blk_end;

  always_comb begin
    report_new.ctx    = s2_beat.ctx;
    report_new.chunk  = s2_beat.chunk;
    report_new.blk    = s2_beat.blk;
    report_new.last   = s2_beat.last;
    report_new.status = STATUS_OK;
    if (guard_bad) report_new.status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
    else if (app_bad) report_new.status = mk_status(SCT_MEDIA, SC_APPTAG_CHECK);
  end

  always_ff @(posedge clk) begin
    if (s2_take) running <= block_crc;
  end

  // Block-checked strobe: the host write side releases the block's writes on it. Without a
  // check each 512 B piece goes at its end, so a 4 KiB block does not wait for its last beat.
  logic strobe;

  assign strobe = report_push || (s2_take && !check_on && s2_beat.piece_end);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) blkchk.blk_valid <= 1'b0;
    else blkchk.blk_valid <= strobe;
  end

  always_ff @(posedge clk) begin
    if (strobe) begin
      blkchk.blk_ctx   <= s2_beat.ctx;
      blkchk.blk_chunk <= s2_beat.chunk;
      blkchk.blk_count <= {1'b0, s2_beat.piece} + (BLK_IN_UNIT_W + 1)'(1);
      blkchk.blk_ok    <= (report_new.status == STATUS_OK);
    end
  end

  // BLOCK REPORTS
  report_t                  report_mem   [ReportDepth];
  report_t                  report_head;
  logic    [ReportPtrW-1:0] report_wr;
  logic    [ReportPtrW-1:0] report_rd;
  logic    [  ReportPtrW:0] report_count;
  logic                     report_pop;

  assign report_full = report_count == (ReportPtrW + 1)'(ReportDepth);
  assign report_head = report_mem[report_rd];
  assign report_pop  = ing.blk_valid && ing.blk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      report_wr    <= '0;
      report_rd    <= '0;
      report_count <= '0;
    end else begin
      report_count <= report_count + (ReportPtrW + 1)'(report_push) - (ReportPtrW + 1)'(report_pop);
      if (report_push) report_wr <= report_wr + ReportPtrW'(1);
      if (report_pop) report_rd <= report_rd + ReportPtrW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (report_push) report_mem[report_wr] <= report_new;
  end

  assign ing.blk_valid  = report_count != '0;
  assign ing.blk_ctx    = report_head.ctx;
  assign ing.blk_chunk  = report_head.chunk;
  assign ing.blk_idx    = report_head.blk;
  assign ing.blk_last   = report_head.last;
  assign ing.blk_status = report_head.status;

endmodule
