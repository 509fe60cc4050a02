bind unv_xlat unv_xlat_chk #(
    .TAG_W(LTAG_W)
) xlat_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (ctrl.clear),
    .xreq_valid  (xreq.valid),
    .xreq_ready  (xreq.ready),
    .seg_valid   (seg.valid),
    .seg_ready   (seg.ready),
    .seg_ctx     (seg.ctx),
    .seg_haddr   (seg.haddr),
    .seg_len     (seg.len),
    .seg_boff    (seg.boff),
    .seg_last    (seg.last),
    .seg_err     (seg.err),
    .rd_req_valid(rd.req_valid),
    .rd_req_ready(rd.req_ready),
    .rd_req_addr (rd.req_addr),
    .rd_req_len  (rd.req_len),
    .rd_req_tag  (rd.req_tag),
    .rd_rsp_valid(rd.rsp_valid),
    .rd_rsp_tag  (rd.rsp_tag),
    .rd_rsp_last (rd.rsp_last)
);
