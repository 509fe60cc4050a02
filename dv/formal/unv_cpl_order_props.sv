// Completion unit at the formal size against a host that reads CQEs by phase.
module unv_cpl_order_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8,
    parameter bit PROMPT = 1'b0  // cover runs: base, CQE and interrupt ports never stall
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req_in,
    input logic [   2:0] ctx_in,
    input logic [   2:0] sqid_in,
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
  // CQs of two and three entries, and SQ q completes on CQ q except SQ 4, which shares CQ 1
  // with SQ 1.
  logic [NQ-1:0][QSZ_W-1:0] head;
  logic [NQ-1:0][QSZ_W-1:0] written_tail;
  logic [NQ-1:0]            written_phase;
  logic [NQ-1:0][QSZ_W-1:0] unreleased;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_tail[q] = '0;
      qstate.sq_size[q] = QSZ_W'(3);
      qstate.sq_cqid[q] = (q == 4) ? 8'd1 : 8'(q);
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = (q % 2 == 0) ? QSZ_W'(2) : QSZ_W'(1);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(q);
      qstate.sq_fhead[q] = '0;
      qstate.sq_head[q] = QSZ_W'(q);
    end
    qstate.cq_head = head;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_cqid = '0;
    qstate.grant_count = '0;
  end

  // BASE ADDRESSES
  // CQ c sits at page c, so the address gives the CQ and the slot.
  logic [2:0] cq_base_qid_q;

  assign cq_base.req_ready = base_ready_in;
  assign cq_base.rsp_base  = {49'h0, cq_base_qid_q, 12'h000};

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
      if ((!cplreq.valid || cplreq.ready) && req_in && !busy[ctx_in[CtxW-1:0]] && int'(sqid_in) < NQ) begin
        cplreq.valid <= 1'b1;
        cplreq.req.ctx <= CTX_W'(ctx_in[CtxW-1:0]);
        cplreq.req.sqid <= QID_W'(sqid_in);
        cplreq.req.cid <= 16'(ctx_in[CtxW-1:0]);
        busy[ctx_in[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  assign cqe_wr.ready = cqe_ready_in;
  assign cqe_wr.beat_done = 1'b0;
  assign irqev.ready = irq_ready_in;

  // HOST
  logic             accept;
  logic [      2:0] accept_cq;
  logic [QSZ_W-1:0] accept_slot;
  logic             accept_phase;

  assign accept = cqe_wr.valid && cqe_wr.ready;
  assign accept_cq = cqe_wr.addr[14:12];
  assign accept_slot = QSZ_W'(cqe_wr.addr[11:4]);
  assign accept_phase = cqe_wr.data[112];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      written_tail <= '0;
      written_phase <= '1;
      unreleased <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic pop;
        logic push;
        pop  = host_pop[q] && (unreleased[q] != '0);
        push = accept && (int'(accept_cq) == q);
        if (pop) begin
          head[q] <= (head[q] == qstate.cq_size[q]) ? '0 : head[q] + 1'b1;
        end
        if (push) begin
          written_tail[q] <= (written_tail[q] == qstate.cq_size[q]) ? '0 : written_tail[q] + 1'b1;
          if (written_tail[q] == qstate.cq_size[q]) begin
            written_phase[q] <= !written_phase[q];
          end
        end
        unreleased[q] <= unreleased[q] + QSZ_W'(push) - QSZ_W'(pop);
      end
    end
  end

  // INTERRUPT ORDER
  logic [7:0] cqe_count;
  logic [7:0] irq_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqe_count <= '0;
      irq_count <= '0;
    end else begin
      cqe_count <= cqe_count + 8'(accept);
      irq_count <= irq_count + 8'(irqev.valid && irqev.ready);
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  // A cover run may take the port stalls out of the environment, and each such trace is also
  // one of the proof's environment.
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
    if (PROMPT) begin
      assume (initial_cycle || rst_n);
      assume (base_ready_in && cqe_ready_in && irq_ready_in);
    end
  end

  // PROPERTIES
  // A CQE goes to the next slot in ring order, with the phase of that pass, and only when
  // the host has released enough slots that it does not land on the head slot.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (accept) begin
        a_cq_exists : assert (int'(accept_cq) < NQ && cqe_wr.addr[HADDR_W-1:15] == '0);
        a_in_order_slot : assert (accept_slot == written_tail[accept_cq]);
        a_not_head_slot : assert (int'(unreleased[accept_cq]) < int'(qstate.cq_size[accept_cq]));
        a_phase_on_wrap : assert (accept_phase == written_phase[accept_cq]);
      end
      a_irq_after_cqe : assert (!irqev.valid || (irq_count < cqe_count));

      // Second pass of CQ 1, and a completion for CQ 0 offered while the host holds every slot
      c_wrap_phase : cover (accept && accept_cq == 3'd1 && !accept_phase);
      c_full_cq :
      cover (cplreq.valid && cplreq.req.sqid == '0 &&
             int'(unreleased[0]) == int'(qstate.cq_size[0]));
    end
  end

endmodule
