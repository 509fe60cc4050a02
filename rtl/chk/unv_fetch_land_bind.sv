bind unv_fetch_land unv_fetch_land_chk #(
    .TagW (TagW),
    .LandW(LandW)
) land_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .tag_alloc(tag_alloc),
    .tag_free(tag_free),
    .beat_valid(beat_valid),
    .beat_tag(beat_tag),
    .land_we(beat_valid && !beat_err),
    .land_waddr(land_waddr),
    .beat_land(tags[beat_tag].land),
    .beat_count(tags[beat_tag].count),
    .land_raddr(land_raddr),
    .head_land(head_tag.land),
    .deliver_index(deliver_index),
    .drop(drop),
    .deliver_step(deliver_step),
    .deliver_half(deliver_half),
    .half_valid(half_valid),
    .half_second(half_second),
    .sqe_building(sqe_building)
);
