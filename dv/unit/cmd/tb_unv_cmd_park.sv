// Directed cases of the issue stage's wait list: pairs as writers, the kept entry, resets and aborts.
module tb_unv_cmd_park;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  localparam int unsigned NumCtx = 64;
  localparam int unsigned Prompt = 12;  // cycles from the issue stage to the FTL, idle
  localparam logic [NSID_W-1:0] Nsid = 32'd1;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic clear;
  logic clear_next;

  // The unit's clear flop follows the announcement
  always @(posedge clk) clear <= clear_next;
  logic s3_valid;
  unv_cmd_dec_t s3;
  unv_status_t s3_status;
  logic [LBA_W-1:0] s3_elba;
  unv_cand_t s3_cand;
  logic issue_accept;
  logic grant_s3;
  logic [ABORT_SLOTS-1:0] slot_armed;
  logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid;
  logic [ABORT_SLOTS-1:0][15:0] slot_cid;
  unv_cand_t slot_mark;
  unv_cand_t slot_finish;
  logic issue_valid;
  unv_cand_t issue_cand;
  unv_cand_t issue_match;
  unv_cand_t match_hold;
  unv_cand_t wait_cand;
  logic abort_cpl_ready;
  logic flush_take;
  logic cfg_valid;
  logic [CTX_W-1:0] cfg_ctx;
  logic cfg_lba4k;
  logic cfg_pi_en;
  unv_picfg_t cfg_picfg;
  logic ftl_cmd_valid;
  logic [CTX_W-1:0] ftl_cmd_tag;
  logic [NSID_W-1:0] ftl_cmd_nsid;
  logic [LBA_W-1:0] ftl_cmd_slba;
  logic [NLB_W-1:0] ftl_cmd_nlb;
  logic [FTL_OPC_W-1:0] ftl_cmd_opc;
  logic ftl_cmd_fua;
  logic ftl_cmd_pi;
  logic ftl_done_valid;
  logic [CTX_W-1:0] ftl_done_ctx;
  logic cpl_done_valid;
  logic [CTX_W-1:0] cpl_done_ctx;
  unv_status_t cpl_done_status;
  logic fail_valid;
  logic fail_ready;
  logic [CTX_W-1:0] fail_ctx;
  unv_status_t fail_status;
  logic [31:0] fail_dw0;
  logic wq_push;
  unv_cmd_wcmd_t wq_cmd;
  logic busy;
  logic flush_active;
  logic [CTX_W-1:0] flush_ctx;

  unv_cmd_issue #(
      .NUM_CTX (NumCtx),
      .WQ_DEPTH(2)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .clear_next      (clear_next),
      .quiesce         (1'b0),
      .shutdown        (1'b0),
      .cmd_busy        (1'b1),
      .s3_valid        (s3_valid),
      .s3              (s3),
      .s3_status       (s3_status),
      .s3_elba         (s3_elba),
      .s3_cand         (s3_cand),
      .issue_accept    (issue_accept),
      .grant_s3        (grant_s3),
      .slot_armed      (slot_armed),
      .slot_sqid       (slot_sqid),
      .slot_cid        (slot_cid),
      .slot_mark       (slot_mark),
      .slot_finish     (slot_finish),
      .issue_valid     (issue_valid),
      .issue_cand      (issue_cand),
      .issue_match     (issue_match),
      .match_hold      (match_hold),
      .wait_cand       (wait_cand),
      .abort_cpl_valid (1'b0),
      .abort_cpl_ready (abort_cpl_ready),
      .abort_cpl_ctx   ('0),
      .abort_cpl_status(STATUS_OK),
      .abort_cpl_dw0   ('0),
      .pref_valid      (1'b0),
      .pref_head       ('0),
      .intake_idle     (1'b0),
      .flush_take      (flush_take),
      .cfg_valid       (cfg_valid),
      .cfg_ctx         (cfg_ctx),
      .cfg_lba4k       (cfg_lba4k),
      .cfg_pi_en       (cfg_pi_en),
      .cfg_picfg       (cfg_picfg),
      .ftl_cmd_valid   (ftl_cmd_valid),
      .ftl_cmd_ready   (1'b1),
      .ftl_cmd_tag     (ftl_cmd_tag),
      .ftl_cmd_nsid    (ftl_cmd_nsid),
      .ftl_cmd_slba    (ftl_cmd_slba),
      .ftl_cmd_nlb     (ftl_cmd_nlb),
      .ftl_cmd_opc     (ftl_cmd_opc),
      .ftl_cmd_fua     (ftl_cmd_fua),
      .ftl_cmd_pi      (ftl_cmd_pi),
      .ftl_done_valid  (ftl_done_valid),
      .ftl_done_ctx    (ftl_done_ctx),
      .cpl_done_valid  (cpl_done_valid),
      .cpl_done_ctx    (cpl_done_ctx),
      .cpl_done_status (cpl_done_status),
      .fail_valid      (fail_valid),
      .fail_ready      (fail_ready),
      .fail_ctx        (fail_ctx),
      .fail_status     (fail_status),
      .fail_dw0        (fail_dw0),
      .wq_push         (wq_push),
      .wq_cmd          (wq_cmd),
      .wq_free         (2'd2),
      .ret_valid       (1'b0),
      .ret_ctx         ('0),
      .ret_credit      (1'b0),
      .busy            (busy),
      .flush_active    (flush_active),
      .flush_ctx       (flush_ctx)
  );

  // BENCH STATE
  int cycle;
  int errors;
  int checks;
  int issued_at[NumCtx];  // cycle the FTL took it, or -1
  int failed_at[NumCtx];  // cycle the issue stage completed it, or -1
  unv_status_t failed_status[NumCtx];
  int released_at[NumCtx];  // cycle its completion request was released, or -1
  bit held[NumCtx];  // the FTL keeps its completion
  bit completed[NumCtx];
  unv_status_t ftl_status[NumCtx];
  int done_queue[$];
  unv_cmd_dec_t to_send[$];
  unv_cand_t matches_seen;
  unv_cand_t holds_seen;

  // Completion requests the gate would release, one a cycle
  typedef struct {
    int          ctx;
    unv_status_t status;
    int          due;
  } release_t;
  release_t releases[$];

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic unv_cmd_dec_t command(input int ctx, input int sqid, input int cid,
                                           input unv_ftl_op_e opc, input logic [63:0] slba,
                                           input int nlb, input unv_fuse_e fuse = FUSE_NONE);
    unv_cmd_dec_t record;
    record = '0;
    record.ctx = CTX_W'(ctx);
    record.sqid = QID_W'(sqid);
    record.cid = 16'(cid);
    record.nsid = Nsid;
    record.slba = slba;
    record.elba = slba + 64'(nlb);
    record.nlb = NLB_W'(nlb);
    record.opc = opc;
    record.wdata = (opc == FTL_WRITE) || (opc == FTL_COMPARE);
    record.fuse = fuse;
    return record;
  endfunction

  task automatic send(input unv_cmd_dec_t record);
    to_send.push_back(record);
  endtask

  task automatic send_pair(input int compare_ctx, input int sqid, input logic [63:0] slba,
                           input int cid = 0);
    send(command(compare_ctx, sqid, cid, FTL_COMPARE, slba, 7, FUSE_FIRST));
    send(command(compare_ctx + 1, sqid, cid + 1, FTL_WRITE, slba, 7, FUSE_SECOND));
  endtask

  // FTL completion of a tag, and its completion request released a few cycles later
  task automatic complete(input int ctx, input unv_status_t status = STATUS_OK);
    check(issued_at[ctx] >= 0 && !completed[ctx], $sformatf("context %0d not at the FTL", ctx));
    completed[ctx] = 1'b1;
    ftl_status[ctx] = status;
    done_queue.push_back(ctx);
    settle(2);
  endtask

  task automatic wait_for(input string what, input int bound, ref int stamp[NumCtx],
                          input int ctx);
    repeat (bound) begin
      if (stamp[ctx] >= 0) return;
      @(negedge clk);
    end
    check(1'b0, $sformatf("%s: context %0d not seen within %0d cycles", what, ctx, bound));
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Abort slots as unv_cmd_abort presents them: a slot arms, marks the commands in flight,
  // and finishes the cycle after the issue stage reports the match
  task automatic arm(input int slot, input int sqid, input int cid);
    @(negedge clk);
    slot_sqid[slot] = QID_W'(sqid);
    slot_cid[slot] = 16'(cid);
    @(negedge clk);
    slot_armed[slot] = 1'b1;
    slot_mark[slot] = 1'b1;
    @(negedge clk);
    slot_mark[slot] = 1'b0;
  endtask

  task automatic reset_bench();
    @(negedge clk);
    clear_next = 1'b1;
    to_send.delete();
    releases.delete();
    done_queue.delete();
    s3_valid = 1'b0;
    slot_armed = '0;
    @(negedge clk);
    clear_next = 1'b0;
    @(negedge clk);
    foreach (issued_at[c]) begin
      issued_at[c] = -1;
      failed_at[c] = -1;
      released_at[c] = -1;
      held[c] = 1'b1;
      completed[c] = 1'b0;
    end
    matches_seen = '0;
    holds_seen = '0;
    @(negedge clk);
  endtask

  // MONITORS AND DRIVERS
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (s3_valid && issue_accept) begin
        void'(to_send.pop_front());
      end
      if (ftl_cmd_valid) begin
        check(issued_at[ftl_cmd_tag] < 0, $sformatf("context %0d issued twice", ftl_cmd_tag));
        check(failed_at[ftl_cmd_tag] < 0, $sformatf("context %0d issued after its completion",
                                                    ftl_cmd_tag));
        issued_at[ftl_cmd_tag] <= cycle;
      end
      if (fail_valid && fail_ready) begin
        check(failed_at[fail_ctx] < 0, $sformatf("context %0d completed twice", fail_ctx));
        failed_at[fail_ctx] <= cycle;
        failed_status[fail_ctx] <= fail_status;
        releases.push_back('{ctx: int'(fail_ctx), status: fail_status, due: cycle + 3});
      end
      matches_seen |= issue_match;
      holds_seen |= match_hold;
      for (int k = 0; k < ABORT_SLOTS; k++) begin
        slot_finish[k] <= issue_match[k];
        if (issue_match[k]) slot_armed[k] <= 1'b0;
      end
    end
  end

  // Commands the bench does not hold complete at the FTL after a short latency
  always @(negedge clk) begin
    cycle = cycle + 1;
    s3_valid = (to_send.size() != 0) && !clear;
    if (to_send.size() != 0) begin
      s3 = to_send[0];
      s3_elba = to_send[0].elba;
    end

    foreach (issued_at[c]) begin
      if (issued_at[c] >= 0 && !held[c] && !completed[c] && issued_at[c] + 20 <= cycle) begin
        completed[c] = 1'b1;
        ftl_status[c] = STATUS_OK;
        done_queue.push_back(c);
      end
    end
    ftl_done_valid = 1'b0;
    if (done_queue.size() != 0 && !clear) begin
      automatic int c = done_queue.pop_front();
      ftl_done_valid = 1'b1;
      ftl_done_ctx = CTX_W'(c);
      releases.push_back('{ctx: c, status: ftl_status[c], due: cycle + 3});
    end

    cpl_done_valid = 1'b0;
    foreach (releases[i]) begin
      if (releases[i].due <= cycle) begin
        cpl_done_valid = 1'b1;
        cpl_done_ctx = CTX_W'(releases[i].ctx);
        cpl_done_status = releases[i].status;
        released_at[releases[i].ctx] = cycle;
        releases.delete(i);
        break;
      end
    end
  end

  // CASES
  // DR-13: two pairs and a plain write on one range from three SQs, with a write ahead of
  // them held at the FTL. Reads and writes elsewhere must pass while the pairs wait.
  task automatic case_two_pairs();
    int start;
    reset_bench();
    send(command(1, 3, 1, FTL_WRITE, 64'd100, 7));
    send_pair(2, 1, 64'd100);
    send_pair(4, 2, 64'd100);
    send(command(6, 3, 6, FTL_WRITE, 64'd104, 3));
    for (int c = 0; c < 8; c++) begin
      held[20+c] = 1'b0;
      send(command(20 + c, 4, 20 + c, (c % 2 == 0) ? FTL_READ : FTL_WRITE, 64'd5000 + 64'(64 * c),
                   7));
    end
    start = cycle;
    for (int c = 0; c < 8; c++) begin
      wait_for("traffic beside the parked pairs", 100, issued_at, 20 + c);
    end
    check(cycle - start < 100, "other traffic was held behind the pairs");
    settle(200);
    check(issued_at[2] < 0 && issued_at[4] < 0, "a Compare passed the write ahead of it");
    check(issued_at[6] < 0, "the last write passed the pairs");

    complete(1);
    wait_for("first Compare", 50, issued_at, 2);
    settle(100);
    check(issued_at[3] < 0, "first Write issued before its Compare completed");
    check(issued_at[4] < 0, "second Compare issued while the first pair holds the range");
    complete(2);
    wait_for("first Write", 50, issued_at, 3);
    settle(100);
    check(issued_at[4] < 0, "second Compare issued before the first Write completed");
    complete(3);
    wait_for("second Compare", 60, issued_at, 4);
    check(released_at[3] >= 0 && issued_at[4] > released_at[3],
          "second Compare issued before the first Write's release");
    settle(100);
    check(issued_at[6] < 0, "plain write issued inside the second pair");
    complete(4);
    wait_for("second Write", 50, issued_at, 5);
    settle(100);
    check(issued_at[6] < 0, "plain write issued before the second Write completed");
    complete(5);
    wait_for("last write", 60, issued_at, 6);
    check(released_at[5] >= 0 && issued_at[6] > released_at[5],
          "plain write issued before the second Write's release");
    complete(6);
    settle(40);
    check(!busy, "issue stage still busy after the case");
  endtask

  // DR-14: a held range, the wait list full of writes on it and one more at the head, and a
  // second pair's halves delivered behind them. The parked Write of the lock holder must
  // still leave and free the range.
  task automatic case_full_list();
    reset_bench();
    send_pair(2, 1, 64'd200);
    wait_for("holder's Compare", 50, issued_at, 2);
    for (int c = 0; c < WAIT_ENTRIES; c++) begin
      send(command(10 + c, 2, 10 + c, FTL_WRITE, 64'd200 + 64'(c % 4), 3));
    end
    send_pair(30, 2, 64'd900);
    send(command(40, 3, 40, FTL_READ, 64'd7000, 7));
    held[40] = 1'b0;
    settle(200);
    check(dut.u_wait.used == WAIT_ENTRIES, $sformatf("%0d list entries used, expected all %0d",
                                                     dut.u_wait.used, WAIT_ENTRIES));
    check(issue_valid && dut.issue.ctx == 10 + WAIT_ENTRIES - 1,
          "the last write does not wait at the head");
    check(issued_at[30] < 0 && issued_at[40] < 0, "a command passed the full list's head");
    complete(2);
    wait_for("holder's Write", 60, issued_at, 3);
    complete(3);
    for (int c = 0; c < WAIT_ENTRIES; c++) begin
      wait_for("write behind the holder", 80, issued_at, 10 + c);
      complete(10 + c);
    end
    for (int c = 1; c < WAIT_ENTRIES; c++) begin
      check(issued_at[10+c] > issued_at[10+c-1], "overlapping writes left out of order");
    end
    wait_for("second pair's Compare", 100, issued_at, 30);
    wait_for("read behind them", 100, issued_at, 40);
    complete(30);
    wait_for("second pair's Write", 60, issued_at, 31);
    complete(31);
    settle(60);
    check(!busy, "issue stage still busy after the case");
  endtask

  // The entry kept for a pair's Write: with one entry free, a Compare waits at the head, and
  // it parks only once two are free
  task automatic case_kept_entry();
    reset_bench();
    send_pair(2, 1, 64'd300);
    wait_for("holder's Compare", 50, issued_at, 2);
    for (int c = 0; c < WAIT_ENTRIES - 2; c++) begin
      send(command(10 + c, 2, 10 + c, FTL_WRITE, 64'd300, 3));
    end
    send(command(1, 3, 1, FTL_WRITE, 64'd2000, 7));
    send_pair(30, 3, 64'd2000);
    settle(150);
    check(dut.u_wait.used == WAIT_ENTRIES - 1, "list not at one free entry");
    check(issue_valid && dut.issue.ctx == 30, "the Compare is not waiting at the head");
    check($countones(dut.u_lock.valid) == 1, "the waiting Compare took a lock entry");
    complete(2);
    wait_for("holder's Write", 60, issued_at, 3);
    settle(10);
    check(!issue_valid || dut.issue.ctx != 30, "the Compare still waits with two entries free");
    complete(1);
    wait_for("second Compare", 80, issued_at, 30);
    complete(30);
    wait_for("second Write", 60, issued_at, 31);
    complete(31);
    complete(3);
    for (int c = 0; c < WAIT_ENTRIES - 2; c++) begin
      wait_for("write behind the holder", 80, issued_at, 10 + c);
      complete(10 + c);
    end
    settle(60);
    check(!busy, "issue stage still busy after the case");
  endtask

  // A reset with parked commands of every kind clears them without a completion, and the
  // ranges they held are free afterwards
  task automatic case_reset();
    reset_bench();
    send(command(1, 3, 1, FTL_WRITE, 64'd400, 7));
    send_pair(2, 1, 64'd400);
    send_pair(4, 2, 64'd400);
    send(command(6, 3, 6, FTL_WRITE, 64'd402, 1));
    settle(100);
    complete(1);
    wait_for("first Compare", 50, issued_at, 2);
    settle(50);
    check(dut.u_wait.used >= 4, "too few commands parked before the reset");
    reset_bench();
    settle(20);
    check(!busy && dut.u_wait.valid == '0 && dut.u_lock.valid == '0,
          "something survived the reset");
    check(releases.size() == 0 && !fail_valid, "a completion followed the reset");
    for (int c = 0; c < NumCtx; c++) check(failed_at[c] < 0, "a parked command completed at reset");
    send(command(8, 1, 8, FTL_WRITE, 64'd400, 7));
    send_pair(10, 2, 64'd400);
    held[8] = 1'b0;
    held[10] = 1'b0;
    held[11] = 1'b0;
    wait_for("write after the reset", 40, issued_at, 8);
    wait_for("pair after the reset", 120, issued_at, 11);
    settle(60);
    check(!busy, "issue stage still busy after the case");
  endtask

  // DR-18: aborts of a parked Write, of a parked Compare before its lock entry and of one
  // waiting for earlier writes with its entry
  task automatic case_abort();
    reset_bench();
    send_pair(2, 1, 64'd500);
    wait_for("holder's Compare", 50, issued_at, 2);
    send(command(10, 3, 16'h55, FTL_WRITE, 64'd503, 1));
    send_pair(12, 4, 64'd500, 16'h60);
    settle(60);
    check(dut.u_wait.used == 4, "the Write and the second pair are not parked");

    // the parked Write, with its answer held back a while
    arm(0, 3, 16'h55);
    wait_for("aborted Write", 20, failed_at, 10);
    check(failed_status[10] == mk_status(SCT_GENERIC, SC_ABORT_REQUESTED),
          "parked Write not completed with 0/07h");
    check(matches_seen[0], "the slot saw no match for the parked Write");
    check(holds_seen[0], "a parked match did not hold its slot against the time-out");

    // the second pair's Compare, parked before its lock entry
    arm(1, 4, 16'h60);
    wait_for("aborted Compare", 20, failed_at, 12);
    check(failed_status[12] == mk_status(SCT_GENERIC, SC_ABORT_REQUESTED),
          "parked Compare not completed with 0/07h");
    wait_for("its Write", 40, failed_at, 13);
    check(failed_status[13] == mk_status(SCT_GENERIC, SC_FUSED_FAILED),
          "the aborted Compare's Write not completed with 0/09h");
    check(matches_seen[1], "the slot saw no match for the parked Compare");
    complete(2);
    wait_for("holder's Write", 60, issued_at, 3);
    complete(3);
    settle(40);

    // a Compare holding its entry and waiting for an earlier write
    send(command(20, 2, 20, FTL_WRITE, 64'd600, 7));
    send_pair(22, 5, 64'd600, 16'h70);
    settle(60);
    check(dut.u_lock.valid != '0 && issued_at[22] < 0, "the Compare does not drain with its entry");
    arm(2, 5, 16'h70);
    wait_for("aborted draining Compare", 20, failed_at, 22);
    wait_for("its Write", 40, failed_at, 23);
    check(failed_status[23] == mk_status(SCT_GENERIC, SC_FUSED_FAILED),
          "the draining Compare's Write not completed with 0/09h");
    wait_for("the Write's release", 20, released_at, 23);
    settle(5);
    check(dut.u_lock.valid == '0, "the aborted pair's lock entry was not released");
    send(command(24, 2, 24, FTL_WRITE, 64'd600, 7));
    held[24] = 1'b0;
    wait_for("write on the freed range", 30, issued_at, 24);
    complete(20);
    settle(60);
    foreach (issued_at[c]) begin
      if (c inside {10, 12, 13, 22, 23}) check(issued_at[c] < 0, "an aborted command was issued");
    end
    check(!busy, "issue stage still busy after the case");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear_next = 1'b0;
    cycle = 0;
    s3_valid = 1'b0;
    s3 = '0;
    s3_status = STATUS_OK;
    s3_elba = '0;
    s3_cand = '0;
    slot_armed = '0;
    slot_sqid = '0;
    slot_cid = '0;
    slot_mark = '0;
    slot_finish = '0;
    ftl_done_valid = 1'b0;
    ftl_done_ctx = '0;
    cpl_done_valid = 1'b0;
    cpl_done_ctx = '0;
    cpl_done_status = STATUS_OK;
    fail_ready = 1'b1;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    case_two_pairs();
    case_full_list();
    case_kept_entry();
    case_reset();
    case_abort();
    $display("park: %0d checks", checks);
    if (errors == 0 && checks > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
