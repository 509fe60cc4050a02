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
    input logic clear_next,

    // Context allocation
    input logic                        alloc_valid,
    input logic          [  CTX_W-1:0] alloc_ctx,
    input unv_cmd_data_t               alloc_data,
    input logic          [NUM_CTX-1:0] alloc_bits,   // one-hot allocated context

    // Write commands after FTL issue
    input  logic                                   wq_push,
    input  unv_cmd_wcmd_t                          wq_cmd,
    output logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,
    input  logic          [             CHUNK_W:0] wr_quota,

    // Segment requests and their reports
    output logic                      xreq_valid,
    input  logic                      xreq_ready,
    output unv_xreq_t                 xreq_out,
    input  logic                      xdone_valid,
    input  logic        [  CTX_W-1:0] xdone_ctx,
    input  unv_dir_e                  xdone_dir,
    input  logic        [CHUNK_W-1:0] xdone_chunk,
    input  unv_status_t               xdone_status,
    input  logic                      issued_valid,
    input  logic        [CHUNK_W-1:0] issued_chunk,
    input  logic                      issued_drained,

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
    output logic        [      NLB_W-1:0] egr_first_blk,
    output logic                          egr_abandon,
    input  logic                          egr_done_valid,
    input  logic        [      CTX_W-1:0] egr_done_ctx,
    input  logic        [    CHUNK_W-1:0] egr_done_chunk,
    input  unv_status_t                   egr_done_status,
    input  logic        [      NLB_W-1:0] egr_done_pos,

    // Read packets and blocks from the FTL stream
    input  logic                       open_valid,
    input  logic         [  CTX_W-1:0] open_ctx,
    input  logic         [CHUNK_W-1:0] open_chunk,
    input  logic                       blk_valid,
    output logic                       blk_ready,
    input  unv_cmd_blk_t               blk_in,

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

    // Chunk release through the gate, or a read unit's writes issued
    output logic                      release_valid,
    input  logic                      release_ready,
    output logic        [  CTX_W-1:0] release_ctx,
    output logic        [CHUNK_W-1:0] release_chunk,
    output logic                      release_issue,
    output logic                      release_err,
    output unv_status_t               release_status,
    output logic        [  NLB_W-1:0] release_pos,

    // Unit generator gave up a failed command
    output logic             term_valid,
    input  logic             term_ready,
    output logic [CTX_W-1:0] term_ctx,

    // Gate queries: does anything of this context remain in the data path
    input  logic [  CTX_W-1:0] query_ctx,
    input  logic               query_exclude,
    input  logic [CHUNK_W-1:0] query_chunk,
    output logic               query_busy,
    output logic               query_pending,

    // FTL completion seen by the gate
    input logic             ftl_evt_valid,
    input logic [CTX_W-1:0] ftl_evt_ctx,
    input logic             ftl_evt_err
);

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // PER-CONTEXT FLAGS
  logic [NUM_CTX-1:0] failed_q;  // an error was seen, drop further data
  logic [NUM_CTX-1:0] ended_q;  // the FTL needs no abandon beat for it
  logic [NUM_CTX-1:0] in_pi_q;  // a unit or abandon beat of the context is inside unv_pi
  logic [NUM_CTX-1:0] failed_set;
  logic [NUM_CTX-1:0] ended_set;
  logic [NUM_CTX-1:0] flag_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed_q <= '0;
      ended_q  <= '0;
    end else begin
      failed_q <= (failed_q & ~flag_clear) | failed_set;
      ended_q  <= (ended_q & ~flag_clear) | ended_set;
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

  assign flag_clear = alloc_bits;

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

  // CHUNK TABLE
  logic [NumChunks-1:0] ch_held;
  logic [NumChunks-1:0] ch_read;  // read direction, else write
  logic [NumChunks-1:0] ch_landed;
  logic [NumChunks-1:0] ch_last;  // read: the packet's last block was reported
  logic [NumChunks-1:0] ch_request;  // read: a segment request was made or is coming
  logic [NumChunks-1:0] ch_read_done;  // read: every buffer read of its request made
  logic [NumChunks-1:0] ch_issued;  // read: every host write address issued
  logic [NumChunks-1:0] ch_issue_event;  // read: the gate has not seen the issue yet
  logic [NumChunks-1:0] ch_release;
  logic [NumChunks-1:0] ch_err;
  logic [CTX_W-1:0] ch_ctx[NumChunks];
  unv_status_t ch_status[NumChunks];
  logic [NLB_W-1:0] ch_pos[NumChunks];  // failing block of the first error, 0 for the SLBA
  logic [NLB_W-1:0] ch_first_blk[NumChunks];
  logic [BLK_IN_UNIT_W:0] ch_nblk[NumChunks];
  logic [NumChunks-1:0] ch_lba4k;
  logic [NumChunks-1:0] ch_pi_en;
  unv_picfg_t ch_picfg[NumChunks];

  // WRITE UNITS
  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotW = $clog2(NumSlots);

  logic gen_grant;
  logic gen_drop;
  logic [CHUNK_W-1:0] gen_chunk;
  unv_cmd_unit_t gen_unit;
  logic [NumSlots-1:0][CTX_W-1:0] gen_ctx;
  logic [NumSlots-1:0] gen_failed;
  logic wpend_valid;
  unv_xreq_t wpend;
  logic wpend_taken;
  logic order_push;
  logic [SlotW-1:0] order_slot;
  logic order_first;
  logic wunit_busy;
  logic head_leave;
  logic [CTX_W-1:0] head_ctx;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      gen_failed[s] = failed_q[CtxAddrW'(gen_ctx[s])];
    end
  end

  unv_cmd_wunit #(
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_SLOTS(NumSlots)
  ) u_wunit (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .clear_next       (clear_next),
      .wq_push          (wq_push),
      .wq_cmd           (wq_cmd),
      .wq_free          (wq_free),
      .wr_quota         (wr_quota),
      .look_ctx         (gen_ctx),
      .look_failed      (gen_failed),
      .chunk_alloc_valid(chunk_alloc_valid),
      .chunk_alloc_ready(chunk_alloc_ready),
      .chunk_alloc_chunk(chunk_alloc_chunk),
      .grant            (gen_grant),
      .grant_drop       (gen_drop),
      .grant_chunk      (gen_chunk),
      .grant_unit       (gen_unit),
      .order_push       (order_push),
      .order_slot       (order_slot),
      .order_first      (order_first),
      .leave_valid      (head_leave),
      .leave_ctx        (head_ctx),
      .req_valid        (wpend_valid),
      .req              (wpend),
      .req_taken        (wpend_taken),
      .term_valid       (term_valid),
      .term_ready       (term_ready),
      .term_ctx         (term_ctx),
      .query_ctx        (query_ctx),
      .query_busy       (wunit_busy)
  );

  // EGRESS ORDER
  logic pick_valid;
  logic [NumChunks-1:0] pick_hot;
  logic [CHUNK_W-1:0] pick_chunk;
  logic pick_take;
  logic egr_done_use;
  logic head_discard;
  logic [CHUNK_W-1:0] head_chunk;

  unv_cmd_order #(
      .NUM_SLOTS(NumSlots)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (order_push),
      .push_chunk(gen_chunk),
      .push_slot (order_slot),
      .push_first(order_first),
      .landed    (ch_landed),
      .sent_done (egr_done_use),
      .sent_chunk(egr_done_chunk),
      .drop_done (head_discard),
      .drop_chunk(head_chunk),
      .pick_valid(pick_valid),
      .pick_hot  (pick_hot),
      .pick_chunk(pick_chunk),
      .pick_take (pick_take)
  );

  // The oldest landed unit whose command has no unit ahead of it in flight goes next, and a
  // failed command sends one abandon beat
  logic head_valid;
  logic head_failed;
  logic head_abandon;
  logic head_send;
  logic head_busy;
  logic egr_free;
  logic [CTX_W-1:0] pick_ctx;

  // The head chunk and its context wait in flops, so the flag lookups start from a register.
  // A unit then leaves at most every third cycle, well below the length of its packet.
  assign pick_take = pick_valid && !head_valid;

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NumChunks; c++) begin
      if (pick_hot[c]) begin
        pick_ctx = pick_ctx | ch_ctx[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid <= 1'b0;
    end else if (pick_take) begin
      head_valid <= 1'b1;
    end else if (head_leave) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      head_chunk <= pick_chunk;
      head_ctx   <= pick_ctx;
    end
  end

  assign egr_free = !egr_valid || egr_ready;
  assign head_failed = failed_q[CtxAddrW'(head_ctx)] || ch_err[head_chunk];
  // One unit of a context at a time inside unv_pi: if unv_pi abandons it, no later unit of
  // that context has been handed over yet, and the FTL never sees data after an abandon.
  assign head_busy = in_pi_q[CtxAddrW'(head_ctx)];
  assign head_abandon = head_valid && head_failed && !ended_q[CtxAddrW'(head_ctx)]
      && egr_free && !head_busy;
  assign head_discard = head_valid && head_failed
      && (ended_q[CtxAddrW'(head_ctx)] || (egr_free && !head_busy));
  assign head_send = head_valid && !head_failed && egr_free && !head_busy;
  assign head_leave = head_discard || head_send;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_pi_q <= '0;
    end else begin
      in_pi_q <= (in_pi_q & ~ctx_bit(egr_done_valid, egr_done_ctx)) |
          ctx_bit(head_send || head_abandon, head_ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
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
      egr_chunk <= head_abandon ? FW_CHUNK : head_chunk;
      egr_nblk <= ch_nblk[head_chunk];
      egr_lba4k <= ch_lba4k[head_chunk];
      egr_pi_en <= ch_pi_en[head_chunk];
      egr_picfg <= ch_picfg[head_chunk];
      egr_first_blk <= ch_first_blk[head_chunk];
      egr_abandon <= head_abandon;
    end
  end

  // READ UNITS
  logic fx_read;
  logic [CTX_W-1:0] fx_ctx;
  logic unit_read;
  logic [CTX_W-1:0] unit_read_ctx;
  logic [CTX_W-1:0] look_ctx;
  logic unit_valid;
  logic [CHUNK_W-1:0] unit_chunk;
  logic unit_request;
  logic rpend_valid;
  unv_xreq_t rpend;
  logic rpend_taken;
  logic runit_busy;

  unv_cmd_runit #(
      .NUM_CTX(NUM_CTX)
  ) u_runit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .alloc_bits  (alloc_bits),
      .open_valid  (open_valid),
      .open_ctx    (open_ctx),
      .open_chunk  (open_chunk),
      .table_busy  (fx_read),
      .table_read  (unit_read),
      .table_ctx   (unit_read_ctx),
      .table_data  (ctx_rdata),
      .look_ctx    (look_ctx),
      .look_failed (failed_q[CtxAddrW'(look_ctx)]),
      .unit_valid  (unit_valid),
      .unit_chunk  (unit_chunk),
      .unit_request(unit_request),
      .req_valid   (rpend_valid),
      .req         (rpend),
      .req_taken   (rpend_taken),
      .query_ctx   (query_ctx),
      .query_busy  (runit_busy)
  );

  // Block reports only update the chunk table, so they are taken whenever not clearing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_ready <= 1'b0;
    end else begin
      blk_ready <= !clear_next;
    end
  end

  // SEGMENT REQUESTS AND FIRMWARE TRANSFERS
  unv_cmd_xreq u_xreq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .clear_next        (clear_next),
      .alloc_valid       (alloc_valid),
      .alloc_ctx         (alloc_ctx),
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
      .table_read        (fx_read),
      .table_ctx         (fx_ctx),
      .table_prp1        (ctx_rdata.prp1),
      .table_prp2        (ctx_rdata.prp2),
      .table_sgl         (ctx_rdata.layout.sgl),
      .rpend_valid       (rpend_valid),
      .rpend             (rpend),
      .rpend_taken       (rpend_taken),
      .wpend_valid       (wpend_valid),
      .wpend             (wpend),
      .wpend_taken       (wpend_taken),
      .xreq_valid        (xreq_valid),
      .xreq_ready        (xreq_ready),
      .xreq_out          (xreq_out)
  );

  // A firmware transfer takes the table first, so the address select comes from its state
  // register and not from the read unit stage's flow control
  assign ctx_read  = unit_read || fx_read;
  assign ctx_raddr = fx_read ? CtxAddrW'(fx_ctx) : CtxAddrW'(unit_read_ctx);

  // CHUNK TABLE UPDATES
  logic xdone_write;
  logic xdone_read;
  logic xdone_err;
  logic issued_use;
  logic egr_done_err;
  logic blk_err;
  logic [CHUNK_W-1:0] release_pick;
  logic release_any;
  logic release_take;
  logic issue_take;
  logic issue_direct;
  logic last_use;
  logic direct_valid;
  logic [CHUNK_W-1:0] direct_chunk;

  assign xdone_write = xdone_valid && (xdone_chunk != FW_CHUNK) && (xdone_dir == DIR_H2C);
  assign xdone_read = xdone_valid && (xdone_chunk != FW_CHUNK) && (xdone_dir == DIR_C2H);
  assign xdone_err = xdone_status != STATUS_OK;
  assign issued_use = issued_valid && (issued_chunk != FW_CHUNK) && !issued_drained;
  assign last_use = blk_valid && blk_in.last;
  assign egr_done_use = egr_done_valid && (egr_done_chunk != FW_CHUNK);
  assign egr_done_err = egr_done_status != STATUS_OK;
  assign blk_err = blk_in.status != STATUS_OK;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ch_held <= '0;
      ch_release <= '0;
      ch_err <= '0;
      ch_landed <= '0;
      ch_last <= '0;
      ch_read <= '0;
      ch_request <= '0;
      ch_read_done <= '0;
      ch_issued <= '0;
      ch_issue_event <= '0;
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
        if (head_discard && head_chunk == CHUNK_W'(c)) begin
          ch_release[c] <= 1'b1;
        end

        // Read packet opened: a request is assumed until the unit says otherwise
        if (open_valid && open_chunk == CHUNK_W'(c)) begin
          ch_held[c] <= 1'b1;
          ch_read[c] <= 1'b1;
          ch_last[c] <= 1'b0;
          ch_err[c] <= 1'b0;
          ch_release[c] <= 1'b0;
          ch_request[c] <= 1'b1;
          ch_read_done[c] <= 1'b0;
          ch_issued[c] <= 1'b0;
          ch_issue_event[c] <= 1'b0;
        end
        if (unit_valid && unit_chunk == CHUNK_W'(c) && !unit_request) begin
          ch_request[c] <= 1'b0;
        end

        // Read blocks checked, host writes issued, buffer reads made
        if (blk_valid && blk_in.chunk == CHUNK_W'(c)) begin
          if (blk_in.last) begin
            ch_last[c] <= 1'b1;
            ch_issue_event[c] <= 1'b1;
          end
          if (blk_err) begin
            ch_err[c] <= 1'b1;
          end
        end
        if (issued_use && issued_chunk == CHUNK_W'(c)) begin
          ch_issued[c] <= 1'b1;
          ch_issue_event[c] <= 1'b1;
        end
        if (xdone_read && xdone_chunk == CHUNK_W'(c)) begin
          ch_read_done[c] <= 1'b1;
          if (xdone_err) begin
            ch_err[c] <= 1'b1;
          end
        end

        // A read chunk goes back once its packet has landed and its buffer reads are made
        if (ch_held[c] && ch_read[c] && ch_last[c] && !ch_release[c]
            && (ch_read_done[c] || !ch_request[c])) begin
          ch_release[c] <= 1'b1;
        end

        if (issue_take && release_pick == CHUNK_W'(c)) begin
          ch_issue_event[c] <= 1'b0;
        end

        // Returned to the buffer
        if (release_take && !release_issue && release_pick == CHUNK_W'(c)) begin
          ch_held[c] <= 1'b0;
          ch_release[c] <= 1'b0;
          ch_err[c] <= 1'b0;
          ch_issue_event[c] <= 1'b0;
        end
      end
    end
  end

  // Data fields of the chunk table need no reset
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChunks; c++) begin

      if (gen_grant && gen_chunk == CHUNK_W'(c)) begin
        ch_ctx[c] <= gen_unit.ctx;
        ch_nblk[c] <= gen_unit.nblk;
        ch_lba4k[c] <= gen_unit.lba4k;
        ch_pi_en[c] <= gen_unit.pi_en;
        ch_picfg[c] <= gen_unit.picfg;
        ch_first_blk[c] <= gen_unit.first_blk;
        ch_status[c] <= STATUS_OK;
        ch_pos[c] <= '0;
      end
      if (open_valid && open_chunk == CHUNK_W'(c)) begin
        ch_ctx[c] <= open_ctx;
        ch_status[c] <= STATUS_OK;
        ch_pos[c] <= '0;
      end

      // First error of the chunk
      if (!ch_err[c]) begin
        if (xdone_valid && xdone_chunk == CHUNK_W'(c) && xdone_err) begin
          ch_status[c] <= xdone_status;
        end else if (egr_done_use && egr_done_chunk == CHUNK_W'(c) && egr_done_err) begin
          ch_status[c] <= egr_done_status;
          ch_pos[c] <= egr_done_pos;
        end else if (blk_valid && blk_in.chunk == CHUNK_W'(c) && blk_err) begin
          ch_status[c] <= blk_in.status;
          ch_pos[c] <= blk_in.pos;
        end
      end
    end
  end

  // CHUNK RELEASE AND ISSUE EVENTS
  // A read chunk's issue report and its packet's last block report each ask the gate to look
  // at its read again. A chunk with both a release and such an event goes as a release,
  // which the gate also evaluates. An event that finds none waiting goes to the gate in the
  // cycle it arrives, the issue report first.
  logic [NumChunks-1:0] ch_event;

  assign ch_event = ch_release | ch_issue_event;

  always_comb begin
    release_pick = '0;
    release_any  = 1'b0;
    for (int c = NumChunks - 1; c >= 0; c--) begin
      if (ch_event[c]) begin
        release_pick = CHUNK_W'(c);
        release_any  = 1'b1;
      end
    end
    if (!release_any) begin
      release_pick = direct_chunk;
    end
  end

  assign direct_valid = issued_use || last_use;
  assign direct_chunk = issued_use ? issued_chunk : blk_in.chunk;
  assign issue_direct = !release_any && direct_valid;
  assign release_valid = release_any || direct_valid;
  assign release_ctx = ch_ctx[release_pick];
  assign release_chunk = release_pick;
  assign release_issue = issue_direct || !ch_release[release_pick];
  assign release_err = ch_err[release_pick];
  assign release_status = ch_status[release_pick];
  assign release_pos = ch_pos[release_pick];
  assign release_take = release_valid && release_ready;
  assign issue_take = release_take && release_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      chunk_free_valid <= 1'b0;
    end else begin
      chunk_free_valid <= release_take && !release_issue;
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
      blk_valid && blk_err, blk_in.ctx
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

  // GATE QUERY
  // Busy: anything of the context left in the data path. Pending: a read unit whose host
  // writes are not all issued, whose blocks are not all checked, or that has failed. Reports
  // of the cycle count at once.
  always_comb begin
    query_busy = runit_busy;
    query_pending = runit_busy;
    for (int c = 0; c < NumChunks; c++) begin
      if (ch_held[c] && ch_ctx[c] == query_ctx && !(query_exclude && query_chunk == CHUNK_W'(c)))
      begin
        query_busy = 1'b1;
        if (!ch_issued[c] && !(issued_use && issued_chunk == CHUNK_W'(c))) begin
          query_pending = 1'b1;
        end
        if (ch_read[c] && !ch_last[c] && !(last_use && blk_in.chunk == CHUNK_W'(c))) begin
          query_pending = 1'b1;
        end
        if (ch_err[c] || (blk_valid && blk_err && blk_in.chunk == CHUNK_W'(c))) begin
          query_pending = 1'b1;
        end
      end
    end
    if (wunit_busy) begin
      query_busy = 1'b1;
    end
  end

endmodule
