bind unv_arb unv_arb_chk #(
    .NQ(NQ)
) arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(ctrl.clear),
    .run(ctrl.run),
    .quiesce(ctrl.quiesce),
    .shutdown(ctrl.shutdown),
    .grant_valid(grant.valid),
    .grant_ready(grant.ready),
    .grant_qid(grant.qid),
    .grant_reserve(grant.reserve),
    .done_valid(grant.done_valid),
    .done_qid(grant.done_qid),
    .load_grant(load_grant),
    .win_qid(win_qid),
    .sq0_wins(sq0_wins_q)
);
