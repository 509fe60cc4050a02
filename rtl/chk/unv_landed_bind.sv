// Only the whole controller keeps the landing rule; the buffer's own testbench reads at random
bind unv_buf unv_landed_chk #(
    .NUM_PORTS  (NumPorts),
    .NUM_TARGETS(NumTargets),
    .ROW_W      (BankAddrW),
    .NUM_SLOTS  (NumSlots)
) u_landed_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .src_valid   (src_rd.req_valid),
    .src_ready   (src_rd.req_ready),
    .src_pi      (src_rd.req_pi),
    .src_addr    (src_rd.req_addr),
    .egr_valid   (egr_rd.req_valid),
    .egr_ready   (egr_rd.req_ready),
    .egr_pi      (egr_rd.req_pi),
    .egr_addr    (egr_rd.req_addr),
    .egr_pi_valid(egr_pi_rd.req_valid),
    .egr_pi_ready(egr_pi_rd.req_ready),
    .egr_pi_addr (egr_pi_rd.req_addr),
    .slot_write  (slot_write),
    .slot_older  (slot_older),
    .push_slot   (push_slot),
    .merge_valid (merge_valid),
    .merge_row   (merge_row)
);
