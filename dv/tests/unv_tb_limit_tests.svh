// TOP-LEVEL TESTS AT THE LIMITS
// Included in tb_top after unv_tb_tests.svh: failed writes, busy queues, shutdown, stale
// firmware handles and resets in mid-traffic.

localparam int unsigned TB_CONTEXTS = 1024;

// CC as enable_controller writes it
function automatic bit [31:0] cc_value(input bit enable, input bit [1:0] shutdown = 2'b00);
  return (4 << CC_IOCQES_LSB) | (6 << CC_IOSQES_LSB) | (32'(shutdown) << CC_SHN_LSB) |
      32'(enable);
endfunction

// Index of the first FTL command at or after from with this SLBA and opcode, or -1
function automatic int find_ftl_command(input int unsigned from, input bit [63:0] slba,
                                        input unv_ftl_op_e opcode);
  for (int unsigned i = from; i < ftl_log_tag.size(); i++)
    if (ftl_log_slba[i] == slba && ftl_log_opc[i] == opcode) return i;
  return -1;
endfunction

function automatic int unsigned fetched_slots(input int unsigned sqid);
  int unsigned count = 0;
  for (int unsigned slot = 0; slot < model.sq[sqid].entries; slot++)
    if (model.sq[sqid].slot_state[slot] == 2) count++;
  return count;
endfunction

task automatic wait_shutdown_done(output bit [31:0] csts, input int unsigned limit = 200000);
  longint unsigned start;
  start = cycle;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - start > limit) begin
      tb_fail($sformatf("CSTS.SHST did not reach 10b in %0d cycles (CSTS %h)", limit, csts));
      return;
    end
  end while (csts[CSTS_SHST_LSB+:2] != 2'b10);
  $display("MEASURE shutdown_to_shst_complete %0d", cycle - start);
endtask

// A shutdown ends with exactly one FTL flush of NSID FFFFFFFFh, issued with no other tag open
function automatic void check_shutdown_flush(input int unsigned flushes_before);
  int unsigned flushes;
  flushes = ftl_open_at_flush.size() - flushes_before;
  if (flushes != 1)
    tb_fail($sformatf("shutdown sent %0d FTL flushes of NSID FFFFFFFFh, expected 1", flushes));
  else if (ftl_open_at_flush[flushes_before] != 0)
    tb_fail($sformatf("shutdown flush issued while %0d FTL commands were still open",
                      ftl_open_at_flush[flushes_before]));
endfunction

// FAILED WRITE, THEN ITS CONTEXT REUSED
task automatic test_write_fail_reuse();
  unv_tb_cmd first;
  unv_tb_cmd second;
  unv_tb_cmd cmd;
  int position;
  int unsigned failed_tag;
  int unsigned log_start;
  int unsigned rounds;
  longint unsigned start;
  longint unsigned reads_before;

  bring_up(1, 64);
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 1;

  // unit 0 returns late and with an error, so later units already hold chunks and land
  io(first, OPC_WRITE, 1, 1, 64'd2000, 256, 0, 0, 1'b0);
  host.read_error_first.push_back(first.ranges[0].addr);
  host.read_error_last.push_back(first.ranges[0].addr + 31);
  host.slow_read_first.push_back(first.ranges[0].addr);
  host.slow_read_last.push_back(first.ranges[0].addr + PAGE_BYTES - 1);
  host.slow_read_cycles = 1500;
  model.controller_error(first, SCT_GENERIC, SC_DATA_XFER_ERROR);
  forget_media(first);
  log_start = ftl_log_tag.size();
  reads_before = host.reads_accepted;
  ring_sq(1);

  // the FTL completes the abandoned tag at once and then takes no write data for a while
  start = cycle;
  while (ftl.abandons == 0 && !first.done && cycle - start < 50000) @(posedge clk);
  ftl.wr_ready_pct = 0;
  // unit 0 needs eight 512 B reads, so more than 16 means later units held chunks
  if (host.reads_accepted - reads_before <= 16)
    tb_fail($sformatf("only %0d host reads before the abandon, so no later unit held a chunk",
                      host.reads_accepted - reads_before));
  wait_done(first);
  position = find_ftl_command(log_start, 64'd2000, FTL_WRITE);
  if (position < 0) begin
    tb_fail("the failed write never reached the FTL, so its context cannot be followed");
    ftl.wr_ready_pct = 100;
    drain();
    return;
  end
  failed_tag = ftl_log_tag[position];
  if (ftl.abandons != 1)
    tb_fail($sformatf("FTL saw %0d abandons for the failed write, expected 1", ftl.abandons));
  host.read_error_first.delete();
  host.read_error_last.delete();
  host.slow_read_first.delete();
  host.slow_read_last.delete();

  // Contexts come back in the order they were freed, so flushes walk the pool round until the
  // failed write's context is next. Batches keep the free order equal to the issue order.
  rounds = 0;
  forever begin
    int unsigned distance;
    int unsigned batch;
    distance = (failed_tag + 2 * TB_CONTEXTS - ftl_log_tag[$] - 1) % TB_CONTEXTS;
    if (distance == 0 || ++rounds > 400) break;
    batch = (distance > 40) ? 32 : 1;
    for (int unsigned i = 0; i < batch; i++) io(cmd, OPC_FLUSH, 1, 1, 64'd0, 1, 0, 0, 1'b0);
    ring_sq(1);
    drain();
  end

  log_start = ftl_log_tag.size();
  io(second, OPC_WRITE, 1, 1, 64'd4000, 256, 0, 0, 1'b1);
  start = cycle;
  while (find_ftl_command(log_start, 64'd4000, FTL_WRITE) < 0 && cycle - start < 20000)
    @(posedge clk);
  position = find_ftl_command(log_start, 64'd4000, FTL_WRITE);
  if (position < 0) tb_fail("the second write never reached the FTL");
  else if (ftl_log_tag[position] != failed_tag)
    tb_fail($sformatf("the second write got context %0d, not the failed write's %0d",
                      ftl_log_tag[position], failed_tag));
  wait_cycles(500);
  ftl.wr_ready_pct = 100;
  wait_done(second);
  drain();
endtask

// DELETE SQ WITH A COMMAND IN FLIGHT
task automatic test_delete_busy_sq();
  unv_tb_cmd read_cmd;
  unv_tb_cmd delete_cmd;
  longint unsigned start;

  bring_up(1, 16);
  ftl.read_latency_min = 20000;
  ftl.read_latency_max = 20000;
  io(read_cmd, OPC_READ, 1, 1, 64'd100, 8);
  start = cycle;
  while (ftl_open == 0 && cycle - start < 5000) @(posedge clk);
  if (ftl_open == 0) tb_fail("the read never reached the FTL");

  delete_cmd = new_cmd(0);
  delete_cmd.sqe = unv_tb_model::sqe_admin(ADM_DELETE_SQ, delete_cmd.cid, 0, 0, 0, 32'd1, 0);
  submit(delete_cmd);
  wait_done(delete_cmd, 100000);
  wait_done(read_cmd, 100000);
  if (read_cmd.done && delete_cmd.done && delete_cmd.cqe_cycle <= read_cmd.cqe_cycle)
    tb_fail($sformatf("Delete SQ completed at cycle %0d, before its SQ's read at %0d",
                      delete_cmd.cqe_cycle, read_cmd.cqe_cycle));
  model.delete_sq(1);
  ftl.read_latency_min = 1;
  ftl.read_latency_max = 1;
  wait_cycles(2000);

  // the queue can be created again and used
  create_io_sq(1, 16, 1);
  traffic(1, 8, 4, 64'd200);
  drain();
endtask

// A FULL CQ HOLDS ONLY ITS OWN SQS
task automatic test_full_cq_isolation();
  unv_tb_cmd cmd;
  unv_tb_cmd identify_cmd;
  unv_tb_cmd others[$];
  int unsigned fetched;

  bring_up(0);
  create_io_cq(1, 2, 1);
  for (int unsigned qid = 1; qid <= 3; qid++) create_io_sq(qid, 16, 1);
  create_io_cq(2, 16, 2);
  create_io_sq(4, 16, 2);
  create_io_sq(5, 16, 2);
  reap_hold[1] = 1'b1;
  for (int unsigned qid = 1; qid <= 3; qid++)
    for (int i = 0; i < 5; i++) io(cmd, OPC_READ, qid, 1, 64'(100 * qid + i), 1);
  wait_cycles(2000);

  for (int i = 0; i < 12; i++) begin
    io(cmd, (i % 2 != 0) ? OPC_READ : OPC_WRITE, 4 + (i % 2), 1, 64'd1000 + 4 * i, 2);
    others.push_back(cmd);
  end
  identify(identify_cmd, 1, 0, 1'b0);
  foreach (others[i]) wait_done(others[i], 50000);
  wait_done(identify_cmd, 50000);

  // CQ 1 has one usable slot, so at most one command of its SQs is fetched
  fetched = 0;
  for (int unsigned qid = 1; qid <= 3; qid++) fetched += fetched_slots(qid);
  if (fetched > 1)
    tb_fail($sformatf("%0d commands of CQ 1's SQs fetched while the 2-entry CQ was full", fetched));
  reap_hold[1] = 1'b0;
  drain();
endtask

// SHUTDOWN
// I/O in flight and an AER held by firmware; the shutdown waits for the I/O only
task automatic test_shutdown_with_aer();
  unv_tb_cmd aer;
  unv_tb_cmd cmd;
  unv_tb_cmd io_cmds[$];
  unv_tb_cmd late;
  bit [31:0] csts;
  int unsigned flushes_before;
  longint unsigned start;
  bit all_fetched;

  bring_up(2, 32);
  async_event_request(aer);
  ftl.cpl_latency_min = 200;
  ftl.cpl_latency_max = 600;
  ftl.read_latency_max = 400;
  ftl.out_of_order = 1'b1;
  for (int i = 0; i < 20; i++) begin
    io(cmd, (i % 3 == 0) ? OPC_WRITE : OPC_READ, 1 + (i % 2), 1, 64'd8 * i, 8);
    io_cmds.push_back(cmd);
  end

  // every command fetched and some still open at the FTL
  start = cycle;
  do begin
    @(posedge clk);
    all_fetched = fetched_slots(1) + fetched_slots(2) == 20 || model.outstanding.num() == 1;
  end while (!(all_fetched && ftl_open != 0) && cycle - start < 20000);
  if (ftl_open == 0) tb_fail("no command was open at the FTL when the shutdown started");

  flushes_before = ftl_open_at_flush.size();
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_SHST_LSB+:2] == 2'b00)
    tb_fail($sformatf("CSTS.SHST still 00b after CC.SHN was written (CSTS %h)", csts));
  // a command submitted after CC.SHN is never fetched
  io(late, OPC_READ, 1, 1, 64'd4000, 1);
  wait_shutdown_done(csts);

  foreach (io_cmds[i])
    if (!io_cmds[i].done) tb_fail($sformatf("%s not completed when SHST reached 10b", io_cmds[i].name()));
  check_shutdown_flush(flushes_before);
  if (!csts[CSTS_RDY]) tb_fail("CSTS.RDY fell during a shutdown");
  wait_cycles(2000);
  if (model.sq[1].slot_state[late.slot] == 2) tb_fail("an SQE was fetched after CC.SHN was written");
  retire(late);
  retire(aer);
endtask

// The host stops serving a CQ that is full while its SQs still hold commands
task automatic test_shutdown_full_cq();
  unv_tb_cmd aer;
  unv_tb_cmd cmd;
  unv_tb_cmd held[$];
  unv_tb_cmd others[$];
  bit [31:0] csts;
  int unsigned flushes_before;
  int unsigned fetched;
  int unsigned waiting;
  longint unsigned start;

  bring_up(0);
  create_io_cq(1, 2, 1);
  create_io_sq(1, 16, 1);
  create_io_sq(2, 16, 1);
  create_io_cq(2, 16, 2);
  create_io_sq(3, 16, 2);
  async_event_request(aer);
  reap_hold[1] = 1'b1;
  ftl.cpl_latency_min = 100;
  ftl.cpl_latency_max = 300;
  ftl.out_of_order = 1'b1;
  for (int i = 0; i < 6; i++) begin
    io(cmd, OPC_READ, 1 + (i % 2), 1, 64'(i), 1);
    held.push_back(cmd);
  end
  wait_cycles(1500);

  // CQ 2's reads are still open at the FTL when the shutdown starts
  ftl.cpl_latency_min = 1500;
  ftl.cpl_latency_max = 3000;
  for (int i = 0; i < 6; i++) begin
    io(cmd, OPC_READ, 3, 1, 64'(50 + 8 * i), 8);
    others.push_back(cmd);
  end
  start = cycle;
  while (fetched_slots(3) < 6 && cycle - start < 5000) @(posedge clk);
  wait_cycles(100);
  if (others[5].done) tb_fail("CQ 2's reads finished before the shutdown started");

  flushes_before = ftl_open_at_flush.size();
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  wait_shutdown_done(csts);
  foreach (others[i])
    if (!others[i].done) tb_fail($sformatf("%s on CQ 2 not completed at SHST 10b", others[i].name()));
  check_shutdown_flush(flushes_before);

  // commands of the held CQ stay with the host or wait for a slot
  fetched = fetched_slots(1) + fetched_slots(2);
  waiting = 0;
  foreach (held[i]) if (!held[i].done) waiting++;
  $display("full CQ at shutdown: %0d commands fetched, %0d of 6 without a CQE", fetched, waiting);
  wait_cycles(2000);
  foreach (held[i]) if (!held[i].done) retire(held[i]);
  retire(aer);
endtask

// STALE FIRMWARE HANDLES
// Firmware holds an AER and a Get Log Page over a controller reset, then posts both
task automatic test_fw_stale_handle();
  unv_tb_cmd aer;
  unv_tb_cmd log_cmd;
  unv_tb_cmd cmd;
  bit [63:0] prp1;
  bit [63:0] prp2;
  bit [31:0] old_aer;
  bit [31:0] old_log;
  bit [31:0] value;
  bit [31:0] count_before;
  bit [31:0] count_after;
  int unsigned stale_events;
  longint unsigned start;

  bring_up(1, 16);
  fw.hold_get_log = 1'b1;
  async_event_request(aer);
  // the log buffer has no window, so any data that reached it would fail the test
  log_cmd = new_cmd(0);
  model.build_prp(log_cmd, 4096, 0, 0, prp1, prp2);
  log_cmd.sqe = unv_tb_model::sqe_admin(ADM_GET_LOG, log_cmd.cid, 32'hFFFF_FFFF, prp1, prp2,
                                        {16'd1023, 8'd0, 8'h02}, 0);
  submit(log_cmd);
  start = cycle;
  while ((fw.held_handles.size() == 0 || fw.aer_handles.size() == 0) && cycle - start < 20000)
    @(posedge clk);
  if (fw.held_handles.size() == 0 || fw.aer_handles.size() == 0) begin
    tb_fail("firmware never received the AER and the Get Log Page");
    return;
  end
  old_log = fw.held_handles[0];
  old_aer = fw.aer_handles[0];
  fw.forget();
  fw.read(FW_ERR_COUNT, count_before);
  stale_events = 0;
  foreach (fw.event_kinds[i]) if (fw.event_kinds[i][7:0] == EVT_STALE) stale_events++;

  // CC.EN falls and rises
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0);
  retire(aer);
  retire(log_cmd);
  model.reset();
  enable_controller();
  setup_msix(2);

  // the old transfer and both old completions
  fw.write(FW_XFER_HANDLE, old_log);
  fw.write(FW_XFER_TOTAL, 32'd4096);
  fw.write(FW_XFER_OFFSET, 32'd0);
  fw.write(FW_XFER_LEN, 32'd4096);
  fw.write(FW_XFER_CTRL, 32'd0);
  for (int poll = 0; poll < 200; poll++) begin
    fw.read(FW_XFER_STATUS, value);
    if (!value[0]) break;
  end
  if (!value[2]) tb_fail($sformatf("stale transfer not rejected: XFER_STATUS %h", value));

  for (int which = 0; which < 2; which++) begin
    fw.complete(which == 0 ? old_log : old_aer, 32'd0, 32'd0, '0);
    for (int poll = 0; poll < 200; poll++) begin
      fw.read(FW_CPL_RESULT, value);
      if (!value[2]) break;
    end
    if (!value[1] || value[0])
      tb_fail($sformatf("stale completion of the old %s not rejected: CPL_RESULT %h",
                        which == 0 ? "Get Log Page" : "AER", value));
  end

  wait_cycles(200);
  fw.read(FW_ERR_COUNT, count_after);
  if (count_after[15:0] - count_before[15:0] != 3)
    tb_fail($sformatf("ERR_COUNT stale field went from %0d to %0d, expected 3 more",
                      count_before[15:0], count_after[15:0]));
  start = cycle;
  do begin
    int unsigned seen = 0;
    foreach (fw.event_kinds[i]) if (fw.event_kinds[i][7:0] == EVT_STALE) seen++;
    if (seen - stale_events >= 3) break;
    @(posedge clk);
  end while (cycle - start < 20000);
  if (cycle - start >= 20000) tb_fail("firmware did not see three EVT_STALE events");

  // a new command on the reused contexts completes once
  identify(cmd, 1, 0);
  wait_cycles(3000);
  drain();
endtask

// FUNCTION-LEVEL RESET AND NSSR IN MID-TRAFFIC
task automatic test_function_reset_traffic(input bit nssr);
  unv_tb_cmd cmd;
  bit [31:0] csts;
  bit [31:0] value;
  bit [31:0] generation;
  int unsigned commands;
  longint unsigned start;

  commands = 40;
  void'($value$plusargs("commands=%d", commands));
  bring_up(2, 32);
  if (!$test$plusargs("no_backpressure")) set_backpressure(70);
  for (int i = 0; i < commands; i++)
    io(cmd, (i % 2 != 0) ? OPC_READ : OPC_WRITE, 1 + (i % 2), 1, 64'd8 * i, 8);
  start = cycle;
  while (ftl_open == 0 && cycle - start < 5000) @(posedge clk);
  wait_cycles(300);
  if (model.outstanding.num() == 0) tb_fail("no command in flight when the reset started");
  fw.read(FW_GEN, generation);

  start = cycle;
  if (!nssr) begin
    ep_flr_req <= 1'b1;
    while (flr_done_pulses == 0 && cycle - start < 300000) @(posedge clk);
    if (flr_done_pulses == 0) tb_fail("ep_flr_done never pulsed");
    ep_flr_req <= 1'b0;
    // the first cycle after the reset ends
    fork
      bar0.read32_now(BAR0_CSTS, csts);
      fw.read(FW_GEN, value);
    join
  end else begin
    bar0.write32(BAR0_NSSR, NSSR_MAGIC);
    // the generation advances as the clear is announced, and RDY falls after the clear
    do bar0.read32_now(BAR0_CSTS, csts); while (csts[CSTS_RDY] && cycle - start < 300000);
    fw.read(FW_GEN, value);
    if (subsys_reset_pulses != 1)
      tb_fail($sformatf("ep_subsys_reset pulsed %0d times, expected 1", subsys_reset_pulses));
  end
  $display("MEASURE %s_to_end %0d", nssr ? "nssr" : "flr", cycle - start);
  if (value[GEN_W-1:0] == generation[GEN_W-1:0]) tb_fail("the reset generation did not advance");
  if (csts[CSTS_RDY]) tb_fail($sformatf("CSTS.RDY still set after the reset (CSTS %h)", csts));
  if (nssr && !csts[CSTS_NSSRO]) tb_fail($sformatf("CSTS.NSSRO clear after NSSR (CSTS %h)", csts));
  bar0.read32(BAR0_CC, value);
  if (value != 0) tb_fail($sformatf("CC reads %h after the reset, expected 0", value));
  bar0.read32(BAR0_AQA, value);
  if (value != 0) tb_fail($sformatf("AQA reads %h after the reset, expected 0", value));

  // the namespace table is kept
  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    fw.read(FW_NS_TABLE + 16 * (nsid - 1), value);
    if (value != model.ns[nsid].nsze[31:0])
      tb_fail($sformatf("namespace %0d size low reads %h after the reset", nsid, value));
    fw.read(FW_NS_TABLE + 16 * (nsid - 1) + 8, value);
    if (value != model.ns[nsid].format_word())
      tb_fail($sformatf("namespace %0d format reads %h after the reset", nsid, value));
  end

  // the host forgets its queues; writes cut short leave their blocks undefined
  foreach (model.media_writers[i]) if (!model.media_writers[i].done) forget_media(model.media_writers[i]);
  model.reset();
  fw.forget();
  set_backpressure(100, 1'b0);
  ep_msix_en <= 1'b0;
  check_feature_resets(nssr ? "NSSR" : "a function-level reset");
  bring_up(1, 32);
  traffic(1, 20, 8, 64'd20000);
  drain();
endtask

// CC.EN CLEARED UNDER LOAD
task automatic test_cc_disable_traffic();
  unv_tb_cmd cmd;
  unv_tb_cmd writes[$];
  int unsigned pairs;
  int unsigned per_queue;
  int unsigned in_flight;
  int unsigned fetched;
  int unsigned completed_before;
  int unsigned reads_out;
  int unsigned peak_reads;
  longint unsigned start;
  longint unsigned disable_cycle;
  bit [63:0] lba;

  pairs = 16;
  per_queue = 63;
  void'($value$plusargs("per_queue=%d", per_queue));
  bring_up(pairs, 64);

  // blocks to read back after the re-enable, written first
  for (int i = 0; i < 4; i++) begin
    io(cmd, OPC_WRITE, 1, 1, 64'd60000 + 8 * i, 8);
    writes.push_back(cmd);
  end
  drain();

  // 16 write chunks of eight 512 B reads each fill the 128 data read tags
  fw.write(FW_BUF_QUOTA, {16'd0, 8'd15, 8'd16});

  // the FTL holds every completion, so each fetched command stays in flight
  host.read_latency_min = 1500;
  host.read_latency_max = 3000;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.cpl_latency_min = 400000;
  ftl.cpl_latency_max = 400000;
  ftl.read_latency_min = 50;
  ftl.read_latency_max = 2000;
  ftl.out_of_order = 1'b1;

  completed_before = model.completed;
  lba = 0;
  for (int unsigned i = 0; i < per_queue; i++)
    for (int unsigned qid = 1; qid <= pairs; qid++) begin
      bit write;
      int unsigned blocks;
      write = (i % 2 == 0);
      blocks = write ? 8 : 1;
      io(cmd, write ? OPC_WRITE : OPC_READ, qid, 1, lba, blocks, 0, 0, 1'b0);
      lba += blocks;
      if (i % 8 == 7 || i + 1 == per_queue) ring_sq(qid);
    end

  // wait for most commands fetched and held while the read tags are nearly all out
  start = cycle;
  peak_reads = 0;
  do begin
    @(posedge clk);
    fetched = 0;
    for (int unsigned qid = 1; qid <= pairs; qid++) fetched += fetched_slots(qid);
    in_flight = fetched - (model.completed - completed_before);
    reads_out = host.reads.size();
    if (reads_out > peak_reads) peak_reads = reads_out;
    if (trace && cycle % 2000 == 0)
      $display("[%0d] fetched %0d open %0d host reads %0d", cycle, fetched, in_flight, reads_out);
  end while (!(in_flight >= pairs * per_queue * 9 / 10 && reads_out >= 120) && cycle - start < 300000);
  $display("CC.EN cleared with %0d of %0d commands fetched and %0d of them open, %0d host reads out (peak %0d)",
           fetched, pairs * per_queue, in_flight, reads_out, peak_reads);

  // Requests raised within eight cycles of the CC write are allowed, the controller's own share
  // of the drain bound
  bar0.write32(BAR0_CC, cc_value(1'b0));
  disable_cycle = bar0.last_write_cycle;
  request_watch_from = disable_cycle + 8;
  late_reads = 0;
  late_writes = 0;
  wait_ready(1'b0, 100000);
  $display("MEASURE cc_disable_to_rdy_low %0d", cycle - disable_cycle);
  request_watch_from = 64'hFFFF_FFFF_FFFF_FFFF;
  if (late_reads != 0 || late_writes != 0)
    tb_fail($sformatf("%0d host reads and %0d host writes requested after the drain started",
                      late_reads, late_writes));

  // re-enable, then read back blocks of completed writes on reused contexts
  foreach (model.media_writers[i]) if (!model.media_writers[i].done) forget_media(model.media_writers[i]);
  model.reset();
  fw.forget();
  set_backpressure(100, 1'b0);
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  ftl.read_latency_min = 1;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 64, 1);
  create_io_sq(1, 64, 1);
  begin
    int unsigned reads = 0;
    foreach (writes[i]) begin
      if (writes[i].done && reads < 40) begin
        io(cmd, OPC_READ, 1, 1, writes[i].slba, writes[i].blocks);
        reads++;
      end
    end
    $display("%0d reads of completed writes after re-enable", reads);
    if (reads == 0) tb_fail("no write completed before CC.EN was cleared, nothing to read back");
  end
  io(cmd, OPC_READ, 1, 1, 64'd70000, 8);
  drain();
endtask

// COMPARE THAT FAILS AT THE FTL
task automatic test_compare_mismatch();
  unv_tb_cmd cmd;
  unv_tb_cmd compare;
  bit [63:0] addr;
  bring_up(1, 16);
  io(cmd, OPC_WRITE, 1, 1, 64'd700, 8);
  wait_done(cmd);
  io(compare, OPC_COMPARE, 1, 1, 64'd700, 8, 12'h040, 0, 1'b0);
  addr = compare.ranges[1].addr + 17;
  model.host.write8(addr, ~model.host.read8(addr));
  // the FTL status passes through unchanged
  compare.status = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
  ring_sq(1);
  wait_done(compare);
  // a compare that matches still passes afterwards
  io(cmd, OPC_COMPARE, 1, 1, 64'd700, 8);
  drain();
endtask

// WRITE QUOTA RAISED
// Firmware gives 16 chunks to writes and 15 to reads, then 4 KiB writes and 512 B reads run on
// 16 queues with slow host reads
task automatic test_write_quota_16();
  unv_tb_cmd cmd;
  bit [63:0] lba;
  bring_up(16, 16);
  fw.write(FW_BUF_QUOTA, {16'd0, 8'd15, 8'd16});
  host.read_latency_min = 1500;
  host.read_latency_max = 3000;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.cpl_latency_min = 100;
  ftl.cpl_latency_max = 2000;
  ftl.read_latency_max = 2000;
  ftl.out_of_order = 1'b1;
  lba = 0;
  for (int unsigned i = 0; i < 8; i++)
    for (int unsigned qid = 1; qid <= 16; qid++) begin
      io(cmd, (i % 2 == 0) ? OPC_WRITE : OPC_READ, qid, 1, lba, (i % 2 == 0) ? 8 : 1, 0, 0, 1'b0);
      lba += 8;
      if (i == 7) ring_sq(qid);
    end
  drain();
endtask

// CC.EN cleared while one write's data reads are still out at the host
task automatic test_cc_disable_one_write();
  unv_tb_cmd cmd;
  longint unsigned start;
  bring_up(1, 16);
  host.read_latency_min = 1000;
  host.read_latency_max = 1000;
  io(cmd, OPC_WRITE, 1, 1, 64'd500, 8);
  start = cycle;
  while (host.reads.size() == 0 && cycle - start < 5000) @(posedge clk);
  wait_cycles(50);
  $display("CC.EN cleared with %0d host reads out, %0d FTL commands open", host.reads.size(), ftl_open);
  bar0.write32(BAR0_CC, cc_value(1'b0));
  start = bar0.last_write_cycle;
  wait_ready(1'b0, 50000);
  // drain bound with R = 1,000 cycles of latency and 16 beats, W = 8, P = 128 and A = 8
  $display("MEASURE cc_disable_one_write_to_rdy_low %0d bound %0d", cycle - start,
           16 + 1016 + 8 + 128 + 8 + TB_CONTEXTS + 64);
  if (cycle - start > 16 + 1016 + 8 + 128 + 8 + TB_CONTEXTS + 64)
    tb_fail($sformatf("CSTS.RDY fell %0d cycles after the CC.EN write, past the drain bound",
                      cycle - start));
  // A controller reset keeps the features firmware set
  begin
    bit [31:0] value;
    fw.read(FW_FEAT_MDTS, value);
    if (value != 32'd5) tb_fail($sformatf("FEAT_MDTS reads %h after CC.EN 1 to 0, expected 5", value));
    fw.read(FW_FEAT_CD, value);
    if (value != 32'hFFFF_FFFF)
      tb_fail($sformatf("FEAT_CD word 0 reads %h after CC.EN 1 to 0, expected FFFFFFFF", value));
  end
  forget_media(cmd);
  model.reset();
  fw.forget();
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  traffic(1, 8, 8, 64'd1000);
  drain();
endtask

// FIRMWARE INTERRUPT
// With the mailbox and the event FIFO empty, clearing IRQ_STATUS drops fw_irq
task automatic test_fw_irq_clears();
  bit [31:0] status;
  bit [31:0] entries;
  bit [31:0] events;
  bring_up(1, 16);
  wait_cycles(2000);
  fw.service_on = 1'b0;
  wait_cycles(2000);
  fw.read(FW_MBOX_STATUS, entries);
  fw.read(FW_EVT_STATUS, events);
  if (entries[15:0] != 0 || events[15:0] != 0)
    tb_fail($sformatf("%0d mailbox entries and %0d events wait on an idle controller", entries[15:0],
                      events[15:0]));
  fw.write(FW_IRQ_STATUS, 32'hF);
  wait_cycles(20);
  fw.read(FW_IRQ_STATUS, status);
  if (status != 0 || fw_irq)
    tb_fail($sformatf("IRQ_STATUS reads %h and fw_irq is %b after a clear with nothing waiting",
                      status, fw_irq));
  fw.service_on = 1'b1;
  traffic(1, 8, 4);
  drain();
endtask

// FIRMWARE REGISTER RESET VALUES
task automatic test_fw_reset_values();
  bit [31:0] value;
  bit [15:0] zero_regs[$];

  // Every firmware register but the listed ones resets to zero. The feature registers are
  // checked apart.
  zero_regs = '{FW_IRQ_STATUS, FW_IRQ_ENABLE, FW_CTRL, FW_CC_MIRROR, FW_CSTS_MIRROR, FW_GEN,
                FW_MBOX_STATUS, FW_MBOX_HANDLE, FW_MBOX_SQID, FW_CPL_HANDLE, FW_CPL_DW0,
                FW_CPL_DW1, FW_CPL_RESULT, FW_XFER_HANDLE, FW_XFER_OFFSET, FW_XFER_LEN,
                FW_XFER_CTRL, FW_XFER_STATUS, FW_XFER_TOTAL, FW_QCFG_QID, FW_QCFG_BASE_LO,
                FW_QCFG_BASE_HI, FW_QCFG_SIZE, FW_QCFG_ATTR, FW_QCFG_CMD, FW_QCFG_STATUS,
                FW_EVT_STATUS, FW_EVT_DATA0, FW_EVT_DATA1, FW_ERR_COUNT, FW_ERR_ADDR_LO,
                FW_ERR_ADDR_HI, FW_ERRLOG_STATUS, FW_ERRLOG_ID, FW_ERRLOG_STATUS_LOC,
                FW_ERRLOG_LBA_LO, FW_ERRLOG_LBA_HI, FW_ERRLOG_NSID, FW_ERRLOG_TOTAL,
                FW_AEN_PENDING, FW_AEN_DW0};
  for (int word = 0; word < 16; word++) zero_regs.push_back(FW_MBOX_SQE + 16'(4 * word));
  for (int word = 0; word < 64; word++) zero_regs.push_back(FW_NS_TABLE + 16'(4 * word));
  foreach (zero_regs[i]) begin
    fw.read(zero_regs[i], value);
    if (value != '0)
      tb_fail($sformatf("firmware register %h reads %h after rst_n, expected 0", zero_regs[i],
                        value));
  end
  check_feature_resets("rst_n");
  bring_up(1, 16);
  traffic(1, 8, 4);
  drain();
endtask
