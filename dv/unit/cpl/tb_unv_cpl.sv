// Unit testbench of the completion unit against a CQ model written from the interfaces.
module tb_unv_cpl;
  import unv_pkg::*;

  localparam int Queues = 5;
  localparam int Contexts = 16;
  localparam int CqCount = 4;
  localparam int RandomCompletions = 3000;
  localparam int LatencyMax = 5;  // accept 1, CQ slot 2, address 2
  localparam int LatencyKnown = 3;  // the CQ base already fetched
  int   hint_pct = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  unv_ctrl_if ctrl ();
  unv_qstate_if #(.NQ(Queues)) qstate ();
  unv_qbase_if cq_base ();
  unv_cplreq_if cplreq ();
  unv_hwr_if cqe_wr ();
  unv_irqev_if irqev ();

  unv_cpl #(
      .NQ     (Queues),
      .NUM_CTX(Contexts)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl.unit),
      .qstate (qstate.cpl),
      .cq_base(cq_base.client),
      .cplreq (cplreq.cpl),
      .cqe_wr (cqe_wr.client),
      .irqev  (irqev.cpl)
  );

  // CONFIGURATION
  // CQ 1 has two entries and is shared by SQs 1 and 2, CQ 2 has 16 entries, and CQ 3 has 300
  // entries on a base whose page number carries once the tail passes 255.
  int unsigned cq_entries[CqCount] = '{4, 2, 16, 300};
  int unsigned sq_to_cq[Queues] = '{0, 1, 1, 2, 3};
  logic [63:0] cq_base_addr[CqCount];
  logic [7:0] cq_vec[CqCount];
  logic cq_int_en[CqCount];
  logic [15:0] sq_head_value[Queues];

  // RUN CONTROL
  int seed = 1;
  longint max_cycles = 2000000;
  longint cycle = 0;
  int errors = 0;
  int wr_ready_pct = 70;
  int irq_ready_pct = 80;
  int base_ready_pct = 80;
  bit wr_hold = 1'b0;
  bit base_fast = 1'b0;
  bit clearing = 1'b0;
  int send_pct = 85;
  bit host_stall[CqCount];

  // MODEL STATE
  typedef struct {
    int ctx;
    int sqid;
    logic [15:0] cid;
    unv_status_t status;
    logic [31:0] dw0;
    logic [31:0] dw1;
  } cpl_t;

  cpl_t send_queue[$];
  cpl_t expect_cq[CqCount][$];
  int model_tail[CqCount];
  bit model_phase[CqCount];
  int host_head[CqCount];  // next slot the host reads
  bit host_phase[CqCount];
  int rung_head[CqCount];  // head last written to the doorbell
  int unreleased[CqCount];  // CQEs written and not yet released by a head doorbell
  bit slot_written[CqCount][300];
  bit slot_phase[CqCount][300];
  bit ctx_busy[Contexts];
  int done_expect[$];
  int irq_expect[$];
  int granted_open[Queues];  // granted commands without a completion sent
  int granted_total[Queues];
  int completed_total[Queues];
  int sent_count = 0;
  int written_count = 0;
  int written_per_cq[CqCount];

  // CLOCK AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog expired");
    end
  end

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // BASE ADDRESS RESPONDER
  logic [QID_W-1:0] base_pending[$];
  int base_delay = 0;

  always @(posedge clk) begin
    cq_base.rsp_valid <= 1'b0;
    if (cq_base.req_valid && cq_base.req_ready) begin
      base_pending.push_back(cq_base.req_qid);
    end
    if (base_pending.size() != 0 && base_delay == 0) begin
      logic [QID_W-1:0] q;
      q = base_pending.pop_front();
      cq_base.rsp_valid <= 1'b1;
      cq_base.rsp_base  <= (int'(q) < CqCount) ? cq_base_addr[q] : 64'hDEAD_0000;
      base_delay = base_fast ? 0 : $urandom % 3;
    end else if (base_delay != 0) begin
      base_delay--;
    end
    cq_base.req_ready <= chance(base_ready_pct);
    if (clearing) begin
      base_pending.delete();
      cq_base.rsp_valid <= 1'b0;
    end
  end

  // COMPLETION DRIVER
  always @(posedge clk) begin
    if (cplreq.valid && cplreq.ready) begin
      cpl_t c;
      c.ctx = int'(cplreq.req.ctx);
      c.sqid = int'(cplreq.req.sqid);
      c.cid = cplreq.req.cid;
      c.status = cplreq.req.status;
      c.dw0 = cplreq.req.dw0;
      c.dw1 = cplreq.req.dw1;
      expect_cq[sq_to_cq[c.sqid]].push_back(c);
      cplreq.valid <= 1'b0;
    end
    cplreq.pre_valid <= chance(hint_pct);
    cplreq.pre_sqid  <= QID_W'($urandom % Queues);
    if (clearing) begin
      cplreq.valid <= 1'b0;
    end else if ((!cplreq.valid || cplreq.ready) && send_queue.size() != 0 && chance(
            send_pct
        )) begin
      cpl_t c;
      c = send_queue.pop_front();
      cplreq.valid <= 1'b1;
      cplreq.req.ctx <= CTX_W'(c.ctx);
      cplreq.req.sqid <= QID_W'(c.sqid);
      cplreq.req.cid <= c.cid;
      cplreq.req.status <= c.status;
      cplreq.req.dw0 <= c.dw0;
      cplreq.req.dw1 <= c.dw1;
    end
  end

  // CQE WRITE CHECKER
  always @(posedge clk) begin
    if (cqe_wr.valid && cqe_wr.ready) begin
      unv_cqe_t cqe;
      int cq;
      int slot;
      cpl_t exp;
      cqe = unv_cqe_t'(cqe_wr.data);
      cq  = -1;
      for (int c = 0; c < CqCount; c++) begin
        if (cqe_wr.addr >= cq_base_addr[c]
            && cqe_wr.addr < cq_base_addr[c] + 16 * cq_entries[c]) begin
          cq = c;
        end
      end
      if (cq < 0) begin
        $error("CQE written outside every CQ at %h", cqe_wr.addr);
        errors++;
      end else if (expect_cq[cq].size() == 0) begin
        $error("CQE to CQ %0d with no completion outstanding", cq);
        errors++;
      end else begin
        slot = int'((cqe_wr.addr - cq_base_addr[cq]) >> 4);
        exp  = expect_cq[cq].pop_front();
        if (cqe_wr.addr[3:0] != 4'h0 || cqe_wr.len != 5'd16) begin
          $error("CQE address %h or length %0d malformed", cqe_wr.addr, cqe_wr.len);
          errors++;
        end
        if (slot != model_tail[cq]) begin
          $error("CQ %0d: CQE in slot %0d, model tail %0d", cq, slot, model_tail[cq]);
          errors++;
        end
        if (cqe.phase != model_phase[cq]) begin
          $error("CQ %0d slot %0d: phase %0b, expected %0b", cq, slot, cqe.phase, model_phase[cq]);
          errors++;
        end
        if (unreleased[cq] + 1 > int'(cq_entries[cq]) - 1) begin
          $error("CQ %0d: CQE in slot %0d lands on the head slot (head %0d)", cq, slot,
                 rung_head[cq]);
          errors++;
        end
        if (cqe.cid != exp.cid || int'(cqe.sqid) != exp.sqid || cqe.dw0 != exp.dw0
            || cqe.dw1 != exp.dw1 || cqe.status != exp.status) begin
          $error("CQ %0d slot %0d: fields differ (cid %h/%h sqid %0d/%0d dw0 %h/%h)", cq, slot,
                 cqe.cid, exp.cid, cqe.sqid, exp.sqid, cqe.dw0, exp.dw0);
          errors++;
        end
        if (cqe.sqhd != sq_head_value[exp.sqid]) begin
          $error("CQ %0d slot %0d: SQ head %0d, expected %0d", cq, slot, cqe.sqhd,
                 sq_head_value[exp.sqid]);
          errors++;
        end
        slot_written[cq][slot] = 1'b1;
        slot_phase[cq][slot]   = cqe.phase;
        unreleased[cq]++;
        model_tail[cq] = (model_tail[cq] + 1) % int'(cq_entries[cq]);
        if (model_tail[cq] == 0) begin
          model_phase[cq] = !model_phase[cq];
        end
        done_expect.push_back(exp.ctx);
        irq_expect.push_back(cq);
        completed_total[exp.sqid]++;
        written_count++;
        written_per_cq[cq]++;
      end
    end
    cqe_wr.ready <= !wr_hold && !clearing && chance(wr_ready_pct);
  end

  // The CQE's single beat leaves the cycle after its write is taken
  always @(posedge clk) cqe_wr.beat_done <= cqe_wr.valid && cqe_wr.ready;

  // DONE AND INTERRUPT CHECKERS
  always @(posedge clk) begin
    if (cplreq.done_valid) begin
      if (done_expect.size() == 0) begin
        $error("done for context %0d with no CQE accepted", cplreq.done_ctx);
        errors++;
      end else begin
        int ctx;
        ctx = done_expect.pop_front();
        if (int'(cplreq.done_ctx) != ctx) begin
          $error("done for context %0d, expected %0d", cplreq.done_ctx, ctx);
          errors++;
        end
        ctx_busy[ctx] = 1'b0;
      end
    end
    if (irqev.valid && irqev.ready) begin
      if (irq_expect.size() == 0) begin
        $error("interrupt event before its CQE was accepted");
        errors++;
      end else begin
        int cq;
        cq = irq_expect.pop_front();
        if (int'(irqev.cqid) != cq || irqev.vector != cq_vec[cq]
            || irqev.ien != cq_int_en[cq]) begin
          $error("interrupt event for CQ %0d vector %0d, expected CQ %0d vector %0d", irqev.cqid,
                 irqev.vector, cq, cq_vec[cq]);
          errors++;
        end
      end
    end
    irqev.ready <= chance(irq_ready_pct);
  end

  // NOTHING MOVES DURING CLEAR
  // The unit clears in the cycles after each announcement, and its ports are closed in every
  // one of them. The completion port is open again in the first cycle after.
  bit unit_clear = 1'b1;
  bit unit_clear_q = 1'b1;

  always @(posedge clk) begin
    unit_clear   <= !rst_n || ctrl.clear_next;
    unit_clear_q <= unit_clear;
  end

  always @(posedge clk) begin
    if (rst_n && unit_clear) begin
      if (cplreq.ready || cqe_wr.valid || irqev.valid || cplreq.done_valid
          || cq_base.req_valid) begin
        $error("completion unit active during clear");
        errors++;
      end
    end
    if (rst_n && unit_clear_q && !unit_clear && !cplreq.ready) begin
      $error("completion port not ready in the first cycle after a clear");
      errors++;
    end
  end

  // HOST
  // The host reads CQEs by phase and rings the head doorbell a few entries at a time,
  // often while a CQE write is waiting on the bus.
  always @(posedge clk) begin
    for (int c = 0; c < CqCount; c++) begin
      if (clearing) begin
        continue;
      end
      if (!host_stall[c] && slot_written[c][host_head[c]]
          && slot_phase[c][host_head[c]] == host_phase[c] && chance(
              40
          )) begin
        host_head[c] = (host_head[c] + 1) % int'(cq_entries[c]);
        if (host_head[c] == 0) begin
          host_phase[c] = !host_phase[c];
        end
      end
      if (!host_stall[c] && rung_head[c] != host_head[c] && (chance(
              30
          ) || (cqe_wr.valid && chance(
              50
          )))) begin
        int released;
        released = (host_head[c] - rung_head[c] + int'(cq_entries[c])) % int'(cq_entries[c]);
        unreleased[c] -= released;
        rung_head[c] = host_head[c];
        qstate.cq_head[c] <= QSZ_W'(host_head[c]);
      end
    end
  end

  // STIMULUS
  int next_cid[Queues];

  task automatic queue_completion(int sqid);
    cpl_t c;
    int   ctx;
    if (granted_open[sqid] == 0) begin
      int count;
      count = 1 + $urandom % 3;
      @(posedge clk);
      qstate.grant_valid <= 1'b1;
      qstate.grant_sqid  <= QID_W'(sqid);
      qstate.grant_cqid  <= QID_W'(sq_to_cq[sqid]);
      qstate.grant_count <= QSZ_W'(count);
      @(posedge clk);
      qstate.grant_valid <= 1'b0;
      granted_open[sqid] += count;
      granted_total[sqid] += count;
    end
    ctx = -1;
    while (ctx < 0) begin
      for (int k = 0; k < Contexts; k++) begin
        int pick;
        pick = (k + int'($urandom % Contexts)) % Contexts;
        if (ctx < 0 && !ctx_busy[pick]) begin
          ctx = pick;
        end
      end
      if (ctx < 0) begin
        @(posedge clk);
      end
    end
    ctx_busy[ctx] = 1'b1;
    c.ctx = ctx;
    c.sqid = sqid;
    c.cid = 16'(next_cid[sqid]);
    next_cid[sqid]++;
    c.status = chance(10) ? mk_status(SCT_GENERIC, SC_INVALID_FIELD) : STATUS_OK;
    c.dw0 = $urandom;
    c.dw1 = $urandom;
    granted_open[sqid]--;
    send_queue.push_back(c);
    sent_count++;
  endtask

  task automatic wait_drained(int bound);
    int waited;
    waited = 0;
    while ((written_count != sent_count || send_queue.size() != 0 || cplreq.valid
            || done_expect.size() != 0 || irq_expect.size() != 0) && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= bound) begin
      $error("completions did not drain: %0d sent, %0d written", sent_count, written_count);
      errors++;
    end
  endtask

  // Host doorbells are held while the counters settle. The credit follows a head doorbell
  // four cycles late, one cycle more for each lower CQ head written in the same cycle.
  task automatic check_counters();
    bit stall_saved[CqCount];
    stall_saved = host_stall;
    for (int c = 0; c < CqCount; c++) begin
      host_stall[c] = 1'b1;
    end
    repeat (8) @(posedge clk);
    for (int s = 0; s < Queues; s++) begin
      logic expect_busy;
      expect_busy = (granted_total[s] != completed_total[s]);
      if (qstate.sq_busy[s] != expect_busy) begin
        $error("SQ %0d busy %0b, expected %0b (%0d granted, %0d completed)", s, qstate.sq_busy[s],
               expect_busy, granted_total[s], completed_total[s]);
        errors++;
      end
    end
    for (int c = 0; c < CqCount; c++) begin
      int pending;
      int free_slots;
      int expect_credit;
      pending = 0;
      for (int s = 0; s < Queues; s++) begin
        if (sq_to_cq[s] == c) begin
          pending += granted_total[s] - completed_total[s];
        end
      end
      free_slots = int'(cq_entries[c]) - 1 - unreleased[c];
      expect_credit = (free_slots > pending) ? free_slots - pending : 0;
      if (int'(qstate.cq_credit[c]) != expect_credit) begin
        $error("CQ %0d credit %0d, expected %0d", c, qstate.cq_credit[c], expect_credit);
        errors++;
      end
      if (int'(qstate.cq_tail[c]) != model_tail[c] || qstate.cq_phase[c] != model_phase[c]) begin
        $error("CQ %0d tail %0d phase %0b, model %0d %0b", c, qstate.cq_tail[c],
               qstate.cq_phase[c], model_tail[c], model_phase[c]);
        errors++;
      end
    end
    host_stall = stall_saved;
  endtask

  // The host reads every CQE it can see on one CQ and rings its head at once
  task automatic ring_now(int c);
    while (slot_written[c][host_head[c]] && slot_phase[c][host_head[c]] == host_phase[c]) begin
      host_head[c] = (host_head[c] + 1) % int'(cq_entries[c]);
      if (host_head[c] == 0) begin
        host_phase[c] = !host_phase[c];
      end
    end
    unreleased[c] -= (host_head[c] - rung_head[c] + int'(cq_entries[c])) % int'(cq_entries[c]);
    rung_head[c] = host_head[c];
    qstate.cq_head[c] <= QSZ_W'(host_head[c]);
  endtask

  // Soft clear under traffic: everything in flight is dropped and every CQ starts again empty
  task automatic clear_under_traffic();
    clearing = 1'b1;
    ctrl.clear_next <= 1'b1;
    repeat (Contexts + 64) @(posedge clk);
    send_queue.delete();
    for (int c = 0; c < CqCount; c++) begin
      expect_cq[c].delete();
      model_tail[c]  = 0;
      model_phase[c] = 1'b1;
      host_head[c]   = 0;
      host_phase[c]  = 1'b1;
      rung_head[c]   = 0;
      unreleased[c]  = 0;
      for (int k = 0; k < 300; k++) begin
        slot_written[c][k] = 1'b0;
      end
      qstate.cq_head[c] <= '0;
    end
    done_expect.delete();
    irq_expect.delete();
    for (int k = 0; k < Contexts; k++) begin
      ctx_busy[k] = 1'b0;
    end
    for (int q = 0; q < Queues; q++) begin
      granted_open[q] = 0;
      granted_total[q] = 0;
      completed_total[q] = 0;
    end
    sent_count = 0;
    written_count = 0;
    ctrl.clear_next <= 1'b0;
    clearing = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));

    // Host and queue set-up
    for (int c = 0; c < CqCount; c++) begin
      cq_base_addr[c] = {20'h0, 32'($urandom), 12'h000};
      cq_vec[c] = 8'($urandom);
      cq_int_en[c] = 1'($urandom);
      model_tail[c] = 0;
      model_phase[c] = 1'b1;
      host_head[c] = 0;
      host_phase[c] = 1'b1;
      rung_head[c] = 0;
      unreleased[c] = 0;
      host_stall[c] = 1'b0;
      written_per_cq[c] = 0;
    end
    cq_base_addr[3][19:12] = 8'hFF;
    for (int s = 0; s < Queues; s++) begin
      sq_head_value[s] = 16'($urandom);
      granted_open[s] = 0;
      granted_total[s] = 0;
      completed_total[s] = 0;
      next_cid[s] = s << 12;
    end

    ctrl.run = 1'b1;
    ctrl.quiesce = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b0;
    ctrl.clear_func_next = 1'b0;
    ctrl.gen = '0;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    ctrl.ams = '0;
    ctrl.shutdown = 1'b0;
    qstate.sq_valid = '0;
    qstate.sq_tail = '0;
    qstate.sq_size = '0;
    qstate.sq_cqid = '0;
    qstate.sq_prio = '0;
    qstate.cq_valid = '0;
    qstate.cq_head = '0;
    qstate.cq_size = '0;
    qstate.cq_ien = '0;
    qstate.cq_vector = '0;
    qstate.sq_fhead = '0;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_cqid = '0;
    qstate.grant_count = '0;
    for (int s = 0; s < Queues; s++) begin
      qstate.sq_head[s]  = sq_head_value[s];
      qstate.sq_cqid[s]  = QID_W'(sq_to_cq[s]);
      qstate.sq_valid[s] = 1'b1;
    end
    cplreq.valid = 1'b0;
    cplreq.req = '0;
    cplreq.pre_valid = 1'b0;
    cplreq.pre_sqid = '0;
    cq_base.rsp_valid = 1'b0;
    cq_base.rsp_base = '0;
    cq_base.req_ready = 1'b0;
    cqe_wr.ready = 1'b0;
    irqev.ready = 1'b0;

    // Reset, then a soft clear as the sequencer gives after reset
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ctrl.clear_next <= 1'b1;
    repeat (Contexts + 64) @(posedge clk);
    ctrl.clear_next <= 1'b0;
    for (int c = 0; c < CqCount; c++) begin
      qstate.cq_size[c] <= QSZ_W'(cq_entries[c] - 1);
      qstate.cq_vector[c] <= cq_vec[c];
      qstate.cq_ien[c] <= cq_int_en[c];
      qstate.cq_valid[c] <= 1'b1;
    end
    repeat (4) @(posedge clk);
    if (cplreq.ready !== 1'b1) begin
      $error("completion port not ready after clear");
      errors++;
    end

    // Idle latency from completion request to CQE write request
    begin
      longint start;
      longint latency;
      base_fast = 1'b1;
      base_ready_pct = 100;
      wr_ready_pct = 100;
      queue_completion(3);
      wait (cplreq.valid);
      start = cycle;
      wait (cqe_wr.valid);
      latency = cycle - start;
      $display("idle latency, completion request to CQE write request: %0d cycles", latency);
      if (latency > LatencyMax) begin
        $error("idle completion latency %0d above %0d cycles", latency, LatencyMax);
        errors++;
      end
      wait_drained(1000);

      // A hint for SQ 4 fetches the base of CQ 3, so its completion needs no base read
      @(posedge clk);
      force cplreq.pre_sqid = QID_W'(4);
      force cplreq.pre_valid = 1'b1;
      @(posedge clk);
      release cplreq.pre_valid;
      release cplreq.pre_sqid;
      repeat (8) @(posedge clk);
      queue_completion(4);
      wait (cplreq.valid);
      start = cycle;
      wait (cqe_wr.valid);
      latency = cycle - start;
      $display("idle latency after a hint: %0d cycles", latency);
      if (latency > LatencyKnown) begin
        $error("completion latency after a hint %0d above %0d cycles", latency, LatencyKnown);
        errors++;
      end
      wait_drained(1000);
      base_fast = 1'b0;
      base_ready_pct = 80;
      wr_ready_pct = 70;
      hint_pct = 10;
    end

    // Random completions to every CQ
    for (int n = 0; n < RandomCompletions; n++) begin
      int s;
      s = $urandom % Queues;
      queue_completion(s);
      if (chance(20)) @(posedge clk);
    end
    wait_drained(200000);
    check_counters();
    if (written_per_cq[3] < 300) begin
      $error("CQ 3 saw %0d CQEs, too few to wrap", written_per_cq[3]);
      errors++;
    end
    $display("random phase: %0d CQEs", written_count);

    // Back-to-back completions to one CQ while the write port is held
    wr_hold = 1'b1;
    for (int n = 0; n < 8; n++) queue_completion(3);
    for (int n = 0; n < 3; n++) queue_completion(1);
    repeat (60) @(posedge clk);
    wr_hold = 1'b0;
    wait_drained(20000);
    check_counters();
    $display("held write port phase: %0d CQEs", written_count);

    // Full two-entry CQ shared by two SQs must not hold the other CQs
    begin
      int others_before;
      int others_sent;
      int waited;
      host_stall[1] = 1'b1;
      others_before = written_per_cq[2] + written_per_cq[3];
      others_sent   = 0;
      for (int n = 0; n < 30; n++) begin
        if (n % 3 == 0) begin
          queue_completion(1 + (n / 3) % 2);
        end else begin
          queue_completion(3 + n % 2);
          others_sent++;
        end
      end
      waited = 0;
      while (written_per_cq[2] + written_per_cq[3] - others_before < others_sent
             && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (written_per_cq[2] + written_per_cq[3] - others_before < others_sent) begin
        $error("completions to CQs 2 and 3 blocked behind the full CQ 1");
        errors++;
      end
      if (expect_cq[1].size() == 0) begin
        $error("full CQ 1 took every completion, so the wait list was not exercised");
        errors++;
      end
      host_stall[1] = 1'b0;
      wait_drained(20000);
      check_counters();
    end
    $display("full shared CQ phase: %0d CQEs", written_count);

    // A completion that joins a one-entry wait list in the cycle the list head is popped,
    // with the head doorbell that frees the slot swept over the cycles after it is sent
    send_pct = 100;
    for (int sweep = 0; sweep < 48; sweep++) begin
      int offset;
      offset = sweep % 16;
      host_stall[1] = 1'b1;
      wait_drained(20000);
      @(posedge clk);
      ring_now(1);
      queue_completion(1);
      wait_drained(20000);
      queue_completion(2);
      repeat (20) @(posedge clk);
      fork
        queue_completion(1);
        begin
          repeat (offset) @(posedge clk);
          ring_now(1);
        end
      join
      host_stall[1] = 1'b0;
      wait_drained(20000);
    end
    check_counters();
    send_pct = 85;
    $display("wait list race phase: %0d CQEs", written_count);

    // Clear in the middle of traffic, then a completion in the first cycle after it
    host_stall[1] = 1'b1;
    for (int n = 0; n < 20; n++) queue_completion(1 + n % 4);
    repeat (30) @(posedge clk);
    clear_under_traffic();
    host_stall[1] = 1'b0;
    for (int n = 0; n < 400; n++) begin
      queue_completion($urandom % Queues);
      if (chance(20)) @(posedge clk);
    end
    wait_drained(100000);
    check_counters();
    $display("clear under traffic phase: %0d CQEs after the clear", written_count);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "cpl unit test failed");
    end
    $finish;
  end

endmodule
