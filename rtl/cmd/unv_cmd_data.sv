// Data-unit scheduling: write units, read blocks, firmware transfers and chunk release.
module unv_cmd_data
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX  = 1024,
    parameter int unsigned WQ_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Context allocation
    input logic                      alloc_valid,
    input logic          [CTX_W-1:0] alloc_ctx,
    input unv_cmd_data_t             alloc_data,

    // Write commands after FTL issue
    input  logic                                   wq_push,
    input  unv_cmd_wcmd_t                          wq_cmd,
    output logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,

    // Segment requests and their reports
    output logic                        xreq_valid,
    input  logic                        xreq_ready,
    output unv_cmd_xreq_t               xreq_out,
    input  logic                        xdone_valid,
    input  logic          [  CTX_W-1:0] xdone_ctx,
    input  unv_dir_e                    xdone_dir,
    input  logic          [CHUNK_W-1:0] xdone_chunk,
    input  unv_status_t                 xdone_status,

    // Write chunks
    output logic                   chunk_alloc_valid,
    input  logic                   chunk_alloc_ready,
    input  logic     [CHUNK_W-1:0] chunk_alloc_chunk,
    output logic                   chunk_free_valid,
    output unv_dir_e               chunk_free_dir,
    output logic     [CHUNK_W-1:0] chunk_free_chunk,

    // Write units to the FTL stream
    output logic                          egr_valid,
    input  logic                          egr_ready,
    output logic        [      CTX_W-1:0] egr_ctx,
    output logic        [    CHUNK_W-1:0] egr_chunk,
    output logic        [BLK_IN_UNIT_W:0] egr_nblk,
    output logic                          egr_lba4k,
    output logic                          egr_pi_en,
    output unv_picfg_t                    egr_picfg,
    output logic                          egr_abandon,
    input  logic                          egr_done_valid,
    input  logic        [      CTX_W-1:0] egr_done_ctx,
    input  logic        [    CHUNK_W-1:0] egr_done_chunk,
    input  unv_status_t                   egr_done_status,

    // Read blocks from the FTL stream
    input  logic         blk_valid,
    output logic         blk_ready,
    input  unv_cmd_blk_t blk_in,

    // Firmware transfers
    input  logic                     fwxfer_valid,
    output logic                     fwxfer_ready,
    input  logic        [ CTX_W-1:0] fwxfer_ctx,
    input  unv_dir_e                 fwxfer_dir,
    input  logic        [      31:0] fwxfer_offset,
    input  logic        [XLEN_W-1:0] fwxfer_len,
    input  logic        [      31:0] fwxfer_total,
    output logic                     fwxfer_done_valid,
    output logic        [ CTX_W-1:0] fwxfer_done_ctx,
    output unv_status_t              fwxfer_done_status,
    output logic                     fwxfer_busy,

    // Chunk release through the gate
    output logic                      release_valid,
    input  logic                      release_ready,
    output logic        [  CTX_W-1:0] release_ctx,
    output logic        [CHUNK_W-1:0] release_chunk,
    output logic                      release_err,
    output unv_status_t               release_status,

    // Unit generator gave up a failed command
    output logic             term_valid,
    input  logic             term_ready,
    output logic [CTX_W-1:0] term_ctx,

    // Gate queries: does anything of this context remain in the data path
    input  logic [  CTX_W-1:0] query_ctx,
    input  logic               query_exclude,
    input  logic [CHUNK_W-1:0] query_chunk,
    output logic               query_busy,
    output logic               query_rd_all,

    // FTL completion seen by the gate
    input logic             ftl_evt_valid,
    input logic [CTX_W-1:0] ftl_evt_ctx,
    input logic             ftl_evt_err
);

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned WqCountW = $clog2(WQ_DEPTH + 1);
  localparam int unsigned CountW = BLK_IN_UNIT_W + 1;
  localparam logic [XLEN_W-1:0] UnitBytes = XLEN_W'(CHUNK_BYTES);

  // PER-CONTEXT FLAGS
  logic [NUM_CTX-1:0] failed_q;  // an error was seen, drop further data
  logic [NUM_CTX-1:0] ended_q;  // the FTL needs no abandon beat for it
  logic [NUM_CTX-1:0] rd_all_q;  // the read's final block was reported
  logic [NUM_CTX-1:0] rd_seen_q;  // the unit count of the read has been written
  logic [NUM_CTX-1:0] in_pi_q;  // a unit or abandon beat of the context is inside unv_pi
  logic [NUM_CTX-1:0] failed_set;
  logic [NUM_CTX-1:0] ended_set;
  logic [NUM_CTX-1:0] rd_all_set;
  logic [NUM_CTX-1:0] rd_seen_set;
  logic [NUM_CTX-1:0] flag_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed_q  <= '0;
      ended_q   <= '0;
      rd_all_q  <= '0;
      rd_seen_q <= '0;
    end else begin
      failed_q  <= (failed_q & ~flag_clear) | failed_set;
      ended_q   <= (ended_q & ~flag_clear) | ended_set;
      rd_all_q  <= (rd_all_q & ~flag_clear) | rd_all_set;
      rd_seen_q <= (rd_seen_q & ~flag_clear) | rd_seen_set;
    end
  end

  function automatic logic [NUM_CTX-1:0] ctx_bit(input logic enable, input logic [CTX_W-1:0] ctx);
    logic [NUM_CTX-1:0] bits;
    bits = '0;
    if (enable) begin
      bits[CtxAddrW'(ctx)] = 1'b1;
    end
    return bits;
  endfunction

  assign flag_clear = ctx_bit(alloc_valid, alloc_ctx);

  // CONTEXT DATA FIELDS
  logic ctx_read;
  logic [CtxAddrW-1:0] ctx_raddr;
  unv_cmd_data_t ctx_rdata;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(unv_cmd_data_t))
  ) u_ctx_data (
      .clk  (clk),
      .re   (ctx_read),
      .raddr(ctx_raddr),
      .rdata(ctx_rdata),
      .we   (alloc_valid),
      .waddr(CtxAddrW'(alloc_ctx)),
      .wdata(alloc_data)
  );

  // Units of each read already finished, valid once the count has been written
  logic unit_we;
  logic [CtxAddrW-1:0] unit_waddr;
  logic [NLB_W-1:0] unit_wdata;
  logic [NLB_W-1:0] unit_rdata;
  logic blk_pop;
  unv_cmd_blk_t blk_head;
  logic blk_bypass;
  unv_cmd_blk_t blk_next;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(NLB_W)
  ) u_unit_count (
      .clk  (clk),
      .re   (blk_pop),
      .raddr(CtxAddrW'(blk_next.ctx)),
      .rdata(unit_rdata),
      .we   (unit_we),
      .waddr(unit_waddr),
      .wdata(unit_wdata)
  );

  // CHUNK TABLE
  logic [NumChunks-1:0] ch_held;
  logic [NumChunks-1:0] ch_read;  // read direction, else write
  logic [NumChunks-1:0] ch_landed;
  logic [NumChunks-1:0] ch_last;  // read: the packet's last block was reported
  logic [NumChunks-1:0] ch_release;
  logic [NumChunks-1:0] ch_err;
  logic [CTX_W-1:0] ch_ctx[NumChunks];
  logic [CountW-1:0] ch_reported[NumChunks];
  logic [CountW-1:0] ch_sent[NumChunks];
  unv_status_t ch_status[NumChunks];
  logic [BLK_IN_UNIT_W:0] ch_nblk[NumChunks];
  logic [NumChunks-1:0] ch_lba4k;
  logic [NumChunks-1:0] ch_pi_en;
  unv_picfg_t ch_picfg[NumChunks];

  // WRITE COMMAND QUEUE
  unv_cmd_wcmd_t wq_head;
  logic wq_empty;
  logic wq_full_unused;
  logic [WqCountW-1:0] wq_count;
  unv_cmd_wcmd_t wq_entries[WQ_DEPTH];
  logic [WQ_DEPTH-1:0] wq_entry_valid;
  logic gen_load;

  unv_fifo #(
      .WIDTH($bits(unv_cmd_wcmd_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (wq_push),
      .push_data  (wq_cmd),
      .pop        (gen_load),
      .head       (wq_head),
      .empty      (wq_empty),
      .full       (wq_full_unused),
      .count      (wq_count),
      .entries    (wq_entries),
      .entry_valid(wq_entry_valid)
  );

  assign wq_free = WqCountW'(WQ_DEPTH) - wq_count;

  // UNIT GENERATOR
  logic gen_active;
  unv_cmd_wcmd_t gen_cmd;
  logic [NLB_W-1:0] gen_unit;
  logic [31:0] gen_left;  // bytes not yet given a unit
  logic [31:0] gen_reftag;
  logic gen_failed;
  logic gen_last;
  logic gen_grant;
  logic gen_take;  // granted chunk becomes a unit
  logic gen_drop;  // granted chunk of a failed command goes straight back
  logic [CHUNK_W-1:0] gen_chunk;
  logic wpend_valid;
  unv_cmd_xreq_t wpend;
  logic wpend_taken;
  logic order_push;

  assign gen_failed = failed_q[CtxAddrW'(gen_cmd.ctx)];
  assign gen_last   = (gen_left <= 32'(CHUNK_BYTES));
  assign gen_grant  = chunk_alloc_valid && chunk_alloc_ready;
  assign gen_chunk  = chunk_alloc_chunk;
  assign gen_take   = gen_grant && !gen_failed;
  assign gen_drop   = gen_grant && gen_failed;
  assign gen_load   = !gen_active && !wq_empty && !clear;
  assign term_valid = gen_active && gen_failed && !chunk_alloc_valid;
  assign term_ctx   = gen_cmd.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      gen_active <= 1'b0;
      chunk_alloc_valid <= 1'b0;
    end else begin
      if (gen_load) begin
        gen_active <= 1'b1;
      end else if ((gen_take && gen_last) || (term_valid && term_ready)) begin
        gen_active <= 1'b0;
      end

      // Once raised, the request stays up until a chunk is granted
      if (chunk_alloc_valid) begin
        chunk_alloc_valid <= !chunk_alloc_ready;
      end else begin
        chunk_alloc_valid <= gen_active && !gen_failed && !wpend_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      gen_cmd <= wq_head;
      gen_unit <= '0;
      gen_left <= wq_head.data.total_bytes;
      gen_reftag <= wq_head.picfg.reftag;
    end else if (gen_take) begin
      gen_unit   <= gen_unit + NLB_W'(1);
      gen_left   <= gen_left - 32'(CHUNK_BYTES);
      gen_reftag <= gen_reftag + (gen_cmd.data.layout.lba4k ? 32'd1 : 32'd8);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wpend_valid <= 1'b0;
    end else if (gen_take) begin
      wpend_valid <= 1'b1;
    end else if (wpend_taken) begin
      wpend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take) begin
      wpend.ctx <= gen_cmd.ctx;
      wpend.dir <= DIR_H2C;
      wpend.first <= (gen_unit == '0);
      wpend.chunk <= gen_chunk;
      wpend.byte_off <= 32'(gen_unit) << 12;
      wpend.nbytes <= gen_last ? gen_left[XLEN_W-1:0] : UnitBytes;
      wpend.total_bytes <= gen_cmd.data.total_bytes;
      wpend.prp1 <= gen_cmd.data.prp1;
      wpend.prp2 <= gen_cmd.data.prp2;
      wpend.layout <= gen_cmd.data.layout;
    end
  end

  assign order_push = gen_take;

  // EGRESS ORDER
  logic [CHUNK_W-1:0] order_head;
  logic order_empty;
  logic order_full_unused;
  logic [CHUNK_W:0] order_count_unused;
  logic [CHUNK_W-1:0] order_entries_unused[NumChunks];
  logic [NumChunks-1:0] order_valid_unused;
  logic order_pop;

  unv_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(NumChunks)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (order_push),
      .push_data  (gen_chunk),
      .pop        (order_pop),
      .head       (order_head),
      .empty      (order_empty),
      .full       (order_full_unused),
      .count      (order_count_unused),
      .entries    (order_entries_unused),
      .entry_valid(order_valid_unused)
  );

  // Units leave in chunk order once landed; a failed command sends one abandon beat
  logic [CTX_W-1:0] head_ctx;
  logic head_ready;
  logic head_failed;
  logic head_abandon;
  logic head_discard;
  logic head_send;
  logic head_busy;
  logic egr_free;

  assign egr_free = !egr_valid || egr_ready;
  assign head_ctx = ch_ctx[order_head];
  assign head_ready = !order_empty && ch_landed[order_head] && !clear;
  assign head_failed = failed_q[CtxAddrW'(head_ctx)] || ch_err[order_head];
  // One unit of a context at a time inside unv_pi: if unv_pi abandons it, no later unit of
  // that context has been handed over yet, and the FTL never sees data after an abandon.
  assign head_busy = in_pi_q[CtxAddrW'(head_ctx)];
  assign head_abandon = head_ready && head_failed && !ended_q[CtxAddrW'(head_ctx)] && egr_free
      && !head_busy;
  assign head_discard = head_ready && head_failed
      && (ended_q[CtxAddrW'(head_ctx)] || (egr_free && !head_busy));
  assign head_send = head_ready && !head_failed && egr_free && !head_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_pi_q <= '0;
    end else begin
      in_pi_q <= (in_pi_q & ~ctx_bit(egr_done_valid, egr_done_ctx)) |
          ctx_bit(head_send || head_abandon, head_ctx);
    end
  end
  assign order_pop = head_discard || head_send;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      egr_valid <= 1'b0;
    end else if (head_send || head_abandon) begin
      egr_valid <= 1'b1;
    end else if (egr_ready) begin
      egr_valid <= 1'b0;
    end
  end

  // An abandon beat names the firmware chunk, so a done pulse for it frees nothing
  always_ff @(posedge clk) begin
    if (head_send || head_abandon) begin
      egr_ctx <= head_ctx;
      egr_chunk <= head_abandon ? FW_CHUNK : order_head;
      egr_nblk <= ch_nblk[order_head];
      egr_lba4k <= ch_lba4k[order_head];
      egr_pi_en <= ch_pi_en[order_head];
      egr_picfg <= ch_picfg[order_head];
      egr_abandon <= head_abandon;
    end
  end

  // READ BLOCKS
  logic [1:0] blk_entry_valid;
  unv_cmd_blk_t blk_fifo_entries[2];
  logic blk_empty;
  logic blk_full;
  logic [1:0] blk_count_unused;

  unv_fifo #(
      .WIDTH($bits(unv_cmd_blk_t)),
      .DEPTH(2)
  ) u_blk_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (blk_valid && blk_ready && !blk_bypass),
      .push_data  (blk_in),
      .pop        (blk_pop && !blk_bypass),
      .head       (blk_head),
      .empty      (blk_empty),
      .full       (blk_full),
      .count      (blk_count_unused),
      .entries    (blk_fifo_entries),
      .entry_valid(blk_entry_valid)
  );

  assign blk_ready = !blk_full && !clear;

  // Stage Q holds the block while the context tables are read; stage S uses the data.
  // A block enters Q only when S is free next cycle, so the RAM outputs are captured once.
  logic q_valid;
  unv_cmd_blk_t q_blk;
  logic q_fwd;
  logic [NLB_W-1:0] q_fwd_units;
  logic s_valid;
  unv_cmd_blk_t s_blk;
  logic s_fwd;
  logic [NLB_W-1:0] s_fwd_units;
  unv_cmd_data_t s_data;
  logic [NLB_W-1:0] s_units_ram;
  logic s_move;
  logic [NLB_W-1:0] s_units;
  logic [NLB_W-1:0] s_block;
  logic s_final;
  logic s_drain;
  logic s_first_of_chunk;
  logic rpend_valid;
  unv_cmd_xreq_t rpend;
  unv_cmd_xreq_t s_req;
  logic s_offer;
  logic offer_valid;
  unv_cmd_xreq_t offer;
  logic rpend_taken;

  // A block offered to an empty FIFO goes straight to Q when Q can take it
  assign blk_bypass = blk_empty && blk_valid && blk_ready && !q_valid && (!s_valid || s_move);
  assign blk_next = blk_empty ? blk_in : blk_head;
  assign blk_pop = (!blk_empty || blk_bypass) && !q_valid && (!s_valid || s_move) && !clear;

  assign s_units = s_fwd ? s_fwd_units : (rd_seen_q[CtxAddrW'(s_blk.ctx)] ? s_units_ram : '0);
  assign s_block = s_data.layout.lba4k ? s_units : {s_units[NLB_W-4:0], s_blk.idx};
  assign s_final = (s_block == s_data.nlb);
  assign s_drain = failed_q[CtxAddrW'(s_blk.ctx)] || (s_blk.status != STATUS_OK);
  assign s_move = s_valid && !clear && (s_drain || !rpend_valid || rpend_taken);

  // S offers its request to the port while nothing is pending, and parks it only if not taken
  assign s_offer = s_valid && !s_drain && !rpend_valid && !clear;
  assign offer_valid = rpend_valid || s_offer;
  assign offer = rpend_valid ? rpend : s_req;
  assign s_first_of_chunk = !ch_held[s_blk.chunk];

  assign unit_we = s_move && s_blk.last;
  assign unit_waddr = CtxAddrW'(s_blk.ctx);
  assign unit_wdata = s_units + NLB_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      q_valid <= 1'b0;
      s_valid <= 1'b0;
      rpend_valid <= 1'b0;
    end else begin
      q_valid <= blk_pop;
      if (q_valid) begin
        s_valid <= 1'b1;
      end else if (s_move) begin
        s_valid <= 1'b0;
      end
      if (s_move && !s_drain && !(s_offer && rpend_taken)) begin
        rpend_valid <= 1'b1;
      end else if (rpend_taken) begin
        rpend_valid <= 1'b0;
      end
    end
  end

  // A count written by S is forwarded to the block whose read happens in the same cycle
  always_ff @(posedge clk) begin
    if (blk_pop) begin
      q_blk <= blk_next;
      q_fwd <= unit_we && (blk_next.ctx == s_blk.ctx);
      q_fwd_units <= unit_wdata;
    end
    if (q_valid) begin
      s_blk <= q_blk;
      s_fwd <= q_fwd;
      s_fwd_units <= q_fwd_units;
      s_data <= ctx_rdata;
      s_units_ram <= unit_rdata;
    end
  end

  always_comb begin
    s_req.ctx = s_blk.ctx;
    s_req.dir = DIR_C2H;
    s_req.first = (s_block == '0);
    s_req.chunk = s_blk.chunk;
    s_req.byte_off = s_data.layout.lba4k ? (32'(s_block) << 12) : (32'(s_block) << 9);
    s_req.nbytes = s_data.layout.lba4k ? UnitBytes : XLEN_W'(512);
    s_req.total_bytes = s_data.total_bytes;
    s_req.prp1 = s_data.prp1;
    s_req.prp2 = s_data.prp2;
    s_req.layout = s_data.layout;
  end

  always_ff @(posedge clk) begin
    if (s_move && !s_drain) begin
      rpend <= s_req;
    end
  end

  // SEGMENT REQUESTS AND FIRMWARE TRANSFERS
  logic fx_read;
  logic [CTX_W-1:0] fx_ctx;

  unv_cmd_xreq u_xreq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .fwxfer_valid      (fwxfer_valid),
      .fwxfer_ready      (fwxfer_ready),
      .fwxfer_ctx        (fwxfer_ctx),
      .fwxfer_dir        (fwxfer_dir),
      .fwxfer_offset     (fwxfer_offset),
      .fwxfer_len        (fwxfer_len),
      .fwxfer_total      (fwxfer_total),
      .fwxfer_done_valid (fwxfer_done_valid),
      .fwxfer_done_ctx   (fwxfer_done_ctx),
      .fwxfer_done_status(fwxfer_done_status),
      .fwxfer_busy       (fwxfer_busy),
      .xdone_valid       (xdone_valid),
      .xdone_ctx         (xdone_ctx),
      .xdone_chunk       (xdone_chunk),
      .xdone_status      (xdone_status),
      .table_busy        (blk_pop),
      .table_read        (fx_read),
      .table_ctx         (fx_ctx),
      .table_prp1        (ctx_rdata.prp1),
      .table_prp2        (ctx_rdata.prp2),
      .rpend_valid       (offer_valid),
      .rpend             (offer),
      .rpend_taken       (rpend_taken),
      .wpend_valid       (wpend_valid),
      .wpend             (wpend),
      .wpend_taken       (wpend_taken),
      .xreq_valid        (xreq_valid),
      .xreq_ready        (xreq_ready),
      .xreq_out          (xreq_out)
  );

  assign ctx_read  = blk_pop || fx_read;
  assign ctx_raddr = blk_pop ? CtxAddrW'(blk_next.ctx) : CtxAddrW'(fx_ctx);

  // CHUNK TABLE UPDATES
  logic [CountW-1:0] sent_add[NumChunks];

  logic xdone_write;
  logic xdone_read;
  logic xdone_err;
  logic egr_done_use;
  logic egr_done_err;
  logic [CHUNK_W-1:0] release_pick;
  logic release_any;
  logic release_take;

  assign xdone_write = xdone_valid && (xdone_chunk != FW_CHUNK) && (xdone_dir == DIR_H2C);
  assign xdone_read = xdone_valid && (xdone_chunk != FW_CHUNK) && (xdone_dir == DIR_C2H);
  assign xdone_err = xdone_status != STATUS_OK;
  assign egr_done_use = egr_done_valid && (egr_done_chunk != FW_CHUNK);
  assign egr_done_err = egr_done_status != STATUS_OK;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ch_held <= '0;
      ch_release <= '0;
      ch_err <= '0;
      ch_landed <= '0;
      ch_last <= '0;
      ch_read <= '0;
    end else begin
      for (int c = 0; c < NumChunks; c++) begin
        // Write unit taken, or granted to a command that has already failed
        if (gen_grant && gen_chunk == CHUNK_W'(c)) begin
          ch_held[c] <= 1'b1;
          ch_read[c] <= 1'b0;
          ch_landed[c] <= 1'b0;
          ch_last[c] <= 1'b0;
          ch_err[c] <= 1'b0;
          ch_release[c] <= gen_drop;
        end

        // Write unit landed
        if (xdone_write && xdone_chunk == CHUNK_W'(c)) begin
          ch_landed[c] <= 1'b1;
          if (xdone_err && !ch_err[c]) begin
            ch_err[c] <= 1'b1;
          end
        end

        // Write unit sent, or discarded at the head
        if (egr_done_use && egr_done_chunk == CHUNK_W'(c)) begin
          ch_release[c] <= 1'b1;
          if (egr_done_err && !ch_err[c]) begin
            ch_err[c] <= 1'b1;
          end
        end
        if (head_discard && order_head == CHUNK_W'(c)) begin
          ch_release[c] <= 1'b1;
        end

        // Read blocks reported, and their host writes issued
        if (xdone_read && xdone_chunk == CHUNK_W'(c)) begin
          if (xdone_err && !ch_err[c]) begin
            ch_err[c] <= 1'b1;
          end
        end
        if (s_move && s_blk.chunk == CHUNK_W'(c)) begin
          if (s_first_of_chunk) begin
            ch_held[c] <= 1'b1;
            ch_read[c] <= 1'b1;
            ch_err[c] <= (s_blk.status != STATUS_OK);
            ch_last[c] <= s_blk.last;
            ch_release[c] <= 1'b0;
          end else begin
            ch_last[c] <= ch_last[c] || s_blk.last;
            if (s_blk.status != STATUS_OK && !ch_err[c]) begin
              ch_err[c] <= 1'b1;
            end
          end
        end
        // A host write report arriving this cycle already counts toward the release
        if (ch_held[c] && ch_read[c] && ch_last[c] && !ch_release[c]
            && ch_reported[c] == ch_sent[c] + sent_add[c]) begin
          ch_release[c] <= 1'b1;
        end

        // Returned to the buffer
        if (release_take && release_pick == CHUNK_W'(c)) begin
          ch_held[c] <= 1'b0;
          ch_release[c] <= 1'b0;
          ch_err[c] <= 1'b0;
        end
      end
    end
  end

  // Read blocks finished this cycle, by host write report or by being dropped
  always_comb begin
    for (int c = 0; c < NumChunks; c++) begin
      sent_add[c] = CountW'(xdone_read && xdone_chunk == CHUNK_W'(c))
          + CountW'(s_move && s_blk.chunk == CHUNK_W'(c) && s_drain);
    end
  end

  // Data fields of the chunk table need no reset
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChunks; c++) begin

      if (gen_grant && gen_chunk == CHUNK_W'(c)) begin
        ch_ctx[c] <= gen_cmd.ctx;
        ch_nblk[c] <= gen_cmd.data.layout.lba4k ? (BLK_IN_UNIT_W + 1)'(1)
            : (gen_last ? gen_left[12:9] : (BLK_IN_UNIT_W + 1)'(8));
        ch_lba4k[c] <= gen_cmd.data.layout.lba4k;
        ch_pi_en[c] <= gen_cmd.pi_en;
        ch_picfg[c] <= gen_cmd.picfg;
        ch_picfg[c].reftag <= gen_reftag;
        ch_status[c] <= STATUS_OK;
      end
      if (s_move && s_blk.chunk == CHUNK_W'(c)) begin
        if (s_first_of_chunk) begin
          ch_ctx[c] <= s_blk.ctx;
          ch_reported[c] <= CountW'(1);
          ch_sent[c] <= sent_add[c];
          ch_status[c] <= s_blk.status;
        end else begin
          ch_reported[c] <= ch_reported[c] + CountW'(1);
          ch_sent[c] <= ch_sent[c] + sent_add[c];
          if (!ch_err[c]) begin
            ch_status[c] <= s_blk.status;
          end
        end
      end else if (sent_add[c] != '0) begin
        ch_sent[c] <= ch_sent[c] + sent_add[c];
      end

      // First error of the chunk
      if (!ch_err[c]) begin
        if (xdone_valid && xdone_chunk == CHUNK_W'(c) && xdone_err) begin
          ch_status[c] <= xdone_status;
        end else if (egr_done_use && egr_done_chunk == CHUNK_W'(c) && egr_done_err) begin
          ch_status[c] <= egr_done_status;
        end
      end
    end
  end

  // CHUNK RELEASE
  always_comb begin
    release_pick = '0;
    release_any  = 1'b0;
    for (int c = NumChunks - 1; c >= 0; c--) begin
      if (ch_release[c]) begin
        release_pick = CHUNK_W'(c);
        release_any  = 1'b1;
      end
    end
  end

  assign release_valid = release_any && !clear;
  assign release_ctx = ch_ctx[release_pick];
  assign release_chunk = release_pick;
  assign release_err = ch_err[release_pick];
  assign release_status = ch_status[release_pick];
  assign release_take = release_valid && release_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunk_free_valid <= 1'b0;
    end else begin
      chunk_free_valid <= release_take;
    end
  end

  always_ff @(posedge clk) begin
    if (release_take) begin
      chunk_free_chunk <= release_pick;
      chunk_free_dir   <= ch_read[release_pick] ? DIR_C2H : DIR_H2C;
    end
  end

  // FLAG UPDATES
  assign failed_set = ctx_bit(
      xdone_valid && xdone_chunk != FW_CHUNK && xdone_err, xdone_ctx
  ) | ctx_bit(
      egr_done_use && egr_done_err, egr_done_ctx
  ) | ctx_bit(
      s_move && s_blk.status != STATUS_OK, s_blk.ctx
  ) | ctx_bit(
      ftl_evt_valid && ftl_evt_err, ftl_evt_ctx
  );
  assign ended_set = ctx_bit(
      head_abandon, head_ctx
  ) | ctx_bit(
      egr_done_use && egr_done_err, egr_done_ctx
  ) | ctx_bit(
      ftl_evt_valid, ftl_evt_ctx
  );
  assign rd_all_set = ctx_bit(s_move && s_final, s_blk.ctx);
  assign rd_seen_set = ctx_bit(unit_we, s_blk.ctx);

  // GATE QUERY
  always_comb begin
    query_busy = 1'b0;
    for (int c = 0; c < NumChunks; c++) begin
      if (ch_held[c] && ch_ctx[c] == query_ctx && !(query_exclude && query_chunk == CHUNK_W'(c)))
      begin
        query_busy = 1'b1;
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq_entry_valid[i] && wq_entries[i].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (blk_entry_valid[i] && blk_fifo_entries[i].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
    if ((gen_active && gen_cmd.ctx == query_ctx) || (q_valid && q_blk.ctx == query_ctx)
        || (s_valid && s_blk.ctx == query_ctx)) begin
      query_busy = 1'b1;
    end
  end

  assign query_rd_all = rd_all_q[CtxAddrW'(query_ctx)];

endmodule
