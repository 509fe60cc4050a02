// Binds the checkers of the fused lock, abort slots, issue stage and pairing entries.
bind unv_cmd_lock unv_cmd_lock_chk #(
    .CountW (CountW),
    .BUCKETS(BUCKETS)
) lock_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (take),
    .entry_free(entry_free),
    .bind_valid(bind_valid),
    .cancel    (cancel),
    .valid     (valid),
    .last_index(last_index),
    .query_mask(query_mask),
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
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .issue_load      (issue_load),
    .issue_hold      (issue_hold),
    .hold_issue      (hold_issue),
    .issue_fuse      (issue.fuse),
    .issue_counted   (issue_counted),
    .lock_overlap    (lock_overlap),
    .lock_drained    (lock_drained),
    .lock_drain_state(lock_state == LOCK_DRAIN),
    .hold_await      (hold_state == HOLD_AWAIT),
    .fail_valid      (fail_valid),
    .fail_ready      (fail_ready),
    .fail_ctx        (fail_ctx),
    .fail_status     (fail_status),
    .fail_dw0        (fail_dw0)
);

bind unv_cmd_pair unv_cmd_pair_chk pair_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid),
    .sqid (sqid),
    .park (park),
    .full (full)
);
