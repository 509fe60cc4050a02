// TOP-LEVEL TESTS
// Included in tb_top. Each test is a task; run_test picks one by +test=NAME.

// A mixed batch of reads and writes on fresh LBAs of one queue
task automatic traffic(input int unsigned sqid, input int unsigned count,
                       input int unsigned max_blocks = 8, input bit [63:0] lba_base = 0,
                       input bit ring_each = 1'b1);
  unv_tb_cmd cmd;
  bit [63:0] lba;
  lba = lba_base;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned blocks;
    blocks = $urandom_range(1, max_blocks);
    // without a doorbell for each command, ring every fourth and before the SQ fills
    io(cmd, ($urandom_range(0, 1) != 0) ? OPC_READ : OPC_WRITE, sqid, 1, lba, blocks,
       4 * $urandom_range(0, 1023), 8 * $urandom_range(0, 511), ring_each);
    if (!ring_each && (i % 4 == 3 || model.sq[sqid].full())) ring_sq(sqid);
    lba += blocks;
  end
  if (!ring_each) ring_sq(sqid);
endtask

// INITIALIZATION
// Understanding NVMe over PCIe, section 6.4, with the queues exercised afterwards
task automatic test_init_sequence(input bit reads_in_flight);
  unv_tb_cmd cmd;
  unv_tb_cmd aer;
  unv_tb_cmd reads[$];
  bit [31:0] value;

  setup_firmware();
  bar0.read32(BAR0_VS, value);
  if (value != NVME_VS_2_0) tb_fail($sformatf("VS reads %h, expected %h", value, NVME_VS_2_0));
  enable_controller();
  setup_msix(2);

  if (reads_in_flight) begin
    // firmware posts each completion right behind its transfer request
    fw.wait_transfer = 1'b0;
    create_io_cq(1, 64, 1);
    create_io_sq(1, 64, 1);
    set_backpressure(70);
    for (int i = 0; i < 24; i++) begin
      io(cmd, OPC_READ, 1, 1, 64'd32 * i, 8, 0, 0);
      reads.push_back(cmd);
    end
  end

  identify(cmd, 1, 0);
  identify(cmd, 0, 1, 1'b1, 512);
  features(cmd, 1'b0, 8'h07);
  if (!reads_in_flight) begin
    create_io_cq(1, 64, 1);
    create_io_sq(1, 64, 1);
  end
  async_event_request(aer);

  // the AER stays with firmware, since nothing happens that it reports
  traffic(1, 16, 8, 64'd10000);
  retire(aer);
  drain();
endtask

// CC.EN written while the tables are still being cleared after rst_n
task automatic test_enable_early();
  unv_tb_cmd cmd;
  enable_wait = 0;
  setup_firmware();
  enable_controller();
  if (check_failures != 0) return;
  setup_msix(2);
  identify(cmd, 1, 0);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  traffic(1, 8, 4);
  drain();
endtask

// PRP ADDRESSING
task automatic test_prp(input bit long_transfers);
  unv_tb_cmd cmd;
  bring_up(1);
  for (int pass = 0; pass < 2; pass++) begin
    bit [7:0] opcode;
    bit [63:0] lba;
    opcode = (pass == 0) ? OPC_WRITE : OPC_READ;
    lba = 64'd1000;
    if (!long_transfers) begin
      io(cmd, opcode, 1, 1, lba, 8, 0);  // PRP1 only
      io(cmd, opcode, 1, 1, lba + 8, 8, 12'h200);  // PRP1 and PRP2
      io(cmd, opcode, 1, 1, lba + 16, 8, 12'hFFC);  // PRP2 carries all but 4 bytes
      io(cmd, opcode, 1, 1, lba + 24, 1, 12'hF00);  // 512 B across a page end
      io(cmd, opcode, 1, 2, 64'd40, 1, 12'h000);  // one 4 KiB block
    end else begin
      io(cmd, opcode, 1, 1, lba, 256, 0, 0);  // list of 31 entries
      io(cmd, opcode, 1, 1, lba + 256, 256, 12'h200, 12'hF00);  // 32 entries end at the page end
      io(cmd, opcode, 1, 1, lba + 512, 256, 12'h200, 12'hF80);  // last entry chains
      io(cmd, opcode, 1, 1, lba + 768, 256, 0, 12'hFF8);  // chain from the first entry
      io(cmd, opcode, 1, 2, 64'd100, 32, 12'h800, 12'h100);  // 4 KiB blocks
    end
    drain();
  end
endtask

// Small queues: a 2-entry SQ and CQ
task automatic test_queue_2_entries();
  bring_up(0);
  create_io_cq(1, 2, 1);
  create_io_sq(1, 2, 1);
  set_backpressure(60);
  traffic(1, 40, 4);
  drain();
endtask

// INVALID DOORBELLS
task automatic test_doorbell_invalid();
  unv_tb_cmd aer[2];
  bit seen_value;
  bit seen_queue;
  bring_up(1, 8);
  async_event_request(aer[0]);
  aer[0].dw0 = model.aer_reply(EVT_DB_SQ_TAIL);
  async_event_request(aer[1]);
  aer[1].dw0 = model.aer_reply(EVT_DB_NO_QUEUE);
  wait_cycles(200);

  // tail at the queue size, then a queue that does not exist
  bar0.sq_doorbell(1, 8);
  wait_done(aer[0], 20000);
  bar0.sq_doorbell(77, 3);
  wait_done(aer[1], 20000);
  bar0.cq_doorbell(90, 1);
  wait_cycles(500);

  seen_value = 1'b0;
  seen_queue = 1'b0;
  foreach (fw.event_kinds[i]) begin
    if (fw.event_kinds[i][7:0] == EVT_DB_SQ_TAIL && fw.event_kinds[i][15:8] == 8'd1) seen_value = 1'b1;
    if (fw.event_kinds[i][7:0] == EVT_DB_NO_QUEUE && fw.event_kinds[i][15:8] == 8'd77) seen_queue = 1'b1;
  end
  if (!seen_value) tb_fail("no SQ tail event for SQ 1 reached firmware");
  if (!seen_queue) tb_fail("no missing-queue event for SQ 77 reached firmware");
  if (fw.event_kinds.size() < 3)
    tb_fail($sformatf("firmware saw %0d doorbell events, expected 3", fw.event_kinds.size()));

  // the ignored values left the queue as it was
  traffic(1, 12, 4);
  drain();
endtask

// FULL CQ SHARED BY SEVERAL SQS
task automatic test_cq_full(input int unsigned entries);
  bring_up(0);
  create_io_cq(1, entries, 1);
  for (int unsigned qid = 1; qid <= 3; qid++) create_io_sq(qid, 16, 1);
  set_backpressure(50);
  host.w_ready_pct = 20;
  ftl.out_of_order = 1'b1;
  reap_pct = 3;
  fork
    traffic(1, 30, 2, 0);
    traffic(2, 30, 2, 1000);
    traffic(3, 30, 2, 2000);
  join
  drain();
  reap_pct = 100;
endtask

// Back-to-back FTL completions to one CQ while the write channel stalls
task automatic test_cq_burst(input int unsigned entries);
  unv_tb_cmd cmd;
  bring_up(0);
  create_io_cq(1, entries, 1);
  create_io_sq(1, 32, 1);
  create_io_sq(2, 32, 1);
  ftl.cpl_latency_min = 40;
  ftl.cpl_latency_max = 40;
  ftl.out_of_order = 1'b1;
  host.w_ready_pct = 10;
  for (int i = 0; i < 20; i++) io(cmd, OPC_WRITE, 1 + (i % 2), 1, 64'd16 * i, 1, 0, 0, 1'b0);
  ring_sq(1);
  ring_sq(2);
  drain();
endtask

// DOORBELL RACES
// Single-SQE doorbells back to back on one SQ
task automatic test_sq_single_doorbells();
  unv_tb_cmd cmd;
  bring_up(1, 64);
  for (int i = 0; i < 48; i++) io(cmd, OPC_READ, 1, 1, 64'd4 * i, 1);
  drain();
  // and beside an urgent queue
  create_io_cq(2, 64, 2);
  create_io_sq(2, 64, 2, 0);
  fork
    for (int i = 0; i < 32; i++) io(cmd, OPC_READ, 1, 1, 64'd4 * i, 1);
    for (int i = 0; i < 32; i++) io(cmd, OPC_WRITE, 2, 1, 64'd2000 + i, 1);
  join
  drain();
endtask

// Doorbells while the SQ is fetched, CQ head doorbells while CQEs are written
task automatic test_doorbell_races();
  bring_up(2, 16);
  host.read_latency_min = 20;
  host.read_latency_max = 60;
  host.reorder = 1'b1;
  ftl.out_of_order = 1'b1;
  fork
    traffic(1, 80, 2, 0);
    traffic(2, 80, 2, 5000);
  join
  drain();
endtask

// ERRORS
// Host read errors on a write's data, on a read's PRP list, and a write abandoned mid-command
task automatic test_read_errors();
  unv_tb_cmd cmd;
  bring_up(1);

  // data read of a 4 KiB write
  io(cmd, OPC_WRITE, 1, 1, 64'd500, 8, 0, 0, 1'b0);
  host.read_error_first.push_back(cmd.ranges[0].addr + 1024);
  host.read_error_last.push_back(cmd.ranges[0].addr + 1031);
  model.controller_error(cmd, SCT_GENERIC, SC_DATA_XFER_ERROR);
  forget_media(cmd);
  ring_sq(1);
  wait_done(cmd);

  // PRP list read of a 64 KiB read
  io(cmd, OPC_READ, 1, 1, 64'd600, 128, 0, 0, 1'b0);
  host.read_error_first.push_back(cmd.sqe[319:256]);
  host.read_error_last.push_back(cmd.sqe[319:256] + 7);
  model.controller_error(cmd, SCT_GENERIC, SC_DATA_XFER_ERROR);
  ring_sq(1);
  wait_done(cmd);

  // a 128 KiB write failing in its tenth unit: the FTL must see it abandoned
  io(cmd, OPC_WRITE, 1, 1, 64'd1000, 256, 0, 0, 1'b0);
  host.read_error_first.push_back(cmd.ranges[9].addr);
  host.read_error_last.push_back(cmd.ranges[9].addr + 31);
  model.controller_error(cmd, SCT_GENERIC, SC_DATA_XFER_ERROR);
  forget_media(cmd);
  ring_sq(1);
  wait_done(cmd);
  if (ftl.abandons == 0) tb_fail("the failed 128 KiB write never reached the FTL as abandoned");

  // the controller still works afterwards
  host.read_error_first.delete();
  host.read_error_last.delete();
  traffic(1, 16, 8, 64'd3000);
  drain();
endtask

// A failed write leaves its blocks undefined
function automatic void forget_media(input unv_tb_cmd cmd);
  int unsigned size;
  size = model.ns[cmd.nsid].block_bytes();
  for (int unsigned block = 0; block < cmd.blocks; block++)
    for (int unsigned offset = 0; offset < size; offset++)
      model.expected_media.bytes.delete(unv_tb_media::key(cmd.nsid, cmd.slba + block, offset));
endfunction

// RESET
// rst_n in mid-traffic, then BAR0 and firmware accesses in the first cycle after it
task automatic test_reset_traffic();
  bit [31:0] version;
  bit [31:0] vs;
  bring_up(2, 32);
  set_backpressure(70);
  fork
    begin
      fork
        traffic(1, 200, 8, 0);
        traffic(2, 200, 8, 10000);
      join
    end
    wait_cycles(3000);
  join_any
  disable fork;

  rst_n <= 1'b0;
  @(posedge clk);
  bar0.abandon();
  fw.abandon();
  fw.forget();
  fw.service_on = 1'b0;
  wait_cycles(16);
  // writes cut short by the reset leave their blocks undefined
  foreach (model.media_writers[i]) if (!model.media_writers[i].done) forget_media(model.media_writers[i]);
  model.reset();
  set_backpressure(100, 1'b0);
  rst_n <= 1'b1;
  fork
    bar0.read32_now(BAR0_VS, vs);
    fw.read(FW_VERSION, version);
  join
  if (vs != NVME_VS_2_0) tb_fail($sformatf("VS right after reset reads %h", vs));
  if (version != FW_VERSION_VALUE) tb_fail($sformatf("FW_VERSION right after reset reads %h", version));

  bring_up(1, 32);
  traffic(1, 20, 8, 20000);
  drain();
endtask

// RARE OPCODES AND QUEUE DELETION
task automatic test_firmware_paths();
  unv_tb_cmd cmd;
  bring_up(2, 16);
  io(cmd, OPC_WRITE_UNCOR, 1, 1, 64'd10, 1);
  io(cmd, 8'h7F, 2, 1, 64'd20, 1);
  cmd = new_cmd(0);
  cmd.sqe = unv_tb_model::sqe_admin(8'hC5, cmd.cid, 0, 0, 0, 0, 0);
  cmd.status = status_of(SCT_GENERIC, SC_INVALID_OPCODE);
  submit(cmd);
  features(cmd, 1'b1, 8'h07, 32'h0003_0003);
  features(cmd, 1'b1, 8'h01, 32'h0302_0103);
  features(cmd, 1'b0, 8'h01);
  traffic(2, 10, 4);
  drain();
  delete_io_queue(1'b1, 2);
  delete_io_queue(1'b0, 2);
  traffic(1, 10, 4, 64'd500);
  drain();
endtask

// RANDOM TRAFFIC WITH BACKPRESSURE
task automatic test_random(input int unsigned pairs, input int unsigned commands);
  bring_up(pairs, 32);
  set_backpressure(60);
  ep_max_payload <= 3'($urandom_range(0, 2));
  ep_max_read_req <= 3'($urandom_range(0, 3));
  for (int unsigned qid = 1; qid <= pairs; qid++) begin
    automatic int unsigned queue = qid;
    fork
      traffic(queue, commands, 32, 64'd4096 * queue, $urandom_range(0, 1));
    join_none
  end
  wait fork;
  drain();
endtask

// LATENCY TARGETS, IDLE
// A figure above its target fails the test
task automatic measure(input string name, input longint unsigned start[$],
                       input longint unsigned stop[$], input int unsigned target);
  longint unsigned value;
  if (start.size() == 0 || stop.size() == 0 || stop[0] < start[0]) begin
    tb_fail($sformatf("MEASURE %s: no events to measure between", name));
    return;
  end
  value = stop[0] - start[0];
  $display("MEASURE %s %0d target %0d", name, value, target);
  if (value > target) tb_fail($sformatf("MEASURE %s: %0d cycles, above %0d", name, value, target));
endtask

// The interrupt address may leave before the CQE's data beat, which counts as zero
task automatic measure_after(input string name, input longint unsigned start[$],
                             input longint unsigned stop[$], input int unsigned target);
  longint unsigned value;
  if (start.size() == 0 || stop.size() == 0) begin
    tb_fail($sformatf("MEASURE %s: no events to measure between", name));
    return;
  end
  value = (stop[0] > start[0]) ? stop[0] - start[0] : 0;
  $display("MEASURE %s %0d target %0d", name, value, target);
  if (value > target) tb_fail($sformatf("MEASURE %s: %0d cycles, above %0d", name, value, target));
endtask

// One 4 KiB command on an idle controller, FTL completion to CQE address
task automatic measure_command(input string name, input bit [7:0] opcode, input int unsigned nsid,
                               input bit [63:0] slba, input int unsigned blocks);
  unv_tb_cmd cmd;
  wait_cycles(200);
  clear_stamps();
  io(cmd, opcode, 1, nsid, slba, blocks);
  wait_done(cmd);
  wait_cycles(50);
  measure(name, ftl_cpl_cycles, cqe_aw_cycles, 12);
endtask

task automatic test_latency();
  unv_tb_cmd cmd;
  longint unsigned doorbell[$];
  bring_up(1, 16);
  wait_cycles(200);

  // doorbell to SQE read request, then FTL completion to CQE address for a 4 KiB read
  clear_stamps();
  io(cmd, OPC_READ, 1, 1, 64'd64, 8);
  doorbell.push_back(bar0.last_write_cycle);
  wait_done(cmd);
  wait_cycles(50);
  measure("doorbell_to_sqe_read", doorbell, fetch_ar_cycles, 20);
  measure("ftl_cpl_to_cqe_read_4k", ftl_cpl_cycles, cqe_aw_cycles, 12);
  measure_after("cqe_to_msix", cqe_last_cycles, msix_aw_cycles, 4);

  // 512 B and 4 KiB formats, protection off
  measure_command("ftl_cpl_to_cqe_write_4k", OPC_WRITE, 1, 64'd128, 8);
  measure_command("ftl_cpl_to_cqe_read_4k_lba4k", OPC_READ, 2, 64'd40, 1);
  measure_command("ftl_cpl_to_cqe_write_4k_lba4k", OPC_WRITE, 2, 64'd48, 1);
  drain();
endtask

// READ COMPLETION PATH
// Reads whose last blocks pass while earlier ones still leave on a slow write channel, reads
// whose packets land slowly, and a read whose last block ends with an FTL error. The CQE of
// each must follow all of its data, which the model checks when the CQE lands.
task automatic test_read_cut();
  unv_tb_cmd cmd;
  unv_tb_cmd cmds[$];
  int unsigned sizes[5] = '{1, 8, 9, 64, 256};
  bring_up(2, 64);

  // earlier blocks still on W when the last one passes
  host.w_ready_pct = 15;
  foreach (sizes[i]) begin
    io(cmd, OPC_READ, 1, 1, 64'd2000 + 64'd300 * i, sizes[i], 4 * $urandom_range(0, 1023));
    cmds.push_back(cmd);
  end
  io(cmd, OPC_READ, 2, 2, 64'd100, 1);
  cmds.push_back(cmd);
  io(cmd, OPC_READ, 2, 2, 64'd104, 8);
  cmds.push_back(cmd);
  foreach (cmds[i]) wait_done(cmds[i]);
  cmds.delete();

  // packets that land slowly, beside writes and a fast write channel
  host.w_ready_pct = 100;
  ftl.rd_valid_pct = 25;
  fork
    traffic(1, 24, 64, 64'd4000);
    traffic(2, 24, 64, 64'd9000);
  join
  drain();
  ftl.rd_valid_pct = 100;

  // the FTL fails the read's last block
  model.ftl_error_first.push_back(64'd6015);
  model.ftl_error_last.push_back(64'd6015);
  model.ftl_error_nsid.push_back(1);
  model.ftl_error_status.push_back(status_of(SCT_MEDIA, SC_UNRECOVERED_READ));
  io(cmd, OPC_READ, 1, 1, 64'd6000, 16);
  wait_done(cmd);
  model.ftl_error_first.delete();
  model.ftl_error_last.delete();
  model.ftl_error_nsid.delete();
  model.ftl_error_status.delete();

  // the controller still works afterwards
  traffic(1, 16, 16, 64'd7000);
  drain();
endtask

// OTHER HARDWARE OPCODES
// Write, Compare that matches, Write Zeroes, Flush and reads of what they left
task automatic test_io_opcodes();
  unv_tb_cmd cmd;
  bring_up(1, 16);
  io(cmd, OPC_WRITE, 1, 1, 64'd300, 8);
  wait_done(cmd);
  io(cmd, OPC_COMPARE, 1, 1, 64'd300, 8, 12'h100);
  wait_done(cmd);
  io(cmd, OPC_WRITE_ZEROES, 1, 1, 64'd304, 2);
  wait_done(cmd);
  io(cmd, OPC_READ, 1, 1, 64'd300, 8);
  io(cmd, OPC_FLUSH, 1, 1, 64'd0, 1);
  io(cmd, OPC_READ, 1, 3, 64'd0, 1);  // namespace 3 is not active
  io(cmd, OPC_READ, 1, 1, 64'h0001_0000 - 2, 4);  // runs past the namespace end
  drain();
endtask

// QUEUE PROTOCOL MODEL COUNTEREXAMPLES
// Message model 1: the interrupt stays behind a CQE whose address is held off
task automatic test_pm_msg1();
  unv_tb_cmd cmd;
  bring_up(1, 16);
  host.cqe_aw_stall = 50;
  io(cmd, OPC_READ, 1, 1, 64'd8, 8);
  wait_done(cmd);
  drain();
endtask

// Message model 2: the SQ head never passes an SQE whose read is still out
task automatic test_pm_msg2();
  unv_tb_cmd cmd;
  unv_tb_cmd first;
  unv_tb_cmd second;
  bring_up(0);
  features(cmd, 1'b1, 8'h01, 32'h0);  // arbitration burst of one
  create_io_cq(1, 16, 1);
  create_io_sq(1, 3, 1);
  host.slow_read_first.push_back(model.sq[1].base + SQE_BYTES);
  host.slow_read_last.push_back(model.sq[1].base + 2 * SQE_BYTES - 1);
  host.slow_read_cycles = 1200;
  clear_stamps();
  io(first, OPC_READ, 1, 1, 64'd0, 1);
  while (fetch_ar_cycles.size() == 0) @(posedge clk);
  io(second, OPC_READ, 1, 1, 64'd8, 1);
  wait_done(first, 1100);
  if (first.done && first.sqhd != 16'd1)
    tb_fail($sformatf("first CQE reports SQ head %0d while the second SQE is still being read, expected 1",
                      first.sqhd));
  drain();
endtask

// Message model 3: data before the CQE with the write channel ready every other cycle
task automatic test_pm_msg3();
  unv_tb_cmd cmd;
  bring_up(1, 16);
  host.w_ready_alternate = 1'b1;
  io(cmd, OPC_READ, 1, 1, 64'd16, 8);
  wait_done(cmd);
  drain();
endtask

// Pipeline model 1: back-to-back completions to one CQ under write backpressure
task automatic test_pm_pipe1(input int unsigned entries);
  unv_tb_cmd cmd;
  bring_up(0);
  create_io_cq(1, entries, 1);
  create_io_sq(1, 16, 1);
  host.w_ready_pct = 25;
  ftl.cpl_batch = 2;
  io(cmd, OPC_READ, 1, 1, 64'd0, 1, 0, 0, 1'b0);
  io(cmd, OPC_READ, 1, 1, 64'd1, 1, 0, 0, 1'b0);
  ring_sq(1);
  drain();
  ftl.cpl_batch = 0;
endtask

// Pipeline model 3: a second tail doorbell swept across the first grant
task automatic test_pm_pipe3();
  unv_tb_cmd cmd;
  bring_up(1, 16);
  for (int unsigned delay = 0; delay <= 16; delay++) begin
    longint unsigned rung;
    io(cmd, OPC_READ, 1, 1, 64'd2 * delay, 1);
    rung = bar0.last_write_cycle;
    while (cycle < rung + delay) @(posedge clk);
    io(cmd, OPC_READ, 1, 1, 64'd2 * delay + 1, 1);
    drain();
  end
endtask

// Pipeline model 4: a full CQ the host does not read holds only its own SQ
task automatic test_pm_pipe4();
  unv_tb_cmd cmd;
  unv_tb_cmd others[$];
  int unsigned fetched;
  bring_up(0);
  create_io_cq(1, 2, 1);
  create_io_sq(1, 16, 1);
  create_io_cq(2, 16, 2);
  create_io_sq(2, 16, 2);
  reap_hold[1] = 1'b1;
  for (int i = 0; i < 8; i++) io(cmd, OPC_READ, 1, 1, 64'(i), 1);
  wait_cycles(2000);
  for (int i = 0; i < 20; i++) begin
    io(cmd, ($urandom_range(0, 1) != 0) ? OPC_READ : OPC_WRITE, 2, 1, 64'd100 + i, 1);
    others.push_back(cmd);
  end
  foreach (others[i]) wait_done(others[i], 50000);
  fetched = 0;
  for (int slot = 0; slot < 16; slot++) if (model.sq[1].slot_state[slot] == 2) fetched++;
  if (fetched > 1)
    tb_fail($sformatf("%0d commands of SQ 1 fetched while its 2-entry CQ was full", fetched));
  reap_hold[1] = 1'b0;
  drain();
endtask

// RESET ALONE
// Nothing is driven after rst_n for as long as the tables take to clear, and twice that,
// while the output checks in tb_top watch the control outputs
task automatic test_reset_idle();
  wait_cycles(3000);
endtask

// SELECTION
task automatic run_test(input string name);
  case (name)
    "init_sequence": test_init_sequence(1'b0);
    "reset_idle": test_reset_idle();
    "init_with_reads": test_init_sequence(1'b1);
    "enable_early": test_enable_early();
    "prp_4k": test_prp(1'b0);
    "prp_128k": test_prp(1'b1);
    "queue_2_entries": test_queue_2_entries();
    "doorbell_invalid": test_doorbell_invalid();
    "cq_full_2": test_cq_full(2);
    "cq_full_16": test_cq_full(16);
    "cq_burst_2": test_cq_burst(2);
    "cq_burst_16": test_cq_burst(16);
    "sq_single_doorbells": test_sq_single_doorbells();
    "doorbell_races": test_doorbell_races();
    "read_errors": test_read_errors();
    "reset_traffic": test_reset_traffic();
    "firmware_paths": test_firmware_paths();
    "random": test_random(4, 40);
    "latency": test_latency();
    "read_cut": test_read_cut();
    "io_opcodes": test_io_opcodes();
    "pm_msg1": test_pm_msg1();
    "pm_msg2": test_pm_msg2();
    "pm_msg3": test_pm_msg3();
    "pm_pipe1_2": test_pm_pipe1(2);
    "pm_pipe1_3": test_pm_pipe1(3);
    "pm_pipe1_16": test_pm_pipe1(16);
    "pm_pipe2": test_sq_single_doorbells();
    "pm_pipe3": test_pm_pipe3();
    "pm_pipe4": test_pm_pipe4();
    "write_fail_reuse": test_write_fail_reuse();
    "delete_busy_sq": test_delete_busy_sq();
    "full_cq_isolation": test_full_cq_isolation();
    "shutdown_with_aer": test_shutdown_with_aer();
    "shutdown_full_cq": test_shutdown_full_cq();
    "fw_stale_handle": test_fw_stale_handle();
    "flr_mid_traffic": test_function_reset_traffic(1'b0);
    "nssr_mid_traffic": test_function_reset_traffic(1'b1);
    "cc_disable_traffic": test_cc_disable_traffic();
    "compare_mismatch": test_compare_mismatch();
    "write_quota_16": test_write_quota_16();
    "cc_disable_one_write": test_cc_disable_one_write();
    "fw_irq_clears": test_fw_irq_clears();
    "fw_reset_values": test_fw_reset_values();
    "fused_smoke": test_fused_smoke();
    "abort_smoke": test_abort_smoke();
    "fused_overlap": test_fused_overlap();
    "abort_in_sq": test_abort_in_sq();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
