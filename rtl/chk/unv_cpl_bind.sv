bind unv_cpl unv_cpl_chk #(
    .NQ(NQ)
) cpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(ctrl.clear),
    .take(s2_advance && s2_take),
    .take_cq(QID_W'(s2.cq)),
    .take_tail_next(s2_tail_next),
    .take_phase(s2_phase),
    .cq_head(qstate.cq_head),
    .cq_tail(qstate.cq_tail),
    .cq_phase(qstate.cq_phase),
    .cq_valid(qstate.cq_valid),
    .cqe_valid(cqe_wr.valid),
    .cqe_ready(cqe_wr.ready),
    .cqe_addr(cqe_wr.addr),
    .cqe_data(cqe_wr.data),
    .irq_valid(irqev.valid),
    .irq_ready(irqev.ready),
    .irq_cqid(irqev.cqid),
    .base_valid(cq_base.req_valid),
    .base_ready(cq_base.req_ready),
    .base_qid(cq_base.req_qid),
    .done_valid(cplreq.done_valid)
);
