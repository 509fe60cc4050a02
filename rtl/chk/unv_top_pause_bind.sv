bind unv_top unv_top_pause_chk #(
    .NUM_CTX(NUM_CTX)
) top_pause_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ftl_abort_req(ftl_abort_req),
    .ftl_abort_ack(ftl_abort_ack),
    .pause_valid(ftl_rd_pause_valid),
    .pause_ready(ftl_rd_pause_ready),
    .pause_tag(ftl_rd_pause_tag),
    .pause_on(ftl_rd_pause_on),
    .rd_tvalid(ftl_rd_tvalid),
    .rd_tready(ftl_rd_tready),
    .rd_tid(ftl_rd_tid),
    .rd_tlast(ftl_rd_tlast)
);
