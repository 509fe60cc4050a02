// FTL write stream: reads each unit from the buffer, checks or inserts PI, sends one packet.
module unv_pi_egr
  import unv_pkg::*;
#(
    parameter bit PI_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              clear_next,
    input  logic                              quiesce,
    output logic                              pi_busy,
           unv_egr_if.pi                      egr,
           unv_bufrd_if.src                   egr_rd,
           unv_bufrd_if.src                   egr_pi_rd,
    output logic                              ftl_wr_tvalid,
    input  logic                              ftl_wr_tready,
    output logic            [    HDATA_W-1:0] ftl_wr_tdata,
    output logic            [      CTX_W-1:0] ftl_wr_tid,
    output logic            [FTL_TUSER_W-1:0] ftl_wr_tuser,
    output logic                              ftl_wr_tlast
);

  localparam int unsigned Depth = 8;  // covers the buffer read latency
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned UnitDepth = 4;
  localparam int unsigned PiDepth = 4;  // PI words of two units
  localparam int unsigned PiCountW = $clog2(PiDepth + 1);

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    logic               pi_en;
    logic               insert;
    logic               check_guard;
    logic               check_app;
    logic               check_ref;
    logic               type3;
    logic [15:0]        apptag;
    logic [15:0]        appmask;
    logic [NLB_W-1:0]   first_blk;
  } unit_t;

  typedef struct packed {
    logic        abandon;
    logic [1:0]  slot;
    logic        unit_first;
    logic        blk_first;
    logic        blk_end;
    logic        unit_last;
    logic        pi_use;        // the block's tuple is in the head PI word
    logic        pi_release;    // last block of the head PI word
    logic [31:0] ref_expected;
  } tag_t;

  typedef struct packed {
    logic        abandon;
    logic        unit_first;
    logic        blk_first;
    logic        blk_end;
    logic        unit_last;
    logic [31:0] ref_expected;
  } beat_tag_t;

  typedef struct packed {
    logic [CHUNK_W-1:0] chunk;
    logic               two_words;
  } pi_req_t;

  // UNIT ACCEPT
  logic  unit_full_unused;
  logic  pi_req_full_unused;
  logic  unit_push;
  unit_t unit_new;
  logic  check_on;
  logic  insert;
  logic  pi_fetch;

  // Checks need a PI type; metadata without one is carried as it is
  assign check_on = PI_EN && egr.pi_en && (egr.picfg.pit != 2'd0) && !egr.abandon;
  assign insert   = check_on && egr.picfg.pract;
  assign pi_fetch = PI_EN && egr.pi_en && !insert && !egr.abandon;

  always_comb begin
    unit_new             = '0;
    unit_new.ctx         = egr.ctx;
    unit_new.chunk       = egr.chunk;
    unit_new.pi_en       = PI_EN && egr.pi_en;
    unit_new.insert      = insert;
    unit_new.check_guard = check_on && !insert && egr.picfg.prchk[2];
    unit_new.check_app   = check_on && !insert && egr.picfg.prchk[1];
    unit_new.check_ref   = check_on && !insert && egr.picfg.prchk[0] && (egr.picfg.pit != 2'd3);
    unit_new.type3       = egr.picfg.pit == 2'd3;
    unit_new.apptag      = egr.picfg.apptag;
    unit_new.appmask     = egr.picfg.appmask;
    unit_new.first_blk   = egr.first_blk;
  end

  // The next unit waits in its own register so the issue runs without a gap between units
  logic                  next_valid;
  logic                  next_abandon;
  logic                  next_lba4k;
  logic [   CHUNK_W-1:0] next_chunk;
  logic                  next_pi_words;
  logic                  next_type3;
  logic [          31:0] next_reftag;
  logic [WORD_OFF_W-1:0] next_last_word;

  // The ready is a flop of the next state, low in the clear
  logic                  egr_ready_q;
  logic                  next_valid_next;
  logic                  unit_full_next;
  logic                  pi_req_full_next;

  assign egr.ready = egr_ready_q;
  assign unit_push = egr.valid && egr_ready_q;

  always_ff @(posedge clk) begin
    if (unit_push) begin
      next_abandon   <= egr.abandon;
      next_lba4k     <= egr.lba4k;
      next_chunk     <= egr.chunk;
      next_pi_words  <= pi_fetch;
      next_type3     <= egr.picfg.pit == 2'd3;
      next_reftag    <= egr.picfg.reftag;
      next_last_word <= egr.lba4k ? '1 : WORD_OFF_W'({egr.nblk, 4'b0000} - 8'd1);
    end
  end

  // DATA READ ISSUE
  logic                  active;
  logic                  unit_abandon;
  logic                  unit_lba4k;
  logic [   CHUNK_W-1:0] unit_chunk;
  logic                  unit_pi_words;
  logic                  unit_type3;
  logic [          31:0] block_reftag;  // expected reference tag of the block being read
  logic [          31:8] reftag_upper_inc;
  logic [WORD_OFF_W-1:0] word;
  logic [WORD_OFF_W-1:0] last_word;
  logic                  finishing;
  logic                  load;
  logic                  tag_full;
  logic                  issue;
  logic                  tag_push;
  tag_t                  tag_new;

  logic                  rd_valid_q;
  logic                  active_next;
  logic                  abandon_next;
  logic                  tag_full_next;

  assign egr_rd.req_valid = rd_valid_q;
  assign egr_rd.req_pi = 1'b0;
  assign egr_rd.req_addr = {unit_chunk, word};
  assign issue = rd_valid_q && egr_rd.req_ready;
  assign tag_push = issue || (active && unit_abandon && !tag_full && !clear);

  logic [1:0] word_slot;  // place of the word's block in its PI word

  assign word_slot = unit_lba4k ? '0 : word[5:4];

  always_comb begin
    tag_new              = '0;
    tag_new.abandon      = unit_abandon;
    tag_new.slot         = word_slot;
    tag_new.unit_first   = unit_abandon || (word == '0);
    tag_new.blk_first    = unit_lba4k ? (word == '0) : (word[3:0] == 4'd0);
    tag_new.blk_end      = !unit_abandon && (unit_lba4k ? (word == '1) : (word[3:0] == 4'd15));
    tag_new.unit_last    = unit_abandon || (word == last_word);
    tag_new.pi_use       = tag_new.blk_end && unit_pi_words;
    tag_new.pi_release   = tag_new.pi_use && ((word_slot == 2'd3) || tag_new.unit_last);
    tag_new.ref_expected = block_reftag;
  end

  assign finishing = tag_push && tag_new.unit_last;
  assign load = next_valid && (!active || finishing);

  always_comb begin
    active_next = active;
    next_valid_next = next_valid;
    if (load) active_next = 1'b1;
    else if (finishing) active_next = 1'b0;
    if (unit_push) next_valid_next = 1'b1;
    else if (load) next_valid_next = 1'b0;
    if (clear) begin
      active_next = 1'b0;
      next_valid_next = 1'b0;
    end
    abandon_next = load ? next_abandon : unit_abandon;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      next_valid  <= 1'b0;
      egr_ready_q <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      active      <= active_next;
      next_valid  <= next_valid_next;
      egr_ready_q <= !clear_next && !next_valid_next && !unit_full_next && !pi_req_full_next;
      rd_valid_q  <= !clear_next && active_next && !abandon_next && !tag_full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      unit_abandon  <= next_abandon;
      unit_lba4k    <= next_lba4k;
      unit_chunk    <= next_chunk;
      unit_pi_words <= next_pi_words;
      unit_type3    <= next_type3;
      block_reftag  <= next_reftag;
      word          <= '0;
      last_word     <= next_last_word;
    end else if (issue) begin
      word <= word + WORD_OFF_W'(1);
      if (tag_new.blk_end && !unit_type3) begin
        block_reftag[31:8] <= (block_reftag[7:0] == '1) ? reftag_upper_inc : block_reftag[31:8];
        block_reftag[7:0]  <= block_reftag[7:0] + 8'd1;
      end
    end
  end

  // The upper reference tag bits are incremented a cycle ahead, off the late issue enable.
  // Block ends are at least 16 issues apart, the first one after a load included, so the
  // value is always current when the low byte wraps.
  always_ff @(posedge clk) begin
    reftag_upper_inc <= block_reftag[31:8] + 24'd1;
  end

  // PI READ ISSUE
  // A unit's PI words are read on their own port as soon as it is accepted, and wait in
  // a four-word queue, which is released block by block as the data passes stage 1.
  pi_req_t                             pi_req_new;
  pi_req_t                             pi_req_head;
  logic                                pi_req_empty_unused;
  logic                                pi_req_pop;
  logic                                pi_second;
  logic                                pi_issue;
  logic    [             PiCountW-1:0] pi_used;
  logic                                pi_release;

  logic    [$clog2(UnitDepth + 1)-1:0] pi_req_count;
  logic                                pi_rd_valid_q;
  logic                                pi_req_empty_next;
  logic    [             PiCountW-1:0] pi_used_next;
  pi_req_t                             pi_req_entries_unused     [UnitDepth];
  logic    [            UnitDepth-1:0] pi_req_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(pi_req_t)),
      .DEPTH(UnitDepth),
      .HEAD_REG(1'b1)
  ) u_pi_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (unit_push && pi_fetch),
      .push_data  (pi_req_new),
      .pop        (pi_req_pop),
      .head       (pi_req_head),
      .empty      (pi_req_empty_unused),
      .full       (pi_req_full_unused),
      .count      (pi_req_count),
      .entries    (pi_req_entries_unused),
      .entry_valid(pi_req_entry_valid_unused)
  );

  assign pi_req_new = '{chunk: egr.chunk, two_words: !egr.lba4k && (egr.nblk > 4'd4)};
  assign egr_pi_rd.req_valid = pi_rd_valid_q;
  assign egr_pi_rd.req_pi = 1'b1;
  assign egr_pi_rd.req_addr = BUF_WADDR_W'({pi_req_head.chunk, pi_second});
  assign pi_issue = pi_rd_valid_q && egr_pi_rd.req_ready;
  assign pi_req_pop = pi_issue && (pi_second || !pi_req_head.two_words);
  assign pi_used_next = clear ? '0 : pi_used + PiCountW'(pi_issue) - PiCountW'(pi_release);
  assign pi_req_empty_next = clear || ((pi_req_count + ($clog2(
      UnitDepth + 1
  ))'(unit_push && pi_fetch) - ($clog2(
      UnitDepth + 1
  ))'(pi_req_pop)) == '0);
  assign pi_req_full_next = !clear && ((pi_req_count + ($clog2(
      UnitDepth + 1
  ))'(unit_push && pi_fetch) - ($clog2(
      UnitDepth + 1
  ))'(pi_req_pop)) == ($clog2(
      UnitDepth + 1
  ))'(UnitDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pi_second     <= 1'b0;
      pi_used       <= '0;
      pi_rd_valid_q <= 1'b0;
    end else begin
      if (clear) pi_second <= 1'b0;
      else if (pi_issue) pi_second <= !pi_req_pop;
      pi_used       <= pi_used_next;
      pi_rd_valid_q <= !clear_next && !pi_req_empty_next && (pi_used_next != PiCountW'(PiDepth));
    end
  end

  // UNIT QUEUE
  // The unit in stage 3 waits in a register of its own, so the block check and TUSER start
  // from flops rather than the queue's read mux.
  unit_t                             unit_head;
  logic                              units_empty;
  logic                              unit_pop;
  unit_t                             head;
  logic                              head_valid;
  logic                              head_done;

  logic  [$clog2(UnitDepth + 1)-1:0] units_count;
  unit_t                             units_entries_unused     [UnitDepth];
  logic  [            UnitDepth-1:0] units_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(unit_t)),
      .DEPTH(UnitDepth)
  ) u_units (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (unit_push),
      .push_data  (unit_new),
      .pop        (unit_pop),
      .head       (unit_head),
      .empty      (units_empty),
      .full       (unit_full_unused),
      .count      (units_count),
      .entries    (units_entries_unused),
      .entry_valid(units_entry_valid_unused)
  );

  assign unit_pop = !units_empty && (!head_valid || head_done);
  assign unit_full_next = !clear && ((units_count + ($clog2(
      UnitDepth + 1
  ))'(unit_push) - ($clog2(
      UnitDepth + 1
  ))'(unit_pop)) == ($clog2(
      UnitDepth + 1
  ))'(UnitDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid <= 1'b0;
    end else if (unit_pop) begin
      head_valid <= 1'b1;
    end else if (head_done) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_pop) head <= unit_head;
  end

  // TAG, DATA AND PI WORD QUEUES
  tag_t               tag_head;
  logic               tag_empty;
  logic [ CountW-1:0] tag_count;
  logic [HDATA_W-1:0] data_head;
  logic               data_empty;
  logic [ CountW-1:0] data_count;
  logic [HDATA_W-1:0] pi_head;
  logic               pi_empty;
  logic               pop;
  logic               data_pop;

  tag_t               tags_entries_unused     [Depth];
  logic [  Depth-1:0] tags_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(Depth)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (tag_push),
      .push_data  (tag_new),
      .pop        (pop),
      .head       (tag_head),
      .empty      (tag_empty),
      .full       (tag_full),
      .count      (tag_count),
      .entries    (tags_entries_unused),
      .entry_valid(tags_entry_valid_unused)
  );

  assign tag_full_next = !clear &&
      ((tag_count + CountW'(tag_push) - CountW'(pop)) == CountW'(Depth));

  logic               data_full_unused;
  logic [HDATA_W-1:0] data_entries_unused     [Depth];
  logic [  Depth-1:0] data_entry_valid_unused;

  unv_fifo #(
      .WIDTH(HDATA_W),
      .DEPTH(Depth)
  ) u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (egr_rd.rsp_valid),
      .push_data  (egr_rd.rsp_data),
      .pop        (data_pop),
      .head       (data_head),
      .empty      (data_empty),
      .full       (data_full_unused),
      .count      (data_count),
      .entries    (data_entries_unused),
      .entry_valid(data_entry_valid_unused)
  );

  logic                           pi_words_full_unused;
  logic [$clog2(PiDepth + 1)-1:0] pi_words_count_unused;
  logic [            HDATA_W-1:0] pi_words_entries_unused     [PiDepth];
  logic [            PiDepth-1:0] pi_words_entry_valid_unused;

  unv_fifo #(
      .WIDTH(HDATA_W),
      .DEPTH(PiDepth)
  ) u_pi_words (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (egr_pi_rd.rsp_valid),
      .push_data  (egr_pi_rd.rsp_data),
      .pop        (pi_release),
      .head       (pi_head),
      .empty      (pi_empty),
      .full       (pi_words_full_unused),
      .count      (pi_words_count_unused),
      .entries    (pi_words_entries_unused),
      .entry_valid(pi_words_entry_valid_unused)
  );

  // STAGE 1: POP
  logic                    s1_valid;
  logic                    s1_ready;
  logic                    head_ready;
  beat_tag_t               s1_tag;
  logic      [HDATA_W-1:0] s1_data;
  logic      [   PI_W-1:0] s1_tuple;

  assign head_ready = !tag_empty && (tag_head.abandon || !data_empty) &&
      (!tag_head.pi_use || !pi_empty);
  assign pop = head_ready && s1_ready;
  assign data_pop = pop && !tag_head.abandon;
  assign pi_release = pop && tag_head.pi_release;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else if (s1_ready) begin
      s1_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready) begin
      s1_tag <= '{
          abandon: tag_head.abandon,
          unit_first: tag_head.unit_first,
          blk_first: tag_head.blk_first,
          blk_end: tag_head.blk_end,
          unit_last: tag_head.unit_last,
          ref_expected: tag_head.ref_expected
      };
      s1_data <= tag_head.abandon ? '0 : data_head;
      s1_tuple <= pi_head[tag_head.slot*PI_W+:PI_W];
    end
  end

  // STAGE 2: BEAT CRC
  logic                    s2_valid;
  logic                    s2_ready;
  beat_tag_t               s2_tag;
  logic      [HDATA_W-1:0] s2_data;
  logic      [   PI_W-1:0] s2_tuple;
  logic      [       15:0] s2_beat_crc;
  logic      [       15:0] s1_beat_crc;
  logic      [       15:0] running;
  logic      [       15:0] running_shifted;

  unv_pi_crc u_crc (
      .beat_data    (s1_data),
      .beat_crc     (s1_beat_crc),
      .prior_crc    (running),
      .prior_shifted(running_shifted)
  );

  assign s1_ready = !s1_valid || s2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_ready) begin
      s2_tag      <= s1_tag;
      s2_data     <= s1_data;
      s2_tuple    <= s1_tuple;
      s2_beat_crc <= s1_beat_crc;
    end
  end

  // STAGE 3: BLOCK CHECK
  logic                            out_ready;
  logic                            dropping;
  logic        [             15:0] block_crc;
  logic        [             15:0] guard_seen;
  logic        [             15:0] app_seen;
  logic        [             31:0] ref_seen;
  logic                            escape;
  logic                            guard_bad;
  logic                            app_bad;
  logic                            ref_bad;
  logic                            fail;
  unv_status_t                     fail_status;
  unv_status_t                     unit_status;
  logic        [        NLB_W-1:0] unit_pos;
  logic        [        NLB_W-1:0] fail_pos;
  logic        [BLK_IN_UNIT_W-1:0] s2_blk;  // block of the unit in stage 3
  logic        [         PI_W-1:0] tuple_out;
  logic                            s2_take;
  logic                            s2_end;
  logic                            s2_hold;

  assign block_crc = s2_tag.blk_first ? s2_beat_crc : (running_shifted ^ s2_beat_crc);

  // The PI store keeps host byte order (byte 0 in the low lane) with big-endian fields,
  // and TUSER carries the fields as numbers
  assign guard_seen = {s2_tuple[7:0], s2_tuple[15:8]};
  assign app_seen = {s2_tuple[23:16], s2_tuple[31:24]};
  assign ref_seen = {s2_tuple[39:32], s2_tuple[47:40], s2_tuple[55:48], s2_tuple[63:56]};

  // Types 1 and 2 skip a block whose application tag is all ones; type 3 also needs the
  // reference tag all ones
  assign escape = (app_seen == 16'hFFFF) && (!head.type3 || (ref_seen == 32'hFFFF_FFFF));
  assign guard_bad = head.check_guard && (guard_seen != block_crc);
  assign app_bad = head.check_app && ((app_seen & head.appmask) != (head.apptag & head.appmask));
  assign ref_bad = head.check_ref && (ref_seen != s2_tag.ref_expected);
  assign fail = s2_valid && !s2_tag.abandon && s2_tag.blk_end && !escape &&
      (guard_bad || app_bad || ref_bad);

  always_comb begin
    fail_status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
    if (!guard_bad && app_bad) fail_status = mk_status(SCT_MEDIA, SC_APPTAG_CHECK);
    if (!guard_bad && !app_bad) fail_status = mk_status(SCT_MEDIA, SC_REFTAG_CHECK);
  end

  always_comb begin
    tuple_out = '0;
    if (s2_tag.blk_end && head.insert) begin
      tuple_out = {block_crc, head.apptag, s2_tag.ref_expected};
    end else if (s2_tag.blk_end && head.pi_en) begin
      tuple_out = {guard_seen, app_seen, ref_seen};
    end
  end

  // During a reset drain a packet that has started finishes, and no new one starts
  assign s2_hold   = s2_tag.unit_first && quiesce;
  assign out_ready = !ftl_wr_tvalid || ftl_wr_tready;
  assign s2_ready  = !s2_valid || (out_ready && !s2_hold);
  assign s2_take   = s2_valid && out_ready && !s2_hold;
  assign s2_end    = s2_take && s2_tag.unit_last;
  assign head_done = s2_end;

  always_ff @(posedge clk) begin
    if (s2_take) running <= block_crc;
  end

  // Failing block within the command, for the error log
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_blk <= '0;
    end else if (s2_take && s2_tag.unit_last) begin
      s2_blk <= '0;
    end else if (s2_take && s2_tag.blk_end) begin
      s2_blk <= s2_blk + 1'b1;
    end
  end

  assign fail_pos = head.first_blk + NLB_W'(s2_blk);

  // OUTPUT BEAT
  logic                    out_end;
  unv_status_t             out_status;
  logic        [NLB_W-1:0] out_pos;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ftl_wr_tvalid <= 1'b0;
      dropping      <= 1'b0;
      unit_status   <= STATUS_OK;
      unit_pos      <= '0;
    end else begin
      if (out_ready) ftl_wr_tvalid <= s2_take && !dropping;
      if (s2_take && fail && !dropping) begin
        dropping    <= !s2_tag.unit_last;
        unit_status <= fail_status;
        unit_pos    <= fail_pos;
      end else if (s2_end) begin
        dropping <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready && s2_take && !dropping) begin
      ftl_wr_tdata <= s2_data;
      ftl_wr_tid   <= head.ctx;
      ftl_wr_tuser <= {s2_tag.abandon || fail, s2_tag.blk_end, tuple_out};
      ftl_wr_tlast <= s2_tag.unit_last || fail;
      out_end      <= s2_tag.unit_last;
      out_status   <= fail ? fail_status : STATUS_OK;
      out_pos      <= fail_pos;
    end
  end

  // DONE
  logic [CHUNK_W-1:0] out_chunk;

  always_ff @(posedge clk) begin
    if (out_ready && s2_take && !dropping) out_chunk <= head.chunk;
  end

  // Busy while a beat is offered or a packet is unfinished, so the drain never clears an
  // offered first beat before the FTL takes it
  logic in_packet;
  logic tvalid_next;
  logic in_packet_next;

  assign tvalid_next = out_ready ? (s2_take && !dropping) : ftl_wr_tvalid;
  assign in_packet_next = (ftl_wr_tvalid && ftl_wr_tready) ? !ftl_wr_tlast : in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      egr.done_valid <= 1'b0;
      in_packet      <= 1'b0;
      pi_busy        <= 1'b0;
    end else begin
      egr.done_valid <= !clear_next &&
          ((ftl_wr_tvalid && ftl_wr_tready && out_end) || (s2_end && dropping));
      in_packet <= in_packet_next;
      pi_busy <= tvalid_next || in_packet_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_end && dropping) begin
      egr.done_ctx    <= head.ctx;
      egr.done_chunk  <= head.chunk;
      egr.done_status <= unit_status;
      egr.done_pos    <= unit_pos;
    end else begin
      egr.done_ctx    <= ftl_wr_tid;
      egr.done_chunk  <= out_chunk;
      egr.done_status <= out_status;
      egr.done_pos    <= out_pos;
    end
  end

endmodule
