// Binds the checkers of the fused lock, abort slots, issue stage, wait list and pairing entries.
bind unv_cmd_lock unv_cmd_lock_chk #(
    .CountW (CountW),
    .BUCKETS(BUCKETS)
) lock_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (take),
    .entry_free(entry_free),
    .take_mask (take_mask),
    .ready     (ready),
    .dec       (dec),
    .in_flight (in_flight)
);

bind unv_cmd_abort unv_cmd_abort_chk #(
    .TargetW(TargetW)
) abort_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arm_valid(arm_valid),
    .arm_ready(arm_ready),
    .arming   (arming),
    .pop_valid(pop_valid),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .state    (state),
    .target   (target),
    .delivered(delivered)
);

bind unv_cmd_issue unv_cmd_issue_chk issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .issue_load   (issue_load),
    .issue_fuse   (issue.fuse),
    .issue_counted(issue_counted),
    .head_blocked (head_blocked),
    .park_write   (park_write),
    .park_first   (park_first),
    .park_second  (park_second),
    .head_take    (head_take),
    .wait_take    (wait_take),
    .wait_free_one(wait_free_one),
    .wait_free_two(wait_free_two),
    .wait_issue   (wait_issue),
    .fail_valid   (fail_valid),
    .fail_ready   (fail_ready),
    .fail_ctx     (fail_ctx),
    .fail_status  (fail_status),
    .fail_dw0     (fail_dw0)
);

bind unv_cmd_wait unv_cmd_wait_chk wait_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid),
    .kind        (kind),
    .hits_entry  (hits_entry),
    .hits_lock   (hits_lock),
    .pending     (pending),
    .result_valid(result_valid),
    .result_ok   (result_ok),
    .matched     (matched),
    .park        (park),
    .park_sel    (park_sel),
    .issue_sel   (issue_sel),
    .fail_sel    (fail_sel),
    .take_sel    (take_sel)
);

bind unv_cmd_pair unv_cmd_pair_chk pair_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid),
    .sqid (sqid),
    .park (park),
    .full (full)
);
