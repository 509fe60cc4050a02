bind unv_cpl_write unv_cpl_write_chk #(
    .IRQ_DEPTH(IrqDepth),
    .IrqCountW($bits(irq_count))
) write_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .slot_valid(slot_valid),
    .slot_room(slot_room),
    .out_direct(out_direct),
    .out_empty(out_empty),
    .base_pop(base_pop),
    .base_empty(base_empty),
    .cqe_load(cqe_load),
    .cqe_slot(cqe_next.tail[7:0]),
    .cqe_valid(cqe_wr.valid),
    .cqe_ready(cqe_wr.ready),
    .cqe_addr(cqe_wr.addr),
    .irq_count(irq_count)
);
