// Arbiter, fetch, command and completion units between host memory, the FTL and firmware.
module unv_cmd_once_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8,
    parameter bit DIRECT_SQE = 1'b0,  // a model of the arbiter and fetch hands on the SQEs
    parameter bit PROMPT = 1'b0,  // host memory, FTL, firmware and the host answer at once
    parameter bit PAYLOAD = 1'b1,  // SQE dwords the property does not read are free
    parameter int unsigned COVERS = 3  // covers the depth reaches: firmware, FTL, two CQEs
) (
    input logic clk,
    input logic rst_n,
    input logic [NQ-1:0] host_push,  // the host writes one SQE and rings the tail
    input logic [NQ-1:0][1:0] host_kind,  // opcode and namespace of that SQE
    input logic [NQ-1:0] host_pop,  // the host consumes one CQE and rings the head
    input logic [2:0] burst_in,
    input logic sq_base_ready_in,
    input logic cq_base_ready_in,
    input logic rd_ready_in,
    input logic rsp_valid_in,
    input logic [1:0] rsp_tag_in,
    input logic [191:0] rsp_data_in,
    input logic ftl_cmd_ready_in,
    input logic ftl_cpl_in,
    input logic [2:0] ftl_tag_in,
    input logic [STATUS_W-1:0] ftl_status_in,
    input logic mbox_ready_in,
    input logic fw_cpl_in,
    input logic [2:0] fw_ctx_in,
    input logic [STATUS_W-1:0] fw_status_in,
    input logic cqe_ready_in,
    input logic irq_ready_in,
    input logic direct_go_in,  // with DIRECT_SQE: hand on the next SQE of direct_sq_in
    input logic [1:0] direct_sq_in
);

  localparam int unsigned Tags = 4;
  localparam int unsigned CtxW = $clog2(NUM_CTX);
  localparam int unsigned Keys = 32;  // CID {SQ, slot}, SQs of up to four entries

  unv_ctrl_if ctrl ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_grant_if grant ();
  unv_qbase_if sq_base ();
  unv_qbase_if cq_base ();
  unv_rd_if #(.TAG_W(FTAG_W)) rd ();
  unv_sqe_if sqe ();
  unv_event_if evt ();
  unv_mbox_if mbox ();
  unv_fwcpl_if fwcpl ();
  unv_fwxfer_if fwxfer ();
  unv_xreq_if xreq ();
  unv_xdone_if xdone ();
  unv_chunk_if chunk ();
  unv_egr_if egr ();
  unv_ing_if ing ();
  unv_cplreq_if cplreq ();
  unv_errlog_if errlog ();
  unv_hwr_if cqe_wr ();
  unv_irqev_if irqev ();

  logic                 ftl_cmd_valid;
  logic [    CTX_W-1:0] ftl_cmd_tag;
  logic [   NSID_W-1:0] ftl_cmd_nsid;
  logic [    LBA_W-1:0] ftl_cmd_slba;
  logic [    NLB_W-1:0] ftl_cmd_nlb;
  logic [FTL_OPC_W-1:0] ftl_cmd_opc;
  logic                 ftl_cmd_fua;
  logic                 ftl_cmd_pi;
  logic                 ftl_cpl_valid;
  logic                 ftl_cpl_ready;
  logic                 ftl_cmd_ready;
  logic [          2:0] ftl_tag;

  // Host view of the queues, written under QUEUES below
  logic [NQ-1:0][QSZ_W-1:0] tail;
  logic [NQ-1:0][QSZ_W-1:0] cq_head;
  logic [NQ-1:0][QSZ_W-1:0] unreleased;
  logic [NQ-1:0][3:0][1:0] slot_kind;
  logic [Keys-1:0] outstanding;

  if (!DIRECT_SQE) begin : g_fetch
    unv_arb #(
        .NQ    (NQ),
        .WRR_EN(1'b0)
    ) u_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .ctrl  (ctrl.unit),
        .fwcfg (fwcfg.unit),
        .qstate(qstate.reader),
        .grant (grant.arb)
    );

    unv_fetch #(
        .NQ       (NQ),
        .NUM_CTX  (NUM_CTX),
        .NUM_TAGS (Tags),
        .LAND_SQES(4)
    ) u_fetch (
        .clk            (clk),
        .rst_n          (rst_n),
        .ep_max_read_req(3'd5),
        .ctrl           (ctrl.fetch),
        .fwcfg          (fwcfg.unit),
        .qstate         (qstate.fetch),
        .grant          (grant.fetch),
        .sq_base        (sq_base.client),
        .rd             (rd.client),
        .sqe            (sqe.fetch),
        .evt            (evt.src)
    );
  end else begin : g_direct
    // ARBITER AND FETCH CONTRACT
    // SQEs of an SQ leave in SQ order and only up to its tail, one at a time and at most one
    // every four cycles, only while a context is free and the SQ's CQ has credit. Every SQE
    // is announced to unv_cpl as a grant of one, as fetch does.
    logic [NQ-1:0][QSZ_W-1:0] fetch_head;
    logic [NQ-1:0][QSZ_W-1:0] deliver_head;
    logic [3:0]               ctx_left;
    logic [1:0]               pace;
    logic                     load;
    logic [1:0]               pick;
    logic [QSZ_W-1:0]         slot;
    logic [1:0]               kind;
    logic [7:0]               opcode;
    logic [31:0]              nsid;

    assign pick = (int'(direct_sq_in) < NQ) ? direct_sq_in : 2'd0;
    assign slot = fetch_head[pick];
    assign kind = slot_kind[pick][slot[1:0]];
    assign load = rst_n && !ctrl.clear && direct_go_in && (int'(direct_sq_in) < NQ) && !sqe.valid
        && (pace == '0) && (slot != tail[pick]) && (ctx_left != '0)
        && (qstate.cq_credit[cq_of(int'(pick))] != '0);

    always_comb begin
      unique case (kind)
        2'd0: begin
          opcode = OPC_FLUSH;
          nsid   = 32'd1;
        end
        2'd1: begin
          opcode = OPC_FLUSH;
          nsid   = 32'hFFFF_FFFF;
        end
        2'd2: begin
          opcode = OPC_WRITE_ZEROES;
          nsid   = 32'd1;
        end
        default: begin
          opcode = OPC_DSM;
          nsid   = 32'd2;
        end
      endcase
    end

    assign qstate.sq_fhead = fetch_head;
    assign qstate.sq_head = deliver_head;
    assign sq_base.req_valid = 1'b0;
    assign sq_base.req_qid = '0;
    assign rd.req_valid = 1'b0;
    assign rd.req_addr = '0;
    assign rd.req_len = '0;
    assign rd.req_tag = '0;
    assign evt.valid = 1'b0;
    assign evt.kind = EVT_NONE;
    assign evt.qid = '0;
    assign evt.data = '0;
    assign ctrl.fetch_cfs = 1'b0;

    always_ff @(posedge clk) begin
      if (!rst_n || ctrl.clear) begin
        fetch_head <= '0;
        deliver_head <= '0;
        ctx_left <= 4'(NUM_CTX);
        pace <= '0;
        sqe.valid <= 1'b0;
        qstate.grant_valid <= 1'b0;
      end else begin
        qstate.grant_valid <= load;
        pace <= load ? 2'd3 : ((pace != '0) ? pace - 1'b1 : pace);
        ctx_left <= ctx_left - 4'(load) + 4'(sqe.ctx_free);
        if (load) begin
          sqe.valid <= 1'b1;
          fetch_head[pick] <= (slot == qstate.sq_size[pick]) ? '0 : slot + 1'b1;
        end else if (sqe.ready) begin
          sqe.valid <= 1'b0;
        end
        if (sqe.valid && sqe.ready) begin
          deliver_head[sqe.sqid] <= (deliver_head[sqe.sqid] == qstate.sq_size[sqe.sqid]) ? '0
              : deliver_head[sqe.sqid] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        sqe.sqid <= QID_W'(pick);
        sqe.entry <= {rsp_data_in, 64'h0, rsp_data_in, nsid, {11'd0, 3'(pick), slot[1:0]}, 8'h00,
                      opcode};
        qstate.grant_sqid <= QID_W'(pick);
        qstate.grant_count <= QSZ_W'(1);
      end
    end
  end

  unv_cmd #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX),
      .SGL_EN (1'b0),
      .PI_EN  (1'b0)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl.cmd),
      .qstate        (qstate.reader),
      .fwcfg         (fwcfg.unit),
      .sqe           (sqe.cmd),
      .mbox          (mbox.cmd),
      .fwcpl         (fwcpl.cmd),
      .fwxfer        (fwxfer.cmd),
      .xreq          (xreq.cmd),
      .xdone         (xdone.cmd),
      .chunk         (chunk.client),
      .egr           (egr.cmd),
      .ing           (ing.cmd),
      .cplreq        (cplreq.cmd),
      .errlog        (errlog.cmd),
      .ftl_cmd_valid (ftl_cmd_valid),
      .ftl_cmd_ready (ftl_cmd_ready),
      .ftl_cmd_tag   (ftl_cmd_tag),
      .ftl_cmd_nsid  (ftl_cmd_nsid),
      .ftl_cmd_slba  (ftl_cmd_slba),
      .ftl_cmd_nlb   (ftl_cmd_nlb),
      .ftl_cmd_opc   (ftl_cmd_opc),
      .ftl_cmd_fua   (ftl_cmd_fua),
      .ftl_cmd_pi    (ftl_cmd_pi),
      .ftl_cpl_valid (ftl_cpl_valid),
      .ftl_cpl_ready (ftl_cpl_ready),
      .ftl_cpl_tag   (CTX_W'(ftl_tag)),
      .ftl_cpl_status(ftl_status_in)
  );

  unv_cpl #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX)
  ) u_cpl (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl.unit),
      .qstate (qstate.cpl),
      .cq_base(cq_base.client),
      .cplreq (cplreq.cpl),
      .cqe_wr (cqe_wr.client),
      .irqev  (irqev.cpl)
  );

  // CLEAR, THEN RUN
  // The units fill their free lists while clear is high, so clear is held for ClearCycles
  // after reset, fewer than the sequencer's NUM_CTX + 64 to keep the proof short.
  localparam int unsigned ClearCycles = NUM_CTX + 2;

  logic [4:0] clear_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count <= '0;
    end else if (int'(clear_count) < ClearCycles) begin
      clear_count <= clear_count + 1'b1;
    end
  end

  assign ctrl.clear = int'(clear_count) < ClearCycles;
  assign ctrl.run = !ctrl.clear;
  assign ctrl.quiesce = ctrl.clear;
  assign ctrl.ftl_discard = 1'b0;
  assign ctrl.clear_func = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;
  // With PROMPT the arbitration burst is a free value held from reset
  logic [2:0] burst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst <= burst_in;
    end
  end

  assign fwcfg.arb_burst = PROMPT ? burst : burst_in;
  assign fwcfg.arb_lpw = '0;
  assign fwcfg.arb_mpw = '0;
  assign fwcfg.arb_hpw = '0;
  assign fwcfg.mdts = '0;
  assign fwcfg.coal_thr = '0;
  assign fwcfg.coal_time = '0;
  assign fwcfg.coal_dis = '1;
  assign fwcfg.wr_quota = '0;
  assign fwcfg.rd_quota = '0;

  // Namespace 1 is active with 256 blocks of 512 B, the others are not
  always_comb begin
    fwcfg.ns = '0;
    fwcfg.ns[0].active = 1'b1;
    fwcfg.ns[0].nsze = 64'd256;
  end

  // NO DATA TRANSFERS
  // Only commands without data are posted, so the data units stay idle.
  assign fwxfer.valid = 1'b0;
  assign fwxfer.ctx = '0;
  assign fwxfer.dir = DIR_C2H;
  assign fwxfer.offset = '0;
  assign fwxfer.len = '0;
  assign xreq.ready = 1'b0;
  assign xdone.valid = 1'b0;
  assign xdone.ctx = '0;
  assign xdone.dir = DIR_C2H;
  assign xdone.chunk = '0;
  assign xdone.status = '0;
  assign xdone.issued_valid = 1'b0;
  assign xdone.issued_ctx = '0;
  assign xdone.issued_chunk = '0;
  assign xdone.issued_drained = 1'b0;
  assign chunk.alloc_ready = 1'b0;
  assign chunk.alloc_chunk = '0;
  assign egr.ready = 1'b0;
  assign egr.done_valid = 1'b0;
  assign egr.done_ctx = '0;
  assign egr.done_chunk = '0;
  assign egr.done_status = '0;
  assign ing.blk_valid = 1'b0;
  assign ing.blk_ctx = '0;
  assign ing.blk_chunk = '0;
  assign ing.blk_idx = '0;
  assign ing.blk_last = 1'b0;
  assign ing.blk_status = '0;
  assign ing.open_valid = 1'b0;
  assign ing.open_ctx = '0;
  assign ing.open_chunk = '0;
  assign evt.ready = 1'b1;
  assign cqe_wr.ready = PROMPT || cqe_ready_in;
  assign cqe_wr.beat_done = 1'b0;
  assign irqev.ready = PROMPT || irq_ready_in;

  // QUEUES
  // SQ s has 2 to 4 entries at page s + 1, SQs 1 and 2 share CQ 1, and CQ c has 2 or 3
  // entries at page c + 9.

  function automatic int unsigned cq_of(input int unsigned sq);
    return (sq == 2) ? 1 : sq;
  endfunction

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_size[q] = QSZ_W'(1 + q % 3);
      qstate.sq_cqid[q] = QID_W'(cq_of(q));
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(q);
    end
    qstate.sq_tail = tail;
    qstate.cq_head = cq_head;
  end

  // The host fills a slot only when the controller has reported it free and the command it
  // held has completed, so every outstanding CID is unique.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        logic [QSZ_W-1:0] next;
        next = (tail[s] == qstate.sq_size[s]) ? '0 : tail[s] + 1'b1;
        if (host_push[s] && next != qstate.sq_head[s] && !outstanding[{3'(s), tail[s][1:0]}]) begin
          tail[s] <= next;
          slot_kind[s][tail[s][1:0]] <= host_kind[s];
        end
      end
    end
  end

  // BASE ADDRESSES
  logic [2:0] sq_base_qid_q;
  logic [2:0] cq_base_qid_q;

  assign sq_base.req_ready = PROMPT || sq_base_ready_in;
  assign sq_base.rsp_base  = {48'h0, 1'b0, sq_base_qid_q + 3'd1, 12'h000};
  assign cq_base.req_ready = PROMPT || cq_base_ready_in;
  assign cq_base.rsp_base  = {48'h0, 1'b1, cq_base_qid_q + 3'd1, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_base.rsp_valid <= 1'b0;
      cq_base.rsp_valid <= 1'b0;
    end else begin
      sq_base.rsp_valid <= sq_base.req_valid && sq_base.req_ready;
      cq_base.rsp_valid <= cq_base.req_valid && cq_base.req_ready;
    end
    sq_base_qid_q <= sq_base.req_qid[2:0];
    cq_base_qid_q <= cq_base.req_qid[2:0];
  end

  // HOST MEMORY
  // Each tag returns its beats in address order. The first half of an SQE carries the
  // opcode and namespace the host chose and a CID made of the SQ and the slot.
  logic [   Tags-1:0][        7:0] beats_left;
  logic [   Tags-1:0][HADDR_W-1:0] beat_addr;
  logic [HADDR_W-1:0]              rsp_addr;
  logic [        2:0]              rsp_sq;
  logic [        1:0]              rsp_slot;
  logic [        1:0]              rsp_kind;
  logic [        7:0]              rsp_opcode;
  logic [       31:0]              rsp_nsid;

  assign rsp_sq   = rsp_addr[14:12] - 3'd1;
  assign rsp_slot = rsp_addr[7:6];
  assign rsp_kind = slot_kind[rsp_sq][rsp_slot];

  always_comb begin
    unique case (rsp_kind)
      2'd0: begin
        rsp_opcode = OPC_FLUSH;
        rsp_nsid   = 32'd1;
      end
      2'd1: begin
        rsp_opcode = OPC_FLUSH;
        rsp_nsid   = 32'hFFFF_FFFF;
      end
      2'd2: begin
        rsp_opcode = OPC_WRITE_ZEROES;
        rsp_nsid   = 32'd1;
      end
      default: begin
        rsp_opcode = OPC_DSM;
        rsp_nsid   = 32'd2;
      end
    endcase
  end

  // With PROMPT every request is taken at once and the lowest busy tag answers, one beat a
  // cycle from the cycle after the request.
  logic [  1:0] rsp_tag;
  logic         rsp_any;
  logic [191:0] payload;

  always_comb begin
    rsp_tag = rsp_tag_in;
    rsp_any = 1'b0;
    if (PROMPT) begin
      for (int t = Tags - 1; t >= 0; t--) begin
        if (beats_left[t] != '0) begin
          rsp_tag = 2'(t);
          rsp_any = 1'b1;
        end
      end
    end
  end

  assign payload = PAYLOAD ? rsp_data_in : '0;
  assign rsp_addr = beat_addr[rsp_tag];
  assign rd.req_ready = PROMPT || rd_ready_in;
  assign rd.rsp_valid = PROMPT ? rsp_any : rsp_valid_in && (beats_left[rsp_tag] != '0);
  assign rd.rsp_tag = FTAG_W'(rsp_tag);
  assign rd.rsp_data  = rsp_addr[5] ? {payload, 64'h0} :
      {payload, rsp_nsid, {11'd0, rsp_sq, rsp_slot}, 8'h00, rsp_opcode};
  assign rd.rsp_last = (beats_left[rsp_tag] == 8'd1);
  assign rd.rsp_err = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else begin
      if (rd.rsp_valid) begin
        beats_left[rsp_tag] <= beats_left[rsp_tag] - 1'b1;
        beat_addr[rsp_tag]  <= rsp_addr + HADDR_W'(32);
      end
      if (rd.req_valid && rd.req_ready) begin
        beats_left[rd.req_tag[1:0]] <= 8'(rd.req_len >> 5);
        beat_addr[rd.req_tag[1:0]]  <= rd.req_addr;
      end
    end
  end

  // FTL
  // Every tag the FTL receives is completed exactly once, in any order.
  logic [NUM_CTX-1:0] ftl_held;

  // With PROMPT the FTL completes its lowest held tag from the cycle after it was taken
  always_comb begin
    ftl_tag = ftl_tag_in;
    if (PROMPT) begin
      for (int t = NUM_CTX - 1; t >= 0; t--) begin
        if (ftl_held[t]) begin
          ftl_tag = 3'(t);
        end
      end
    end
  end

  assign ftl_cmd_ready = PROMPT || ftl_cmd_ready_in;
  assign ftl_cpl_valid = (PROMPT || ftl_cpl_in) && int'(ftl_tag) < NUM_CTX
      && ftl_held[CtxW'(ftl_tag)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ftl_held <= '0;
    end else begin
      if (ftl_cpl_valid && ftl_cpl_ready) begin
        ftl_held[CtxW'(ftl_tag)] <= 1'b0;
      end
      if (ftl_cmd_valid && ftl_cmd_ready) begin
        ftl_held[ftl_cmd_tag[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  // FIRMWARE
  // Firmware completes every command it is handed exactly once, in any order.
  logic [NUM_CTX-1:0] fw_held;
  logic [        2:0] fw_ctx;

  always_comb begin
    fw_ctx = fw_ctx_in;
    if (PROMPT) begin
      for (int c = NUM_CTX - 1; c >= 0; c--) begin
        if (fw_held[c]) begin
          fw_ctx = 3'(c);
        end
      end
    end
  end

  assign mbox.ready = PROMPT || mbox_ready_in;
  assign fwcpl.valid = (PROMPT || fw_cpl_in) && int'(fw_ctx) < NUM_CTX && fw_held[CtxW'(fw_ctx)];
  assign fwcpl.ctx = CTX_W'(fw_ctx);
  assign fwcpl.status = fw_status_in;
  assign fwcpl.dw0 = '0;
  assign fwcpl.dw1 = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_held <= '0;
    end else begin
      if (fwcpl.valid && fwcpl.ready) begin
        fw_held[CtxW'(fw_ctx)] <= 1'b0;
      end
      if (mbox.valid && mbox.ready) begin
        fw_held[mbox.ctx[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  // HOST CQ SERVICE
  logic        cqe_fire;
  logic [ 2:0] cqe_cq;
  logic [15:0] cqe_cid;
  logic [15:0] cqe_sqid;
  logic [ 4:0] cqe_key;
  logic [ 4:0] sqe_key;
  logic        sqe_fire;

  assign cqe_fire = cqe_wr.valid && cqe_wr.ready;
  assign cqe_cq   = cqe_wr.addr[14:12] - 3'd1;
  assign cqe_cid  = cqe_wr.data[111:96];
  assign cqe_sqid = cqe_wr.data[95:80];
  assign cqe_key  = cqe_cid[4:0];
  assign sqe_fire = sqe.valid && sqe.ready;
  assign sqe_key  = sqe_cid(sqe.entry) [4:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_head <= '0;
      unreleased <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic pop;
        logic push;
        pop  = (PROMPT || host_pop[q]) && (unreleased[q] != '0);
        push = cqe_fire && (int'(cqe_cq) == q);
        if (pop) begin
          cq_head[q] <= (cq_head[q] == qstate.cq_size[q]) ? '0 : cq_head[q] + 1'b1;
        end
        unreleased[q] <= unreleased[q] + QSZ_W'(push) - QSZ_W'(pop);
      end
    end
  end

  // COMMANDS IN FLIGHT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (sqe_fire) begin
        outstanding[sqe_key] <= 1'b1;
      end
      if (cqe_fire) begin
        outstanding[cqe_key] <= 1'b0;
      end
    end
  end

  // CQES WRITTEN
  logic [1:0] cqes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqes <= '0;
    end else begin
      cqes <= cqes + 2'(cqe_fire && cqes != '1);
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
  // A command is delivered once, and a CQE answers exactly one delivered command that has
  // not been answered before.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (sqe_fire) begin
        a_delivered_once : assert (!outstanding[sqe_key]);
        a_delivered_from_its_sq : assert (int'(sqe_key[4:2]) == int'(sqe.sqid));
      end
      if (cqe_fire) begin
        a_cqe_for_delivered : assert (outstanding[cqe_key]);
        a_cqe_sqid : assert (int'(cqe_key[4:2]) == int'(cqe_sqid) && cqe_cid[15:5] == '0);
        a_cqe_own_cq : assert (int'(cqe_cq) == cq_of(int'(cqe_key[4:2])));
      end
      a_no_data_path : assert (!xreq.valid && !chunk.alloc_valid && !egr.valid);
      c_firmware_command : cover (mbox.valid);
      if (COVERS >= 2) begin
        c_ftl_command : cover (ftl_cmd_valid);
      end
      if (COVERS >= 3) begin
        c_cqe_offered : cover (cqe_wr.valid);
        c_second_cqe : cover (cqe_fire && cqes == 2'd1);
      end
    end
  end

  logic unused;
  assign unused = ^{ftl_cmd_nsid, ftl_cmd_slba, ftl_cmd_nlb, ftl_cmd_opc, ftl_cmd_fua, ftl_cmd_pi,
                    cplreq.valid, irqev.valid, irqev.cqid, irqev.vector, irqev.ien, evt.valid,
                    fwxfer.ready, xreq.ctx, ing.cfg_valid, ing.blk_ready, chunk.free_valid,
                    mbox.sqe, mbox.sqid, ctrl.cmd_busy, ctrl.flush_done, ctrl.fetch_cfs};

endmodule
