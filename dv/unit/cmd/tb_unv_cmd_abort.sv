// Random test of the abort slots against a reference model of the SQ positions they watch.
module tb_unv_cmd_abort;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  localparam int unsigned NumQ = 5;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic clear;
  logic arm_valid;
  logic arm_ready;
  logic [CTX_W-1:0] arm_ctx;
  logic [15:0] arm_sqid;
  logic [15:0] arm_cid;
  logic [1:0] arm_queued;
  logic arming;
  logic [NumQ-1:0] sq_valid;
  logic [NumQ-1:0][QSZ_W-1:0] sq_tail;
  logic [NumQ-1:0][QSZ_W-1:0] sq_head;
  logic [NumQ-1:0][QSZ_W-1:0] sq_size;
  logic pop_valid;
  logic [QID_W-1:0] pop_sqid;
  logic [ABORT_SLOTS-1:0] pop_cand;
  logic [ABORT_SLOTS-1:0] armed;
  logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid;
  logic [ABORT_SLOTS-1:0][15:0] slot_cid;
  logic [ABORT_SLOTS-1:0] mark;
  logic [ABORT_SLOTS-1:0] match;
  logic [ABORT_SLOTS-1:0] cand_live;
  logic [ABORT_SLOTS-1:0] hold;
  logic [ABORT_SLOTS-1:0] finish;
  logic cpl_valid;
  logic cpl_ready;
  logic [CTX_W-1:0] cpl_ctx;
  unv_status_t cpl_status;
  logic [31:0] cpl_dw0;

  unv_cmd_abort #(
      .NQ(NumQ)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .arm_valid (arm_valid),
      .arm_ready (arm_ready),
      .arm_ctx   (arm_ctx),
      .arm_sqid  (arm_sqid),
      .arm_cid   (arm_cid),
      .arm_queued(arm_queued),
      .arming    (arming),
      .sq_valid  (sq_valid),
      .sq_tail   (sq_tail),
      .sq_head   (sq_head),
      .sq_size   (sq_size),
      .pop_valid (pop_valid),
      .pop_sqid  (pop_sqid),
      .pop_cand  (pop_cand),
      .armed     (armed),
      .slot_sqid (slot_sqid),
      .slot_cid  (slot_cid),
      .mark      (mark),
      .match     (match),
      .cand_live (cand_live),
      .hold      (hold),
      .finish    (finish),
      .cpl_valid (cpl_valid),
      .cpl_ready (cpl_ready),
      .cpl_ctx   (cpl_ctx),
      .cpl_status(cpl_status),
      .cpl_dw0   (cpl_dw0)
  );

  // REFERENCE MODEL
  // Each SQ is a stream of positions. The bench knows how many SQEs of each SQ are still in
  // the SQ or in the intake FIFO, so it knows which positions come before an armed tail.
  typedef struct {
    bit          used;
    bit          active;  // counting and matching
    int          sqid;
    logic [15:0] cid;
    logic [9:0]  ctx;
    int          remaining;  // SQEs before the tail not yet delivered
    int          live;  // delivered candidates not yet issued
    bit          result_known;
    bit          aborted;
  } slot_t;

  typedef struct {
    int  slot;
    int  sqid;
    int  lifetime;
    bit  will_match;
  } token_t;

  typedef struct {
    logic [9:0]  ctx;
    int          slot;  // -1 for an answer given at once
    bit          limit;
    bit          not_aborted;
  } answer_t;

  slot_t slots[ABORT_SLOTS];
  token_t tokens[$];
  answer_t answers[$];
  int waiting[NumQ];  // SQEs written but not delivered
  int cycle;
  int errors;
  int checks;
  int aborted_count;
  int not_aborted_count;
  int limit_count;
  int seed;
  int max_cycles;
  int next_ctx;
  bit [NumQ-1:0] head_step;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int free_slot_model();
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      if (!slots[k].used) return k;
    end
    return -1;
  endfunction

  // TIME-OUT CASES
  // An Abort whose SQ keeps commands unfetched, taken at cycle zero of its case
  task automatic arm_unfetched(input int q, input logic [9:0] ctx);
    @(negedge clk);
    sq_tail[q] = sq_head[q] + 16'd5;
    arm_valid = 1'b1;
    arm_sqid = 16'(q);
    arm_cid = 16'h1234;
    arm_ctx = ctx;
    arm_queued = '0;
    #1 check(arm_ready, "the Abort was not taken");
    @(negedge clk);
    arm_valid = 1'b0;
  endtask

  // Cycles from the Abort's intake to its answer, or -1 within the limit
  task automatic answer_after(input int limit, output int waited, output logic [31:0] dw0);
    waited = -1;
    for (int c = 1; c <= limit; c++) begin
      #1;
      if (cpl_valid) begin
        waited = c;
        dw0 = cpl_dw0;
        check(cpl_status == STATUS_OK, "time-out answer status not success");
        @(negedge clk);
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic timeout_cases();
    int waited;
    logic [31:0] dw0;
    int slot;

    // Nothing fetched: the slot gives up after ABORT_TIMEOUT cycles and reports 1
    arm_unfetched(1, 10'd100);
    answer_after(ABORT_TIMEOUT + 16, waited, dw0);
    check(waited >= ABORT_TIMEOUT - 1 && waited <= ABORT_TIMEOUT + 4,
          $sformatf("time-out answer after %0d cycles, expected about %0d", waited, ABORT_TIMEOUT));
    check(dw0 == 32'd1, "time-out answer does not report the command as not aborted");
    $display("MEASURE abort time-out answer %0d cycles after the Abort was taken", waited);
    repeat (2) @(negedge clk);
    check(dut.state == '0, "slot not freed after its time-out");

    // A parked match holds the slot past its time-out, and then wins
    arm_unfetched(2, 10'd101);
    slot = 0;
    repeat (ABORT_TIMEOUT - 10) @(negedge clk);
    hold[slot] = 1'b1;
    repeat (40) begin
      #1 check(!cpl_valid, "the slot timed out under a held match");
      @(negedge clk);
    end
    match[slot] = 1'b1;
    hold[slot] = 1'b0;
    @(negedge clk);
    match[slot] = 1'b0;
    answer_after(16, waited, dw0);
    check(waited > 0 && dw0 == 32'd0, "the held match did not win over the time-out");

    // A command delivered before the time-out still matches
    arm_unfetched(3, 10'd102);
    repeat (1000) @(negedge clk);
    match[0] = 1'b1;
    @(negedge clk);
    match[0] = 1'b0;
    answer_after(16, waited, dw0);
    check(waited > 0 && dw0 == 32'd0, "a match before the time-out did not abort");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 30000;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    {arm_valid, pop_valid, match, cand_live, hold} = '0;
    {arm_ctx, arm_sqid, arm_cid, arm_queued, pop_sqid} = '0;
    cpl_ready = 1'b1;
    sq_valid = '1;
    sq_valid[0] = 1'b1;
    sq_valid[4] = 1'b0;  // never created
    for (int q = 0; q < NumQ; q++) begin
      sq_size[q] = 16'd31;
      sq_head[q] = 16'($urandom_range(0, 31));
      sq_tail[q] = sq_head[q];
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("timeout_case")) begin
      timeout_cases();
      $display("abort time-out: %0d checks", checks);
      if (errors == 0 && checks > 8) $display("TEST PASSED");
      else begin
        $display("TEST FAILED (%0d errors)", errors);
        $fatal(1);
      end
      $finish;
    end

    for (cycle = 0; cycle < max_cycles; cycle++) begin
      @(negedge clk);
      {arm_valid, pop_valid, match} = '0;

      // The delivered head moves the cycle after a delivery
      for (int q = 0; q < NumQ; q++) begin
        if (head_step[q]) sq_head[q] = (sq_head[q] == sq_size[q]) ? '0 : sq_head[q] + 16'd1;
      end
      head_step = '0;

      cpl_ready = ($urandom_range(0, 3) != 0);

      // Model slots settle: a match or the last candidate gone
      for (int k = 0; k < ABORT_SLOTS; k++) begin
        if (slots[k].used && slots[k].active) begin
          if (slots[k].remaining == 0 && slots[k].live == 0 && !slots[k].result_known) begin
            slots[k].result_known = 1'b1;
            slots[k].aborted = 1'b0;
          end
        end
      end

      // Slot view against the model
      for (int k = 0; k < ABORT_SLOTS; k++) begin
        if (dut.state[k] == 2'd2) begin
          check(slots[k].used, $sformatf("slot %0d active in the design only", k));
          check(slot_sqid[k] == QID_W'(slots[k].sqid) && slot_cid[k] == slots[k].cid,
                $sformatf("slot %0d identity", k));
        end
      end

      // The host writes SQEs
      if ($urandom_range(0, 2) == 0) begin
        automatic int q = $urandom_range(1, 3);
        if (waiting[q] < 20) begin
          waiting[q]++;
          sq_tail[q] = (sq_tail[q] == sq_size[q]) ? '0 : sq_tail[q] + 16'd1;
        end
      end

      // Deliveries, never while a slot arms
      if (!arming && $urandom_range(0, 1) == 0) begin
        automatic int q = $urandom_range(1, 3);
        if (waiting[q] > 0) begin
          pop_valid = 1'b1;
          pop_sqid = QID_W'(q);
          #1;
          for (int k = 0; k < ABORT_SLOTS; k++) begin
            bit expect_cand;
            expect_cand = slots[k].used && slots[k].active && !slots[k].result_known
                && slots[k].sqid == q && slots[k].remaining > 0;
            check(pop_cand[k] == expect_cand,
                  $sformatf("slot %0d candidate %b, expected %b", k, pop_cand[k], expect_cand));
            if (slots[k].used && slots[k].active && slots[k].sqid == q
                && slots[k].remaining > 0) begin
              token_t token;
              slots[k].remaining--;
              if (!slots[k].result_known) begin
                token.slot = k;
                token.sqid = q;
                token.lifetime = $urandom_range(1, 12);
                token.will_match = ($urandom_range(0, 9) == 0);
                slots[k].live++;
                tokens.push_back(token);
              end
            end
          end
          waiting[q]--;
          head_step[q] = 1'b1;
        end
      end

      // Candidates travel to issue; one may match there
      cand_live = '0;
      for (int i = tokens.size() - 1; i >= 0; i--) begin
        tokens[i].lifetime--;
        if (tokens[i].lifetime <= 0) begin
          automatic int k = tokens[i].slot;
          bit hit;
          hit = tokens[i].will_match && slots[k].used && !slots[k].result_known;
          slots[k].live--;
          tokens.delete(i);
          if (hit) begin
            match[k] = 1'b1;
            slots[k].result_known = 1'b1;
            slots[k].aborted = 1'b1;
          end
        end
      end
      // A settled slot takes no more matches, and its candidates are forgotten
      for (int i = tokens.size() - 1; i >= 0; i--) begin
        if (slots[tokens[i].slot].result_known) begin
          slots[tokens[i].slot].live--;
          tokens.delete(i);
        end
      end
      foreach (tokens[i]) cand_live[tokens[i].slot] = 1'b1;

      // An Abort arrives
      if (!pop_valid && arm_ready && $urandom_range(0, 5) == 0) begin
        automatic int q = $urandom_range(0, 4);
        automatic int k = free_slot_model();
        answer_t answer;
        arm_valid = 1'b1;
        arm_sqid = 16'(q);
        arm_cid = 16'($urandom);
        arm_ctx = 10'(next_ctx++);
        arm_queued = '0;
        answer.ctx = arm_ctx;
        answer.slot = -1;
        answer.limit = 1'b0;
        answer.not_aborted = 1'b1;
        if (q == 0 || q == 4) begin
          answers.push_back(answer);
        end else if (k < 0) begin
          answer.limit = 1'b1;
          answers.push_back(answer);
        end else begin
          slots[k] = '{used: 1'b1, active: 1'b1, sqid: q, cid: arm_cid, ctx: arm_ctx,
                       remaining: waiting[q], live: 0, result_known: 1'b0, aborted: 1'b0};
          answer.slot = k;
          answers.push_back(answer);
        end
      end

      // Answers taken this cycle
      #1;
      if (cpl_valid && cpl_ready) begin
        begin
          automatic int found = -1;
          foreach (answers[i]) begin
            if (answers[i].ctx == cpl_ctx) found = i;
          end
          check(found >= 0, $sformatf("answer for context %0d not expected", cpl_ctx));
          if (found >= 0) begin
            if (answers[found].slot >= 0) begin
              check(slots[answers[found].slot].result_known, "answer before the slot settled");
              answers[found].not_aborted = !slots[answers[found].slot].aborted;
              slots[answers[found].slot].used = 1'b0;
            end
            if (answers[found].limit) begin
              check(cpl_status.sct == SCT_CMD_SPECIFIC && cpl_status.sc == 8'h03,
                    "limit answer status");
              limit_count++;
            end else begin
              check(cpl_status == STATUS_OK, "abort status not success");
              check(cpl_dw0 == 32'(answers[found].not_aborted),
                    $sformatf("ctx %0d dw0 %0h, expected %0d", cpl_ctx, cpl_dw0,
                              answers[found].not_aborted));
              if (answers[found].not_aborted) not_aborted_count++;
              else aborted_count++;
            end
            answers.delete(found);
          end
        end
      end
      @(posedge clk);
    end

    $display("abort: %0d checks, %0d aborted, %0d not aborted, %0d over the limit", checks,
             aborted_count, not_aborted_count, limit_count);
    if (errors == 0 && aborted_count > 10 && not_aborted_count > 10 && limit_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
