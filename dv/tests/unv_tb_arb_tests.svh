// RST_N PULSE WHILE SQES ARE HANDED ON
// One cycle of rst_n at a different offset into the delivery of 32 fetched SQEs each time,
// then a clean bring-up and traffic.
task automatic test_rst_pulse_fetch();
  unv_tb_cmd cmd;
  longint unsigned start;
  int unsigned beats;
  bit [31:0] vs;

  for (int unsigned offset = 0; offset < 8; offset++) begin
    bring_up(1, 64);
    fw.write(FW_FEAT_ARB, 32'd5);
    ftl.cpl_latency_min = 2000;
    ftl.cpl_latency_max = 2000;
    for (int i = 0; i < 32; i++) io(cmd, OPC_FLUSH, 1, 1, 0, 1, 0, 0, 1'b0);
    ring_sq(1);

    // the last of the 64 beats that carry the 32 SQEs
    start = cycle;
    beats = 0;
    while (beats < 64 && cycle - start < 20000) begin
      @(posedge clk);
      if (host_rvalid && host_rready && host_rid >= 8'h80 && host_rid <= 8'h9F) beats++;
    end
    if (beats < 64) tb_fail("the SQE reads never returned");
    wait_cycles(2 + offset);

    rst_n <= 1'b0;
    @(posedge clk);
    bar0.abandon();
    fw.abandon();
    fw.forget();
    fw.service_on = 1'b0;
    model.reset();
    rst_n <= 1'b1;
    bar0.read32_now(BAR0_VS, vs);
    if (vs != NVME_VS_2_0) tb_fail($sformatf("VS right after a one-cycle reset reads %h", vs));
  end

  bring_up(2, 64);
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 200;
  traffic(1, 40, 8, 0);
  traffic(2, 40, 8, 20000);
  drain();
endtask

// WEIGHTED ROUND ROBIN
// Enables with CC.AMS 001b and creates SQs of the given priorities, each with its own CQ.
task automatic bring_up_weighted(input int unsigned priorities[$], input int unsigned entries);
  bit [63:0] asq;
  bit [63:0] acq;
  setup_firmware();
  wait_ready(1'b0);
  while (cycle < reset_end_cycle + enable_wait) @(posedge clk);
  asq = model.alloc_pages(1, 1'b0);
  acq = model.alloc_pages(1, 1'b0);
  model.create_sq(0, asq, 16, 0, 0);
  model.create_cq(0, acq, 16, 0, 1'b1);
  bar0.write32(BAR0_AQA, {4'd0, 12'd15, 4'd0, 12'd15});
  bar0.write64(BAR0_ASQ, asq);
  bar0.write64(BAR0_ACQ, acq);
  bar0.write32(BAR0_CC, cc_value(1'b0) | (32'd1 << CC_AMS_LSB));
  bar0.write32(BAR0_CC, cc_value(1'b1) | (32'd1 << CC_AMS_LSB));
  wait_ready(1'b1);
  setup_msix(priorities.size() + 1);
  foreach (priorities[i]) begin
    create_io_cq(i + 1, entries, i + 1);
    create_io_sq(i + 1, entries, i + 1, priorities[i]);
  end
endtask

// The SQ whose ring holds a host address, or 0
function automatic int unsigned sq_of_address(input bit [63:0] addr, input int unsigned count);
  for (int unsigned qid = 1; qid <= count; qid++)
    if (addr >= model.sq[qid].base && addr < model.sq[qid].base + model.sq[qid].entries * SQE_BYTES)
      return qid;
  return 0;
endfunction

// With high, medium and low backlogged, 49 grants of one SQE split 28, 14 and 7 for the
// weights 3, 1 and 0, one SQ a class.
task automatic test_wrr_weights();
  unv_tb_cmd cmd;
  int unsigned priorities[$];
  int unsigned granted[4];
  int unsigned expected[4];
  int unsigned seen;
  longint unsigned start;

  priorities = '{1, 2, 3};
  bring_up_weighted(priorities, 64);
  fw.write(FW_FEAT_ARB, 32'h0301_0000);
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 100;
  for (int i = 0; i < 63; i++)
    for (int unsigned qid = 1; qid <= 3; qid++) io(cmd, OPC_FLUSH, qid, 1, 0, 1, 0, 0, 1'b0);
  for (int unsigned qid = 1; qid <= 3; qid++) ring_sq(qid);
  wait_cycles(40);

  seen = 0;
  start = cycle;
  while (seen < 49 && cycle - start < 50000) begin
    @(posedge clk);
    if (host_arvalid && host_arready && host_arid >= 8'h80 && host_arid <= 8'h9F) begin
      granted[sq_of_address(host_araddr, 3)]++;
      seen++;
    end
  end
  expected = '{0, 28, 14, 7};
  $display("MEASURE wrr_grants high %0d medium %0d low %0d", granted[1], granted[2], granted[3]);
  for (int unsigned qid = 1; qid <= 3; qid++)
    if (granted[qid] + 1 < expected[qid] || granted[qid] > expected[qid] + 1)
      tb_fail($sformatf("SQ %0d (priority %0d) had %0d of 49 grants, expected %0d", qid,
                        priorities[qid - 1], granted[qid], expected[qid]));
  if (granted[0] != 0) tb_fail("a fetch read outside the I/O SQs");
  drain();
endtask

// Two SQs a class, bursts of four and 1,000 cycles of host read latency: over 400 fetch
// reads the classes split 240, 120 and 40 for the weights 5, 2 and 0, and the two SQs of a
// class take turns.
task automatic test_wrr_pairs();
  unv_tb_cmd cmd;
  int unsigned priorities[$];
  int unsigned granted[7];
  int unsigned seen;
  int unsigned class_total;
  int unsigned expected[3];
  longint unsigned start;
  bit counting;

  priorities = '{1, 2, 3, 1, 2, 3};
  bring_up_weighted(priorities, 64);
  fw.write(FW_FEAT_ARB, 32'h0502_0002);
  host.read_latency_min = 1000;
  host.read_latency_max = 1000;
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 100;
  for (int unsigned qid = 1; qid <= 6; qid++)
    while (!model.sq[qid].full()) io(cmd, OPC_FLUSH, qid, 1, 0, 1, 0, 0, 1'b0);
  for (int unsigned qid = 1; qid <= 6; qid++) ring_sq(qid);
  wait_cycles(3000);

  counting = 1'b1;
  seen = 0;
  start = cycle;
  fork
    while (counting) begin
      for (int unsigned qid = 1; qid <= 6; qid++)
        if (model.sq[qid].entries - 1 - model.sq[qid].used() > 8) begin
          while (!model.sq[qid].full()) io(cmd, OPC_FLUSH, qid, 1, 0, 1, 0, 0, 1'b0);
          ring_sq(qid);
        end
      @(posedge clk);
    end
    begin
      while (seen < 400 && cycle - start < 400000) begin
        @(posedge clk);
        if (host_arvalid && host_arready && host_arid >= 8'h80 && host_arid <= 8'h9F) begin
          granted[sq_of_address(host_araddr, 6)]++;
          seen++;
        end
      end
      counting = 1'b0;
    end
  join

  $display("MEASURE wrr_pairs SQ 1 to 6: %0d %0d %0d %0d %0d %0d", granted[1], granted[2],
           granted[3], granted[4], granted[5], granted[6]);
  expected = '{240, 120, 40};
  for (int unsigned k = 0; k < 3; k++) begin
    class_total = granted[k + 1] + granted[k + 4];
    if (class_total + 4 < expected[k] || class_total > expected[k] + 4)
      tb_fail($sformatf("priority %0d had %0d of 400 fetch reads, expected %0d", k + 1,
                        class_total, expected[k]));
    if (granted[k + 1] > granted[k + 4] + 2 || granted[k + 4] > granted[k + 1] + 2)
      tb_fail($sformatf("SQs %0d and %0d of one class had %0d and %0d fetch reads", k + 1,
                        k + 4, granted[k + 1], granted[k + 4]));
  end
  drain(1000000);
endtask

// URGENT BOUND
// 32 weighted SQs 64 deep fill the fetch path with full bursts at 600 cycles of host read
// latency while an urgent SQ gets one SQE at a time, alone and then with another urgent SQ
// backlogged. The doorbell write to the urgent SQE's read address must stay within
// 40 + k (R + 272) cycles, with R the longest host read seen.
task automatic test_urgent_bound();
  unv_tb_cmd cmd;
  int unsigned priorities[$];
  int unsigned urgent;
  int unsigned other;
  longint unsigned start;
  longint unsigned worst[2];
  longint unsigned bound;
  bit found;

  for (int i = 0; i < 32; i++) priorities.push_back(1 + i % 3);
  priorities.push_back(0);
  priorities.push_back(0);
  urgent = 33;
  other = 34;
  bring_up_weighted(priorities, 64);
  fw.write(FW_FEAT_ARB, 32'h0301_0007);
  host.read_latency_min = 600;
  host.read_latency_max = 600;
  ftl.cpl_latency_min = 200;
  ftl.cpl_latency_max = 2000;

  for (int unsigned k = 0; k < 2; k++) begin
    worst[k] = 0;
    for (int round = 0; round < 6; round++) begin
      // keep every weighted SQ backlogged, and the other urgent SQ too in the second half
      for (int unsigned qid = 1; qid <= 32; qid++)
        while (!model.sq[qid].full()) io(cmd, OPC_FLUSH, qid, 1, 0, 1, 0, 0, 1'b0);
      for (int unsigned qid = 1; qid <= 32; qid++) ring_sq(qid);
      if (k == 1) begin
        while (!model.sq[other].full()) io(cmd, OPC_FLUSH, other, 1, 0, 1, 0, 0, 1'b0);
        ring_sq(other);
      end
      wait_cycles(100 + 97 * round);

      io(cmd, OPC_FLUSH, urgent, 1, 0, 1, 0, 0, 1'b0);
      start = cycle;
      fork
        ring_sq(urgent);
      join_none
      found = 1'b0;
      while (!found && cycle - start < 100000) begin
        @(posedge clk);
        found = host_arvalid && host_arid >= 8'h80 && host_arid <= 8'h9F
            && sq_of_address(host_araddr, 34) == urgent;
      end
      wait fork;
      if (!found) tb_fail("the urgent SQE was never read");
      if (cycle - start > worst[k]) worst[k] = cycle - start;
    end
  end

  bound = 40;
  $display("MEASURE urgent_fetch other_urgent 0 worst %0d bound %0d", worst[0], bound);
  if (worst[0] > bound) tb_fail($sformatf("urgent fetch took %0d cycles alone, above %0d",
                                          worst[0], bound));
  bound = 40 + (host.read_latency_max + 8) + 272;
  $display("MEASURE urgent_fetch other_urgent 1 worst %0d bound %0d", worst[1], bound);
  if (worst[1] > bound) tb_fail($sformatf("urgent fetch took %0d cycles beside one other urgent SQ, above %0d",
                                          worst[1], bound));
  drain(2000000);
endtask

function automatic bit is_arb_test(input string name);
  return name inside {"rst_pulse_fetch", "wrr_weights", "wrr_pairs", "urgent_bound"};
endfunction

task automatic run_arb_test(input string name);
  case (name)
    "rst_pulse_fetch": test_rst_pulse_fetch();
    "wrr_weights": test_wrr_weights();
    "wrr_pairs": test_wrr_pairs();
    "urgent_bound": test_urgent_bound();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
