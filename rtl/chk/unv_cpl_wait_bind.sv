bind unv_cpl_wait unv_cpl_wait_chk #(
    .NQ  (NQ),
    .CqW (CqW),
    .CtxW(CtxW)
) wait_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .waiters(waiters),
    .inflight(inflight),
    .full(full),
    .list_head(list_head),
    .pick_hot(pick_hot_q),
    .pick_cq(pick_cq_q),
    .pick_head(pick_head),
    .pop_start(pop_start)
);
