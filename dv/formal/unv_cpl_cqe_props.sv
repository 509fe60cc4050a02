// Completion unit alone, between a model of the command unit's requests and a host that
// consumes CQEs at its own pace.
module unv_cpl_cqe_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8,
    parameter bit ONE_CQ = 1'b0  // requests of SQ 0 only, no hints, base and interrupts prompt
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req_in,
    input logic [   2:0] ctx_in,
    input logic [   2:0] sq_in,
    input logic          pre_in,
    input logic [   2:0] pre_sq_in,
    input logic [NQ-1:0] host_pop,       // the host consumes one CQE and rings the head
    input logic          base_ready_in,
    input logic          cqe_ready_in,
    input logic          irq_ready_in
);

  localparam int unsigned CtxW = $clog2(NUM_CTX);

  unv_ctrl_if ctrl ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_qbase_if cq_base ();
  unv_cplreq_if cplreq ();
  unv_hwr_if cqe_wr ();
  unv_irqev_if irqev ();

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

  // CONTROLLER RUNNING
  assign ctrl.run = 1'b1;
  assign ctrl.quiesce = 1'b0;
  assign ctrl.ftl_discard = 1'b0;
  assign ctrl.clear_next = 1'b0;
  assign ctrl.clear_start_next = 1'b0;
  assign ctrl.clear_func_next = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;

  // QUEUES
  // SQs 1 and 2 share CQ 1, and CQ c has 2 or 3 entries at page c + 9. Fetch grants only
  // move the credits, which no CQE depends on, so none is announced.
  logic [NQ-1:0][QSZ_W-1:0] cq_head;
  logic [NQ-1:0][QSZ_W-1:0] unreleased;

  function automatic int unsigned cq_of(input int unsigned sq);
    return (sq == 2) ? 1 : sq;
  endfunction

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_tail[q] = '0;
      qstate.sq_size[q] = QSZ_W'(1 + q % 3);
      qstate.sq_cqid[q] = QID_W'(cq_of(q));
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(q);
      qstate.sq_fhead[q] = '0;
      qstate.sq_head[q] = '0;
    end
    qstate.cq_head = cq_head;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_cqid = '0;
    qstate.grant_count = '0;
  end

  // BASE ADDRESSES
  logic [2:0] cq_base_qid_q;

  assign cq_base.req_ready = base_ready_in;
  assign cq_base.rsp_base  = {48'h0, 1'b1, cq_base_qid_q + 3'd1, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_base.rsp_valid <= 1'b0;
    end else begin
      cq_base.rsp_valid <= cq_base.req_valid && cq_base.req_ready;
    end
    cq_base_qid_q <= cq_base.req_qid[2:0];
  end

  // COMMAND UNIT CONTRACT
  // A request names an existing SQ and a context whose previous CQE has been reported back.
  // The offer may change or drop in any cycle, and hints name any SQ. The CQ path only copies
  // the CID, so each request carries its SQ and context there, which keeps the CIDs of
  // requests without a CQE unique as the host must.
  logic [NUM_CTX-1:0]      ctx_pending;  // taken, context not yet reported back
  logic [NUM_CTX-1:0]      ctx_open;  // taken, CQE not yet written
  logic [NUM_CTX-1:0][2:0] ctx_sq;
  logic [   CtxW-1:0]      req_ctx;
  logic                    req_fire;

  assign req_ctx = CtxW'(ctx_in);
  assign cplreq.valid = req_in && int'(sq_in) < NQ && !ctx_pending[req_ctx];
  assign cplreq.req.ctx = CTX_W'(req_ctx);
  assign cplreq.req.sqid = QID_W'(sq_in);
  assign cplreq.req.cid = 16'({sq_in, req_ctx});
  assign cplreq.req.status = '0;
  assign cplreq.req.dw0 = '0;
  assign cplreq.req.dw1 = '0;
  assign cplreq.pre_valid = pre_in;
  assign cplreq.pre_sqid = QID_W'(pre_sq_in);
  assign req_fire = cplreq.valid && cplreq.ready;

  // HOST CQ SERVICE
  logic            cqe_fire;
  logic [     2:0] cqe_cq;
  logic [    15:0] cqe_cid;
  logic [    15:0] cqe_sqid;
  logic [CtxW-1:0] cqe_ctx;

  assign cqe_wr.ready = cqe_ready_in;
  assign cqe_wr.beat_done = 1'b0;
  assign irqev.ready = irq_ready_in;
  assign cqe_fire = cqe_wr.valid && cqe_wr.ready;
  assign cqe_cq = cqe_wr.addr[14:12] - 3'd1;
  assign cqe_cid = cqe_wr.data[111:96];
  assign cqe_sqid = cqe_wr.data[95:80];
  assign cqe_ctx = cqe_cid[CtxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_head <= '0;
      unreleased <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic pop;
        logic push;
        pop  = host_pop[q] && (unreleased[q] != '0);
        push = cqe_fire && (int'(cqe_cq) == q);
        if (pop) begin
          cq_head[q] <= (cq_head[q] == qstate.cq_size[q]) ? '0 : cq_head[q] + 1'b1;
        end
        unreleased[q] <= unreleased[q] + QSZ_W'(push) - QSZ_W'(pop);
      end
    end
  end

  // REQUESTS IN FLIGHT
  logic            cqe_fire_q;
  logic [CtxW-1:0] cqe_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_pending <= '0;
      ctx_open <= '0;
      cqe_fire_q <= 1'b0;
    end else begin
      if (cplreq.done_valid) begin
        ctx_pending[cplreq.done_ctx[CtxW-1:0]] <= 1'b0;
      end
      if (cqe_fire) begin
        ctx_open[cqe_ctx] <= 1'b0;
      end
      if (req_fire) begin
        ctx_pending[req_ctx] <= 1'b1;
        ctx_open[req_ctx] <= 1'b1;
        ctx_sq[req_ctx] <= sq_in;
      end
      cqe_fire_q <= cqe_fire;
    end
  end

  always_ff @(posedge clk) begin
    cqe_ctx_q <= cqe_ctx;
  end

  // CQES WRITTEN
  logic [NQ-1:0][1:0] sq_cqes;
  logic [NUM_CTX-1:0] parked;
  logic stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_cqes <= '0;
      parked  <= '0;
      stalled <= 1'b0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cqe_fire && int'(cqe_sqid) == q && sq_cqes[q] != '1) begin
          sq_cqes[q] <= sq_cqes[q] + 1'b1;
        end
      end
      if ((cqe_wr.valid && !cqe_wr.ready) || (cplreq.valid && !cplreq.ready)) begin
        stalled <= 1'b1;
      end
      if (u_cpl.s2_advance && u_cpl.s2_park) begin
        parked[u_cpl.s2.req.ctx[CtxW-1:0]] <= 1'b1;
      end
      if (req_fire) begin
        parked[req_ctx] <= 1'b0;
      end
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  // With ONE_CQ the proof runs deeper in a narrower environment, long enough for a request
  // to wait for a full CQ and come back from its wait list.
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
    if (ONE_CQ) begin
      assume (sq_in == '0 && !pre_in && base_ready_in && irq_ready_in);
    end
  end

  // PROPERTIES
  // Every request taken gets exactly one CQE, on its SQ's CQ, and none comes without one.
  // The context of each CQE is reported back in the next cycle, and only then.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (cqe_fire) begin
        a_cqe_for_request : assert (ctx_open[cqe_ctx]);
        a_cqe_identity :
        assert (cqe_cid == 16'({ctx_sq[cqe_ctx], cqe_ctx}) && cqe_sqid == 16'(ctx_sq[cqe_ctx]));
        a_cqe_own_cq : assert (int'(cqe_cq) == cq_of(int'(ctx_sq[cqe_ctx])));
      end
      a_done_after_cqe : assert (cplreq.done_valid == cqe_fire_q);
      if (cplreq.done_valid) begin
        a_done_context : assert (cplreq.done_ctx == CTX_W'(cqe_ctx_q));
      end
      c_request_parked : cover (u_cpl.s2_advance && u_cpl.s2_park);
      if (ONE_CQ) begin
        c_cqe_after_wait : cover (cqe_fire && parked[cqe_ctx]);
      end
    end
  end

  // Two CQEs of every SQ, after the host held back
  for (genvar q = 0; q < NQ; q++) begin : g_sq_covers
    always_ff @(posedge clk) begin
      if (!ONE_CQ && rst_n && !initial_cycle) begin
        c_two_cqes : cover (cqe_fire && int'(cqe_sqid) == q && sq_cqes[q] == 2'd1 && stalled);
      end
    end
  end

  logic unused;
  assign unused = ^{irqev.valid, irqev.cqid, irqev.vector, irqev.ien, cqe_wr.len,
                    qstate.cq_credit, qstate.sq_busy, qstate.cq_tail, qstate.cq_phase};

endmodule
