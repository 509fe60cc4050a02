bind unv_top unv_handoff_chk #(
    .NQ(NUM_IOQ + 1),
    .NUM_CTX(NUM_CTX)
) handoff_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_next(ctrl.clear_next),
    .sq_valid(qstate.sq_valid),
    .sq_size(qstate.sq_size),
    .sq_fhead(qstate.sq_fhead),
    .sq_head(qstate.sq_head),
    .sqe_valid(sqe.valid),
    .sqe_ready(sqe.ready),
    .sqe_sqid(sqe.sqid),
    .ctx_free(sqe.ctx_free),
    .req_valid(cplreq.valid),
    .req_ready(cplreq.ready),
    .req_ctx(cplreq.req.ctx),
    .req_sqid(cplreq.req.sqid),
    .done_valid(cplreq.done_valid),
    .done_ctx(cplreq.done_ctx)
);
