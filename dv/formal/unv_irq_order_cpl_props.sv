// Completion unit offering interrupt events behind the CQE writes the host DMA took.
module unv_irq_order_cpl_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req_in,
    input logic [   2:0] ctx_in,
    input logic [   2:0] sqid_in,
    input logic [NQ-1:0] host_pop,       // the host consumes one CQE and rings the head
    input logic          base_ready_in,
    input logic          cqe_ready_in,
    input logic          event_ready_in
);

  localparam int unsigned CtxW = $clog2(NUM_CTX);
  localparam int unsigned CountW = 5;

  unv_ctrl_if ctrl ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_qbase_if cq_base ();
  unv_cplreq_if cplreq ();
  assign cplreq.pre_valid = 1'b0;
  assign cplreq.pre_sqid  = '0;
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
  assign ctrl.clear_func_next = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;

  // QUEUES
  // CQ q sits at page q + 1 and has 2 or 3 entries, SQ q completes on CQ q, and CQs 1 and 2
  // share vector 1. The other two harnesses of the split use the same pages and vectors.
  logic [NQ-1:0][QSZ_W-1:0] head;
  logic [NQ-1:0][QSZ_W-1:0] unreleased;

  function automatic int unsigned vector_of(input int unsigned cq);
    return (cq < 2) ? cq : cq - 1;
  endfunction

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_tail[q] = '0;
      qstate.sq_size[q] = QSZ_W'(3);
      qstate.sq_cqid[q] = QID_W'(q);
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(vector_of(q));
      qstate.sq_fhead[q] = '0;
      qstate.sq_head[q] = '0;
    end
    qstate.cq_head = head;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_cqid = '0;
    qstate.grant_count = '0;
  end

  logic [2:0] cq_base_qid_q;

  assign cq_base.req_ready = base_ready_in;
  assign cq_base.rsp_base  = {49'h0, cq_base_qid_q + 3'd1, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_base.rsp_valid <= 1'b0;
    end else begin
      cq_base.rsp_valid <= cq_base.req_valid && cq_base.req_ready;
    end
    cq_base_qid_q <= cq_base.req_qid[2:0];
  end

  // COMPLETIONS
  // One request at a time from the command side, each on a context not in use.
  logic [NUM_CTX-1:0] busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cplreq.valid <= 1'b0;
      cplreq.req <= '0;
      busy <= '0;
    end else begin
      if (cplreq.done_valid) begin
        busy[cplreq.done_ctx[CtxW-1:0]] <= 1'b0;
      end
      if (cplreq.valid && cplreq.ready) begin
        cplreq.valid <= 1'b0;
      end
      if ((!cplreq.valid || cplreq.ready) && req_in && !busy[ctx_in[CtxW-1:0]] &&
          int'(sqid_in) < NQ) begin
        cplreq.valid <= 1'b1;
        cplreq.req.ctx <= CTX_W'(ctx_in[CtxW-1:0]);
        cplreq.req.sqid <= QID_W'(sqid_in);
        cplreq.req.cid <= 16'(ctx_in[CtxW-1:0]);
        busy[ctx_in[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  // HOST DMA AND INTERRUPT UNIT
  // Both ports may stall at will. The host DMA asserts nothing about how long it stalls.
  logic       cqe_take;
  logic       cqe_page_ok;
  logic [2:0] cqe_cq;
  logic       event_take;

  assign cqe_wr.ready = cqe_ready_in;
  assign cqe_wr.beat_done = 1'b0;
  assign irqev.ready = event_ready_in;
  assign cqe_take = cqe_wr.valid && cqe_wr.ready;
  assign cqe_page_ok = cqe_wr.addr[HADDR_W-1:15] == '0 && cqe_wr.addr[14:12] != '0 &&
      int'(cqe_wr.addr[14:12]) <= NQ;
  assign cqe_cq = cqe_wr.addr[14:12] - 3'd1;
  assign event_take = irqev.valid && irqev.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      unreleased <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic pop;
        logic push;
        pop  = host_pop[q] && (unreleased[q] != '0);
        push = cqe_take && cqe_page_ok && int'(cqe_cq) == q;
        if (pop) begin
          head[q] <= (head[q] == qstate.cq_size[q]) ? '0 : head[q] + 1'b1;
        end
        unreleased[q] <= unreleased[q] + QSZ_W'(push) - QSZ_W'(pop);
      end
    end
  end

  // COUNTS BY VECTOR
  logic [NQ-1:0][CountW-1:0] cqes_taken;
  logic [NQ-1:0][CountW-1:0] events_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqes_taken   <= '0;
      events_taken <= '0;
    end else begin
      for (int v = 0; v < NQ; v++) begin
        if (cqe_take && cqe_page_ok && vector_of(int'(cqe_cq)) == v) begin
          cqes_taken[v] <= cqes_taken[v] + 1'b1;
        end
        if (event_take && int'(irqev.vector) == v) begin
          events_taken[v] <= events_taken[v] + 1'b1;
        end
      end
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
  // The host DMA harness assumes the CQE shape asserted here.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (cqe_wr.valid) begin
        a_cqe_page : assert (cqe_page_ok);
        a_cqe_shape :
        assert (cqe_wr.addr[11:6] == '0 && cqe_wr.addr[3:0] == '0 && cqe_wr.len == 5'd16);
      end
      if (irqev.valid) begin
        a_event_after_cqe :
        assert (int'(irqev.vector) < NQ &&
                events_taken[irqev.vector[2:0]] < cqes_taken[irqev.vector[2:0]]);
      end
      c_event_held : cover (irqev.valid && !irqev.ready && cqe_wr.valid && !cqe_wr.ready);
      c_shared_vector : cover (event_take && irqev.vector == VEC_W'(1) && events_taken[1] != '0);
    end
  end

endmodule
