// Command unit alone, between a fetch model, the FTL, firmware and a completion model.
module unv_cmd_request_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8,
    parameter bit QUIET = 1'b0  // cover runs: SQE payload, statuses and fetch head held at zero
) (
    input logic clk,
    input logic rst_n,
    input logic [NQ-1:0] host_push,  // the host writes one SQE and rings the tail
    input logic [NQ-1:0][1:0] host_kind,  // opcode and namespace of that SQE
    input logic offer_in,  // fetch offers the next SQE of offer_sq_in
    input logic [2:0] offer_sq_in,
    input logic [191:0] payload_in,
    input logic ftl_cmd_ready_in,
    input logic ftl_cpl_in,
    input logic [2:0] ftl_tag_in,
    input logic [STATUS_W-1:0] ftl_status_in,
    input logic mbox_ready_in,
    input logic fw_cpl_in,
    input logic [2:0] fw_ctx_in,
    input logic [STATUS_W-1:0] fw_status_in,
    input logic cpl_ready_in,
    input logic done_in,  // the completion unit has written the CQE of done_ctx_in
    input logic [2:0] done_ctx_in
);

  localparam int unsigned CtxW = $clog2(NUM_CTX);
  localparam int unsigned Keys = 32;  // CID {SQ, slot}, SQs of up to four entries

  unv_ctrl_if ctrl ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_sqe_if sqe ();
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
  logic                 ftl_rd_pause_valid;
  logic [    CTX_W-1:0] ftl_rd_pause_tag;
  logic                 ftl_rd_pause_on;

  unv_cmd #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX),
      .SGL_EN (1'b0),
      .PI_EN  (1'b0)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl.cmd),
      .qstate            (qstate.reader),
      .fwcfg             (fwcfg.unit),
      .sqe               (sqe.cmd),
      .mbox              (mbox.cmd),
      .fwcpl             (fwcpl.cmd),
      .fwxfer            (fwxfer.cmd),
      .xreq              (xreq.cmd),
      .xdone             (xdone.cmd),
      .chunk             (chunk.client),
      .egr               (egr.cmd),
      .ing               (ing.cmd),
      .cplreq            (cplreq.cmd),
      .errlog            (errlog.cmd),
      .ftl_cmd_valid     (ftl_cmd_valid),
      .ftl_cmd_ready     (ftl_cmd_ready),
      .ftl_cmd_tag       (ftl_cmd_tag),
      .ftl_cmd_nsid      (ftl_cmd_nsid),
      .ftl_cmd_slba      (ftl_cmd_slba),
      .ftl_cmd_nlb       (ftl_cmd_nlb),
      .ftl_cmd_opc       (ftl_cmd_opc),
      .ftl_cmd_fua       (ftl_cmd_fua),
      .ftl_cmd_pi        (ftl_cmd_pi),
      .ftl_cpl_valid     (ftl_cpl_valid),
      .ftl_cpl_ready     (ftl_cpl_ready),
      .ftl_cpl_tag       (CTX_W'(ftl_tag)),
      .ftl_cpl_status    (ftl_status_in),
      .ftl_rd_pause_valid(ftl_rd_pause_valid),
      .ftl_rd_pause_ready(1'b1),
      .ftl_rd_pause_tag  (ftl_rd_pause_tag),
      .ftl_rd_pause_on   (ftl_rd_pause_on)
  );

  // CLEAR, THEN RUN
  // The free list fills while clear is high, one context a cycle from the second cycle on, so
  // clear is held for NUM_CTX + 1 cycles after reset instead of the sequencer's NUM_CTX + 64,
  // which keeps the proof short.
  localparam int unsigned ClearCycles = NUM_CTX + 1;

  logic [4:0] clear_count;

  // The units clear a cycle behind the announcement, so the run starts a cycle after it ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count <= '0;
    end else if (int'(clear_count) <= ClearCycles) begin
      clear_count <= clear_count + 1'b1;
    end
  end

  assign ctrl.clear_next = int'(clear_count) < ClearCycles;
  assign ctrl.run = int'(clear_count) > ClearCycles;
  assign ctrl.quiesce = !ctrl.run;
  assign ctrl.ftl_discard = 1'b0;
  assign ctrl.clear_func_next = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;
  assign ctrl.dma_busy = 1'b0;
  assign ctrl.fetch_cfs = 1'b0;
  assign sqe.pending = 1'b0;
  assign cplreq.busy = 1'b0;
  assign fwcfg.arb_burst = '0;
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
  assign xreq.list_wait = 1'b0;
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
  assign egr.done_pos = '0;
  assign ing.blk_valid = 1'b0;
  assign ing.blk_ctx = '0;
  assign ing.blk_chunk = '0;
  assign ing.blk_idx = '0;
  assign ing.blk_last = 1'b0;
  assign ing.blk_status = '0;
  assign ing.blk_pos = '0;
  assign ing.open_valid = 1'b0;
  assign ing.open_ctx = '0;
  assign ing.open_chunk = '0;

  // QUEUES
  // SQ s has 2 to 4 entries. The command unit does not read the fetch head.
  logic [NQ-1:0][QSZ_W-1:0] tail;
  logic [NQ-1:0][QSZ_W-1:0] head;
  logic [NQ-1:0][3:0][1:0] slot_kind;
  logic [Keys-1:0] outstanding;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_size[q] = QSZ_W'(1 + q % 3);
      qstate.sq_cqid[q] = QID_W'((q == 2) ? 1 : q);
      qstate.sq_prio[q] = '0;
      qstate.sq_fhead[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_head[q] = '0;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(q);
      qstate.cq_tail[q] = '0;
      qstate.cq_phase[q] = 1'b1;
      qstate.cq_credit[q] = '0;
      qstate.sq_busy[q] = 1'b0;
    end
    qstate.sq_tail = tail;
    qstate.sq_head = head;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_cqid = '0;
    qstate.grant_count = '0;
  end

  // The host fills a slot only when the controller has reported it free and the command it
  // held has left the command unit, so every outstanding CID is unique.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        logic [QSZ_W-1:0] next;
        next = (tail[s] == qstate.sq_size[s]) ? '0 : tail[s] + 1'b1;
        if (host_push[s] && next != head[s] && !outstanding[{3'(s), tail[s][1:0]}]) begin
          tail[s] <= next;
          slot_kind[s][tail[s][1:0]] <= host_kind[s];
        end
      end
    end
  end

  // FETCH CONTRACT
  // The SQE handed on for an SQ is the one the host wrote at its delivered head, and the
  // head moves one slot in the cycle after each delivery. The offer may change or drop in any
  // cycle, and SQEs may follow back to back.
  logic [      2:0] pick;
  logic [QSZ_W-1:0] slot;
  logic [      1:0] kind;
  logic [      7:0] opcode;
  logic [     31:0] nsid;
  logic             sqe_fire;
  logic [      4:0] sqe_key;

  assign pick = (int'(offer_sq_in) < NQ) ? offer_sq_in : 3'd0;
  assign slot = head[pick];
  assign kind = slot_kind[pick][slot[1:0]];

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

  assign sqe.valid = offer_in && (int'(offer_sq_in) < NQ) && (slot != tail[pick]);
  assign sqe.sqid = QID_W'(pick);
  assign sqe.entry = {payload_in, 64'h0, payload_in, nsid, {11'd0, pick, slot[1:0]}, 8'h00, opcode};
  assign sqe_fire = sqe.valid && sqe.ready;
  assign sqe_key = {pick, slot[1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
    end else if (sqe_fire) begin
      head[pick] <= (slot == qstate.sq_size[pick]) ? '0 : slot + 1'b1;
    end
  end

  // FTL
  // Every tag the FTL receives is completed exactly once, in any order.
  logic [NUM_CTX-1:0] ftl_held;

  assign ftl_tag = ftl_tag_in;
  assign ftl_cmd_ready = ftl_cmd_ready_in;
  assign ftl_cpl_valid = ftl_cpl_in && int'(ftl_tag) < NUM_CTX && ftl_held[CtxW'(ftl_tag)];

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

  assign mbox.ready = mbox_ready_in;
  assign fwcpl.valid = fw_cpl_in && int'(fw_ctx_in) < NUM_CTX && fw_held[CtxW'(fw_ctx_in)];
  assign fwcpl.ctx = CTX_W'(fw_ctx_in);
  assign fwcpl.status = fw_status_in;
  assign fwcpl.dw0 = '0;
  assign fwcpl.dw1 = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_held <= '0;
    end else begin
      if (fwcpl.valid && fwcpl.ready) begin
        fw_held[CtxW'(fw_ctx_in)] <= 1'b0;
      end
      if (mbox.valid && mbox.ready) begin
        fw_held[mbox.ctx[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  // COMPLETION CONTRACT
  // The completion unit takes requests when it likes and reports the CQE of each taken
  // request exactly once, in any order, from the cycle after it was taken.
  logic [NUM_CTX-1:0] ctx_pending;
  logic               req_fire;
  logic [        4:0] req_key;
  logic [   CtxW-1:0] req_ctx;

  assign cplreq.ready = cpl_ready_in;
  assign cplreq.done_valid = done_in && ctx_pending[CtxW'(done_ctx_in)];
  assign cplreq.done_ctx = CTX_W'(done_ctx_in);
  assign req_fire = cplreq.valid && cplreq.ready;
  assign req_key = cplreq.req.cid[4:0];
  assign req_ctx = cplreq.req.ctx[CtxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_pending <= '0;
    end else begin
      if (cplreq.done_valid) begin
        ctx_pending[CtxW'(done_ctx_in)] <= 1'b0;
      end
      if (req_fire) begin
        ctx_pending[req_ctx] <= 1'b1;
      end
    end
  end

  // COMMANDS IN FLIGHT
  logic [7:0] contexts_held;  // delivered and not yet counted back to fetch

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding   <= '0;
      contexts_held <= '0;
    end else begin
      if (sqe_fire) begin
        outstanding[sqe_key] <= 1'b1;
      end
      if (req_fire) begin
        outstanding[req_key] <= 1'b0;
      end
      contexts_held <= contexts_held + 8'(sqe_fire) - 8'(sqe.ctx_free);
    end
  end

  // REQUESTS TAKEN
  logic [NQ-1:0][1:0] sq_requests;
  logic [NUM_CTX-1:0] ftl_answered;  // the FTL has completed the context's command
  logic stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_requests  <= '0;
      ftl_answered <= '0;
    end else begin
      if (ftl_cpl_valid && ftl_cpl_ready) begin
        ftl_answered[CtxW'(ftl_tag)] <= 1'b1;
      end
      if (req_fire) begin
        ftl_answered[req_ctx] <= 1'b0;
      end
      for (int q = 0; q < NQ; q++) begin
        if (req_fire && int'(req_key[4:2]) == q && sq_requests[q] != '1) begin
          sq_requests[q] <= sq_requests[q] + 1'b1;
        end
      end
    end
  end

  // The FTL, firmware or the completion side held back at least once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else if ((ftl_cmd_valid && !ftl_cmd_ready) || (|ftl_held && !ftl_cpl_valid) ||
                 (|fw_held && !fwcpl.valid) || (cplreq.valid && !cplreq.ready)) begin
      stalled <= 1'b1;
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  // A cover run may hold the data inputs at zero, and each such trace is also one of the
  // proof's environment.
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
    if (QUIET) begin
      assume (payload_in == '0 && ftl_status_in == '0 && fw_status_in == '0);
    end
  end

  // PROPERTIES
  // A completion request answers exactly one delivered command that has not been answered
  // before, on a context whose previous CQE has been reported, and a context goes back to
  // fetch only for a command delivered earlier.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (req_fire) begin
        a_request_for_delivered : assert (outstanding[req_key]);
        a_request_identity :
        assert (cplreq.req.cid[15:5] == '0 && int'(cplreq.req.sqid) == int'(req_key[4:2]));
        a_request_context_free : assert (int'(cplreq.req.ctx) < NUM_CTX && !ctx_pending[req_ctx]);
      end
      if (sqe.ctx_free) begin
        a_context_back_after_delivery : assert (contexts_held != '0);
      end
      a_no_data_path : assert (!xreq.valid && !chunk.alloc_valid && !egr.valid);
      c_firmware_command : cover (mbox.valid);
      c_ftl_request : cover (req_fire && ftl_answered[req_ctx]);
    end
  end

  // Two completion requests of every SQ, after a stall
  for (genvar q = 0; q < NQ; q++) begin : g_sq_covers
    always_ff @(posedge clk) begin
      if (rst_n && !initial_cycle) begin
        c_two_requests :
        cover (req_fire && int'(req_key[4:2]) == q && sq_requests[q] == 2'd1 && stalled);
      end
    end
  end

  logic unused;
  assign unused = ^{ftl_cmd_nsid, ftl_cmd_slba, ftl_cmd_nlb, ftl_cmd_opc, ftl_cmd_fua, ftl_cmd_pi,
                    cplreq.pre_valid, cplreq.pre_sqid, fwxfer.ready, xreq.ctx, ing.cfg_valid,
                    ing.blk_ready, chunk.free_valid, mbox.sqe, mbox.sqid, ctrl.cmd_busy,
                    ctrl.flush_done};

endmodule
