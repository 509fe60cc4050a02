// FTL write stream: reads each unit from the buffer, checks or inserts PI, sends one packet.
module unv_pi_egr
  import unv_pkg::*;
#(
    parameter bit PI_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    output logic                              pi_busy,
           unv_egr_if.pi                      egr,
           unv_bufrd_if.src                   egr_rd,
    output logic                              ftl_wr_tvalid,
    input  logic                              ftl_wr_tready,
    output logic            [    HDATA_W-1:0] ftl_wr_tdata,
    output logic            [      CTX_W-1:0] ftl_wr_tid,
    output logic            [FTL_TUSER_W-1:0] ftl_wr_tuser,
    output logic                              ftl_wr_tlast
);

  localparam int unsigned Depth = 8;  // covers the buffer read latency
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned UnitDepth = 4;
  localparam int unsigned UnitPtrW = $clog2(UnitDepth);

  typedef enum logic [1:0] {
    KIND_DATA    = 2'd0,
    KIND_PI      = 2'd1,
    KIND_ABANDON = 2'd2
  } kind_e;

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
    logic [31:0]        reftag;
  } unit_t;

  typedef struct packed {
    kind_e                    kind;
    logic                     pi_half;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     blk_first;
    logic                     blk_end;
    logic                     unit_last;
  } entry_t;

  typedef struct packed {
    logic                     abandon;
    logic [BLK_IN_UNIT_W-1:0] blk;
    logic                     blk_first;
    logic                     blk_end;
    logic                     unit_last;
  } beat_tag_t;

  // UNIT ACCEPT
  logic                   active;
  logic                   unit_abandon;
  logic                   unit_lba4k;
  logic  [   CHUNK_W-1:0] unit_chunk;
  logic  [           1:0] pi_reads;
  logic                   pi_half;
  logic  [WORD_OFF_W-1:0] word;
  logic  [WORD_OFF_W-1:0] last_word;
  logic                   unit_full;
  logic                   unit_push;
  unit_t                  unit_new;
  logic                   pi_fetch;

  // The next unit waits in its own register so the issue runs without a gap between units
  logic                   next_valid;
  logic                   next_abandon;
  logic                   next_lba4k;
  logic  [   CHUNK_W-1:0] next_chunk;
  logic  [           1:0] next_pi_reads;
  logic  [WORD_OFF_W-1:0] next_last_word;
  logic                   finishing;
  logic                   load;

  assign egr.ready = !next_valid && !unit_full && !clear;
  assign unit_push = egr.valid && egr.ready;
  assign pi_fetch  = PI_EN && egr.pi_en && !egr.picfg.pract && !egr.abandon;

  always_comb begin
    unit_new             = '0;
    unit_new.ctx         = egr.ctx;
    unit_new.chunk       = egr.chunk;
    unit_new.pi_en       = PI_EN && egr.pi_en;
    unit_new.insert      = PI_EN && egr.pi_en && egr.picfg.pract;
    unit_new.check_guard = pi_fetch && egr.picfg.prchk[2];
    unit_new.check_app   = pi_fetch && egr.picfg.prchk[1];
    unit_new.check_ref   = pi_fetch && egr.picfg.prchk[0];
    unit_new.type3       = egr.picfg.pit == 2'd3;
    unit_new.apptag      = egr.picfg.apptag;
    unit_new.appmask     = egr.picfg.appmask;
    unit_new.reftag      = egr.picfg.reftag;
  end

  // READ ISSUE
  logic            credit;
  logic            issue;
  logic            tag_push;
  entry_t          tag_new;
  logic   [PtrW:0] tag_count;

  assign credit = tag_count < (PtrW + 1)'(Depth);
  assign egr_rd.req_valid = active && !unit_abandon && credit && !clear;
  assign egr_rd.req_pi = pi_reads != 2'd0;
  assign egr_rd.req_addr = (pi_reads != 2'd0) ?
      BUF_WADDR_W'({unit_chunk, pi_half}) : {unit_chunk, word};
  assign issue = egr_rd.req_valid && egr_rd.req_ready;
  assign tag_push = issue || (active && unit_abandon && credit && !clear);

  always_comb begin
    tag_new           = '0;
    tag_new.pi_half   = pi_half;
    tag_new.blk       = unit_lba4k ? '0 : word[WORD_OFF_W-1-:BLK_IN_UNIT_W];
    tag_new.blk_first = unit_lba4k ? (word == '0) : (word[3:0] == 4'd0);
    tag_new.blk_end   = unit_lba4k ? (word == '1) : (word[3:0] == 4'd15);
    tag_new.unit_last = word == last_word;
    if (unit_abandon) begin
      tag_new.kind      = KIND_ABANDON;
      tag_new.unit_last = 1'b1;
      tag_new.blk_end   = 1'b0;
    end else if (pi_reads != 2'd0) begin
      tag_new.kind = KIND_PI;
    end else begin
      tag_new.kind = KIND_DATA;
    end
  end

  assign finishing = tag_push && (tag_new.kind != KIND_PI) && tag_new.unit_last;
  assign load = next_valid && (!active || finishing);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active     <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      if (load) active <= 1'b1;
      else if (finishing) active <= 1'b0;
      if (unit_push) next_valid <= 1'b1;
      else if (load) next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_push) begin
      next_abandon   <= egr.abandon;
      next_lba4k     <= egr.lba4k;
      next_chunk     <= egr.chunk;
      next_pi_reads  <= !pi_fetch ? 2'd0 : (egr.lba4k || (egr.nblk <= 4'd4)) ? 2'd1 : 2'd2;
      next_last_word <= egr.lba4k ? '1 : WORD_OFF_W'({egr.nblk, 4'b0000} - 8'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      unit_abandon <= next_abandon;
      unit_lba4k   <= next_lba4k;
      unit_chunk   <= next_chunk;
      pi_reads     <= next_pi_reads;
      pi_half      <= 1'b0;
      word         <= '0;
      last_word    <= next_last_word;
    end else if (issue) begin
      if (pi_reads != 2'd0) begin
        pi_reads <= pi_reads - 2'd1;
        pi_half  <= 1'b1;
      end else begin
        word <= word + WORD_OFF_W'(1);
      end
    end
  end

  // UNIT QUEUE
  unit_t                unit_mem   [UnitDepth];
  logic  [  UnitPtrW:0] unit_count;
  logic  [UnitPtrW-1:0] unit_wr;
  logic  [UnitPtrW-1:0] unit_rd;
  logic                 unit_pop;
  unit_t                head;

  assign unit_full = unit_count == (UnitPtrW + 1)'(UnitDepth);
  assign head = unit_mem[unit_rd];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      unit_count <= '0;
      unit_wr    <= '0;
      unit_rd    <= '0;
    end else begin
      unit_count <= unit_count + (UnitPtrW + 1)'(unit_push) - (UnitPtrW + 1)'(unit_pop);
      if (unit_push) unit_wr <= unit_wr + UnitPtrW'(1);
      if (unit_pop) unit_rd <= unit_rd + UnitPtrW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (unit_push) unit_mem[unit_wr] <= unit_new;
  end

  // TAG AND DATA QUEUES
  entry_t               tag_mem    [Depth];
  logic   [HDATA_W-1:0] data_mem   [Depth];
  logic   [   PtrW-1:0] tag_wr;
  logic   [   PtrW-1:0] tag_rd;
  logic   [   PtrW-1:0] data_wr;
  logic   [   PtrW-1:0] data_rd;
  logic   [     PtrW:0] data_count;
  logic                 pop;
  logic                 data_pop;
  entry_t               tag_head;
  logic                 head_ready;

  assign tag_head = tag_mem[tag_rd];
  assign data_pop = pop && (tag_head.kind != KIND_ABANDON);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_count  <= '0;
      tag_wr     <= '0;
      tag_rd     <= '0;
      data_count <= '0;
      data_wr    <= '0;
      data_rd    <= '0;
    end else begin
      tag_count  <= tag_count + (PtrW + 1)'(tag_push) - (PtrW + 1)'(pop);
      data_count <= data_count + (PtrW + 1)'(egr_rd.rsp_valid) - (PtrW + 1)'(data_pop);
      if (tag_push) tag_wr <= tag_wr + PtrW'(1);
      if (pop) tag_rd <= tag_rd + PtrW'(1);
      if (egr_rd.rsp_valid) data_wr <= data_wr + PtrW'(1);
      if (data_pop) data_rd <= data_rd + PtrW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) tag_mem[tag_wr] <= tag_new;
    if (egr_rd.rsp_valid) data_mem[data_wr] <= egr_rd.rsp_data;
  end

  // STAGE 1: POP
  logic                    s1_valid;
  logic                    s1_ready;
  beat_tag_t               s1_tag;
  logic      [HDATA_W-1:0] s1_data;
  logic      [   PI_W-1:0] s1_tuple;
  logic      [HDATA_W-1:0] pi_word    [2];
  logic      [   PI_W-1:0] slot_tuple;

  assign head_ready = (tag_count != '0) && ((tag_head.kind == KIND_ABANDON) || (data_count != '0));
  assign pop = head_ready && ((tag_head.kind == KIND_PI) || s1_ready);
  assign slot_tuple = pi_word[tag_head.blk[2]][tag_head.blk[1:0]*PI_W+:PI_W];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else if (s1_ready) begin
      s1_valid <= pop && (tag_head.kind != KIND_PI);
    end
  end

  always_ff @(posedge clk) begin
    if (pop && (tag_head.kind == KIND_PI)) begin
      pi_word[tag_head.pi_half] <= data_mem[data_rd];
    end
    if (s1_ready) begin
      s1_tag <= '{
          abandon: tag_head.kind == KIND_ABANDON,
          blk: tag_head.blk,
          blk_first: tag_head.blk_first,
          blk_end: tag_head.blk_end,
          unit_last: tag_head.unit_last
      };
      s1_data <= (tag_head.kind == KIND_ABANDON) ? '0 : data_mem[data_rd];
      s1_tuple <= slot_tuple;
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
  logic                   out_ready;
  logic                   dropping;
  logic                   s2_abandon;
  logic        [    15:0] block_crc;
  logic        [    15:0] guard_seen;
  logic        [    15:0] app_seen;
  logic        [    31:0] ref_seen;
  logic        [    31:0] ref_expected;
  logic                   guard_bad;
  logic                   app_bad;
  logic                   ref_bad;
  logic                   app_escape;
  logic                   fail;
  unv_status_t            fail_status;
  unv_status_t            unit_status;
  logic        [PI_W-1:0] tuple_out;
  logic                   s2_take;
  logic                   s2_end;

  assign s2_abandon = s2_tag.abandon;
  assign block_crc = s2_tag.blk_first ? s2_beat_crc : (running_shifted ^ s2_beat_crc);

  // The PI store keeps host byte order (byte 0 in the low lane) with big-endian fields,
  // and TUSER carries the fields as numbers
  assign guard_seen = {s2_tuple[7:0], s2_tuple[15:8]};
  assign app_seen = {s2_tuple[23:16], s2_tuple[31:24]};
  assign ref_seen = {s2_tuple[39:32], s2_tuple[47:40], s2_tuple[55:48], s2_tuple[63:56]};
  assign ref_expected = head.type3 ? head.reftag : head.reftag + 32'(s2_tag.blk);

  // Type 1 and 2 skip a block whose application tag is all ones; type 3 also needs the
  // reference tag all ones.
  assign app_escape = (app_seen == 16'hFFFF) && (!head.type3 || (ref_seen == 32'hFFFF_FFFF));
  assign guard_bad = head.check_guard && (guard_seen != block_crc);
  assign app_bad = head.check_app && ((app_seen & head.appmask) != (head.apptag & head.appmask));
  assign ref_bad = head.check_ref && (ref_seen != ref_expected);
  assign fail       = s2_valid && !s2_abandon && s2_tag.blk_end && !app_escape &&
      (guard_bad || app_bad || ref_bad);

  always_comb begin
    fail_status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
    if (!guard_bad && app_bad) fail_status = mk_status(SCT_MEDIA, SC_APPTAG_CHECK);
    if (!guard_bad && !app_bad) fail_status = mk_status(SCT_MEDIA, SC_REFTAG_CHECK);
  end

  always_comb begin
    tuple_out = '0;
    if (s2_tag.blk_end && head.insert) begin
      tuple_out = {block_crc, head.apptag, ref_expected};
    end else if (s2_tag.blk_end && head.pi_en) begin
      tuple_out = {guard_seen, app_seen, ref_seen};
    end
  end

  assign out_ready = !ftl_wr_tvalid || ftl_wr_tready;
  assign s2_ready  = !s2_valid || out_ready;
  assign s2_take   = s2_valid && out_ready;
  assign s2_end    = s2_take && s2_tag.unit_last;
  assign unit_pop  = s2_end;

  always_ff @(posedge clk) begin
    if (s2_take) running <= block_crc;
  end

  // OUTPUT BEAT
  logic        out_end;
  unv_status_t out_status;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ftl_wr_tvalid <= 1'b0;
      dropping      <= 1'b0;
      unit_status   <= STATUS_OK;
    end else begin
      if (out_ready) ftl_wr_tvalid <= s2_take && !dropping;
      if (s2_take && fail && !dropping) begin
        dropping    <= !s2_tag.unit_last;
        unit_status <= fail_status;
      end else if (s2_end) begin
        dropping <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready && s2_take && !dropping) begin
      ftl_wr_tdata <= s2_data;
      ftl_wr_tid   <= head.ctx;
      ftl_wr_tuser <= {s2_abandon || fail, s2_tag.blk_end, tuple_out};
      ftl_wr_tlast <= s2_tag.unit_last || fail;
      out_end      <= s2_tag.unit_last;
      out_status   <= fail ? fail_status : STATUS_OK;
    end
  end

  // DONE
  logic [CHUNK_W-1:0] out_chunk;

  always_ff @(posedge clk) begin
    if (out_ready && s2_take && !dropping) out_chunk <= head.chunk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      egr.done_valid <= 1'b0;
      pi_busy        <= 1'b0;
    end else begin
      egr.done_valid <= (ftl_wr_tvalid && ftl_wr_tready && out_end) || (s2_end && dropping);
      if (ftl_wr_tvalid && ftl_wr_tready) pi_busy <= !ftl_wr_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_end && dropping) begin
      egr.done_ctx    <= head.ctx;
      egr.done_chunk  <= head.chunk;
      egr.done_status <= unit_status;
    end else begin
      egr.done_ctx    <= ftl_wr_tid;
      egr.done_chunk  <= out_chunk;
      egr.done_status <= out_status;
    end
  end

endmodule
