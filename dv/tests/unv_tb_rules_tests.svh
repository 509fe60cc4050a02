// Top-level tests of specification rules that had no test of their own

`include "unv_tb_sglhold_tests.svh"

localparam int unsigned RULES_EVENT_WAIT = 20000;  // cycles for an event to reach firmware

// Index of the first event of this kind at or after from, waiting for firmware to pop it
task automatic rules_wait_event(input bit [7:0] kind, input int unsigned from, input string what,
                                output int found);
  longint unsigned start;
  start = cycle;
  found = -1;
  while (found < 0) begin
    for (int unsigned i = from; i < fw.event_kinds.size(); i++)
      if (fw.event_kinds[i][7:0] == kind) begin
        found = i;
        break;
      end
    if (found >= 0) break;
    if (cycle - start > RULES_EVENT_WAIT) begin
      string kinds;
      kinds = "";
      for (int unsigned i = from; i < fw.event_kinds.size(); i++)
        kinds = {kinds, $sformatf(" %0d", fw.event_kinds[i][7:0])};
      tb_fail($sformatf("no event of kind %0d reached firmware after %s (kinds seen:%s)", kind,
                        what, kinds));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic rules_wait_csts(input int unsigned bit_index, input bit value, input string what,
                               output bit [31:0] csts);
  longint unsigned start;
  start = cycle;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - start > RULES_EVENT_WAIT) begin
      tb_fail($sformatf("CSTS bit %0d did not become %0d after %s (CSTS %h)", bit_index, value,
                        what, csts));
      return;
    end
  end while (csts[bit_index] != value);
endtask

// The host starts again after a reset that cleared the function's state
task automatic rules_bring_up_again();
  host_forgets();
  ep_msix_en <= 1'b0;
  fw.service_on = 1'b1;
  bring_up(1, 16);
endtask

// 1. EVENTS OF THE CONTROLLER'S STATE
// Firmware must see EVT_CC_ENABLE, EVT_SHUTDOWN, EVT_CC_DISABLE, EVT_FETCH_ERR, EVT_NSSR and
// EVT_FLR. A read error on an SQE fetch must also set CSTS.CFS, which stays set until the end
// of the next reset.
task automatic test_fw_state_events();
  unv_tb_cmd cmd;
  bit [31:0] csts;
  bit [31:0] generation;
  bit [31:0] value;
  bit [63:0] slot;
  int unsigned mark;
  int found;
  longint unsigned start;

  bring_up(1, 16);
  rules_wait_event(EVT_CC_ENABLE, 0, "the enable", found);
  traffic(1, 8, 8);
  drain();

  // shutdown, then CC.EN cleared
  mark = fw.event_kinds.size();
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  wait_shutdown_done(csts);
  rules_wait_event(EVT_SHUTDOWN, mark, "CC.SHN", found);
  mark = fw.event_kinds.size();
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 200000);
  rules_wait_event(EVT_CC_DISABLE, mark, "CC.EN cleared", found);
  rules_bring_up_again();

  // SQE read error
  io(cmd, OPC_READ, 1, 1, 64'd100, 8, 0, 0, 1'b0);
  slot = model.sq[1].base + cmd.slot * SQE_BYTES;
  host.read_error_first.push_back(slot);
  host.read_error_last.push_back(slot + SQE_BYTES - 1);
  mark = fw.event_kinds.size();
  ring_sq(1);
  rules_wait_csts(CSTS_CFS, 1'b1, "an SQE read error", csts);
  rules_wait_event(EVT_FETCH_ERR, mark, "an SQE read error", found);
  if (found >= 0 && fw.event_kinds[found][15:8] != 8'd1)
    tb_fail($sformatf("the fetch error event names queue %0d, expected 1", fw.event_kinds[found][15:8]));
  host.read_error_first.delete();
  host.read_error_last.delete();
  retire(cmd);
  wait_cycles(2000);
  bar0.read32(BAR0_CSTS, csts);
  if (!csts[CSTS_CFS]) tb_fail($sformatf("CSTS.CFS fell before a reset (CSTS %h)", csts));
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 200000);
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_CFS]) tb_fail($sformatf("CSTS.CFS still set after the reset (CSTS %h)", csts));
  host_forgets();
  bring_up(1, 16);
  traffic(1, 8, 8, 64'd1000);
  drain();

  // NSSR
  fw.read(FW_GEN, generation);
  mark = fw.event_kinds.size();
  bar0.write32(BAR0_NSSR, NSSR_MAGIC);
  start = cycle;
  // the generation advances as the clear is announced, so the end of the reset is RDY falling
  do fw.read(FW_GEN, value); while (value[GEN_W-1:0] == generation[GEN_W-1:0] && cycle - start < 200000);
  if (value[GEN_W-1:0] == generation[GEN_W-1:0]) tb_fail("NSSR: the reset generation did not advance");
  wait_ready(1'b0, 200000);
  rules_wait_event(EVT_NSSR, mark, "NSSR", found);
  rules_bring_up_again();

  // function-level reset
  mark = fw.event_kinds.size();
  start = cycle;
  ep_flr_req <= 1'b1;
  while (flr_done_pulses == 0 && cycle - start < 300000) @(posedge clk);
  if (flr_done_pulses == 0) tb_fail("ep_flr_done never pulsed");
  ep_flr_req <= 1'b0;
  rules_wait_event(EVT_FLR, mark, "a function-level reset", found);
  rules_bring_up_again();
  traffic(1, 8, 8, 64'd2000);
  drain();
endtask

// 2. DOORBELL BYTE STROBES
// A doorbell write is taken only when both of its low byte strobes are set. SQ 1's tail
// doorbell is written with byte 0 alone, then byte 1 alone, and the command behind it must not
// be fetched. Bytes 0 and 1 together then ring it.
task automatic test_doorbell_strobes();
  unv_tb_cmd cmd;
  bit [31:0] address;
  bit [7:0] lanes[3] = '{8'h01, 8'h02, 8'h03};
  int unsigned fetches;
  bring_up(1, 16);
  io(cmd, OPC_READ, 1, 1, 64'd100, 8, 0, 0, 1'b0);
  address = 32'h1000 + 2 * (4 << model.dstrd);
  fetches = fetch_ar_cycles.size();

  foreach (lanes[i]) begin
    bit [63:0] data[$];
    bit [7:0] strobes[$];
    bit [1:0] response;
    data.push_back(address[2] ? {32'(model.sq[1].tail), 32'h0} : 64'(model.sq[1].tail));
    strobes.push_back(address[2] ? {lanes[i][3:0], 4'h0} : lanes[i]);
    if (i == 2) model.published(1, model.sq[1].tail);
    bar0.write_burst({address[31:3], 3'b000}, data, strobes, 3'd2, response);
    if (response != 2'b00) tb_fail($sformatf("doorbell with strobes %h: response %0d", strobes[0], response));
    if (i == 2) break;
    wait_cycles(2000);
    if (cmd.done || fetch_ar_cycles.size() != fetches)
      tb_fail($sformatf("the SQ 1 tail doorbell with byte strobes %h alone was taken", lanes[i]));
  end
  wait_done(cmd, 20000);
  traffic(1, 8, 8, 64'd1000);
  drain();
endtask

// 3. QUEUE CONFIGURATION ERRORS
// QCFG_STATUS reports an error for queue ID 0, a base that is not 4 KiB aligned, an SQ create
// while CC.IOSQES is not 6 and a CQ create while CC.IOCQES is not 4. Queue 4 is then created
// through the admin commands and carries traffic.
task automatic rules_qcfg(input unv_qop_e operation, input int unsigned qid, input bit [63:0] base,
                          input bit [31:0] attributes, input string what);
  bit error;
  fw.write(FW_QCFG_QID, qid);
  fw.write(FW_QCFG_BASE_LO, base[31:0]);
  fw.write(FW_QCFG_BASE_HI, base[63:32]);
  fw.write(FW_QCFG_SIZE, 32'd15);
  fw.write(FW_QCFG_ATTR, attributes);
  fw.write(FW_QCFG_CMD, operation);
  fw.wait_qcfg(error);
  if (!error) tb_fail($sformatf("QCFG took %s without an error", what));
endtask

// CC rewritten with the controller enabled, and read back
task automatic rules_cc(input int unsigned sq_entry_size, input int unsigned cq_entry_size);
  bit [31:0] value;
  bit [31:0] cc;
  cc = (32'(cq_entry_size) << CC_IOCQES_LSB) | (32'(sq_entry_size) << CC_IOSQES_LSB) | (1 << CC_EN);
  bar0.write32(BAR0_CC, cc);
  bar0.read32(BAR0_CC, value);
  if (value != cc) tb_fail($sformatf("CC reads %h after a write of %h with CC.EN set", value, cc));
endtask

task automatic test_qcfg_errors();
  bit [63:0] base;
  bring_up(1, 16);
  base = model.alloc_pages(1, 1'b0);
  rules_qcfg(QOP_CREATE_SQ, 0, base, 32'd1, "a create of SQ 0");
  rules_qcfg(QOP_CREATE_CQ, 0, base, 32'h0100_0000, "a create of CQ 0");
  rules_qcfg(QOP_CREATE_CQ, 2, base + 64'h800, 32'h0102_0000, "a CQ base 2 KiB into a page");
  rules_qcfg(QOP_CREATE_SQ, 2, base + 64'h40, 32'd1, "an SQ base 64 bytes into a page");

  // a create that wrongly succeeds leaves a queue, so each case takes a queue ID of its own
  rules_cc(5, 4);
  rules_qcfg(QOP_CREATE_SQ, 2, base, 32'd1, "an SQ create with CC.IOSQES 5");
  rules_cc(6, 3);
  rules_qcfg(QOP_CREATE_CQ, 3, base, 32'h0101_0000, "a CQ create with CC.IOCQES 3");
  rules_cc(6, 4);

  create_io_cq(4, 16, 1);
  create_io_sq(4, 16, 4);
  traffic(4, 12, 8, 64'd1000);
  traffic(1, 12, 8, 64'd2000);
  drain();
endtask

// 4. ROUND ROBIN OVER SQS OF EVERY PRIORITY
// Under CC.AMS 000b the priority field is ignored. Three SQs of priorities 1, 2 and 3, with
// weights 3, 1 and 0 and bursts of one SQE written to FEAT_ARB, share 48 fetch reads evenly.
task automatic test_rr_priorities();
  unv_tb_cmd cmd;
  int unsigned granted[4];
  int unsigned first;
  longint unsigned start;
  setup_firmware();
  enable_controller();
  setup_msix(4);
  for (int unsigned qid = 1; qid <= 3; qid++) begin
    create_io_cq(qid, 64, qid);
    create_io_sq(qid, 64, qid, qid);
  end
  fw.write(FW_FEAT_ARB, 32'h0301_0000);
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 100;
  for (int i = 0; i < 63; i++)
    for (int unsigned qid = 1; qid <= 3; qid++) io(cmd, OPC_FLUSH, qid, 1, 0, 1, 0, 0, 1'b0);
  for (int unsigned qid = 1; qid <= 3; qid++) ring_sq(qid);
  wait_cycles(40);

  start = cycle;
  first = fetch_log_sq.size();
  while (fetch_log_sq.size() < first + 48 && cycle - start < 50000) @(posedge clk);
  foreach (granted[qid]) granted[qid] = 0;
  for (int unsigned i = first; i < first + 48 && i < fetch_log_sq.size(); i++)
    if (fetch_log_sq[i] >= 1 && fetch_log_sq[i] <= 3) granted[fetch_log_sq[i]]++;
    else granted[0]++;
  $display("MEASURE rr_priorities fetch reads by SQ: %0d %0d %0d", granted[1], granted[2], granted[3]);
  for (int unsigned qid = 1; qid <= 3; qid++)
    if (granted[qid] + 1 < 16 || granted[qid] > 17)
      tb_fail($sformatf("SQ %0d (priority %0d) had %0d of 48 fetch reads under round robin, expected 16",
                        qid, qid, granted[qid]));
  if (granted[0] != 0) tb_fail($sformatf("%0d fetch reads outside SQs 1 to 3", granted[0]));
  drain();
endtask

// 5. SPACE WITH NO REGISTER
// Firmware offsets that the register table leaves out, and BAR0 space outside the registers,
// doorbells, MSI-X table and PBA, read as zero after a write of all ones. Such a write changes
// no register and raises no event.
function automatic bit rules_fw_listed(input int unsigned offset);
  if (offset inside {[12'h000 : 12'h018], [12'h020 : 12'h02C], [12'h040 : 12'h090],
                     [12'h0A0 : 12'h0B4], [12'h0C0 : 12'h0D8], [12'h0E0 : 12'h0EC],
                     [12'h100 : 12'h108], [12'h110 : 12'h120], [12'h130 : 12'h148],
                     [12'h150 : 12'h174], [12'h180 : 12'h18C], [12'h400 : 12'h5FC]})
    return 1'b1;
  return offset >= 32'h1000 && offset <= 32'h1FFC;
endfunction

task automatic rules_fw_blank(input int unsigned offset, inout int unsigned wrong);
  bit [31:0] value;
  fw.write(16'(offset), 32'hFFFF_FFFF);
  fw.read(16'(offset), value);
  if (value != 0 && ++wrong <= 4)
    tb_fail($sformatf("firmware offset %h reads %h after a write, expected 0", offset, value));
endtask

task automatic rules_bar0_blank(input bit [31:0] offset, inout int unsigned wrong);
  bit [31:0] value;
  bar0.write32(offset, 32'hFFFF_FFFF);
  bar0.read32(offset, value);
  if (value != 0 && ++wrong <= 4)
    tb_fail($sformatf("BAR0 offset %h reads %h after a write, expected 0", offset, value));
endtask

task automatic test_unmapped_space();
  bit [31:0] saved[4];
  bit [31:0] seen[4];
  bit [15:0] kept[4] = '{FW_IRQ_ENABLE, FW_FEAT_MDTS, FW_FEAT_COAL, FW_NS_TABLE};
  bit [31:0] cc;
  bit [31:0] aqa;
  int unsigned wrong;
  int unsigned events;
  bring_up(1, 16);
  foreach (kept[i]) fw.read(kept[i], saved[i]);

  wrong = 0;
  for (int unsigned offset = 0; offset < 32'h2000; offset += 4)
    if (!rules_fw_listed(offset)) rules_fw_blank(offset, wrong);
  for (longint unsigned offset = 32'h2000; offset < (64'd1 << FW_ADDR_W); offset += 32'h100)
    rules_fw_blank(32'(offset), wrong);
  foreach (kept[i]) begin
    fw.read(kept[i], seen[i]);
    if (seen[i] != saved[i])
      tb_fail($sformatf("firmware register %h reads %h after the writes to other offsets, was %h",
                        kept[i], seen[i], saved[i]));
  end

  bar0.read32(BAR0_CC, cc);
  bar0.read32(BAR0_AQA, aqa);
  wait_cycles(2000);
  events = fw.event_kinds.size();
  rules_bar0_blank(32'h18, wrong);
  for (bit [31:0] offset = 32'h38; offset < 32'h1000; offset += 4) rules_bar0_blank(offset, wrong);
  for (bit [31:0] offset = 32'h1800; offset < 32'h1_0000; offset += 32'h40) rules_bar0_blank(offset, wrong);
  for (bit [31:0] offset = 32'h1_0810; offset < 32'h1_1000; offset += 32'h10) rules_bar0_blank(offset, wrong);
  for (bit [31:0] offset = 32'h1_1018; offset < 32'h2_0000; offset += 32'h100) rules_bar0_blank(offset, wrong);
  $display("MEASURE unmapped_space: %0d offsets read back non-zero, firmware address width %0d bits",
           wrong, FW_ADDR_W);
  wait_cycles(2000);
  if (fw.event_kinds.size() != events)
    tb_fail($sformatf("writes to unmapped BAR0 space raised %0d events", fw.event_kinds.size() - events));
  bar0.read32(BAR0_CC, seen[0]);
  bar0.read32(BAR0_AQA, seen[1]);
  if (seen[0] != cc || seen[1] != aqa)
    tb_fail($sformatf("CC %h and AQA %h after the writes to unmapped space, were %h and %h", seen[0],
                      seen[1], cc, aqa));
  traffic(1, 12, 8, 64'd1000);
  drain();
endtask

// 6. THE LARGEST QUEUES
// Admin queues of 4,096 entries and an I/O queue pair of 65,536 carry commands.
task automatic test_largest_queues();
  unv_tb_cmd cmd;
  setup_firmware();
  enable_controller(4096, 4096);
  setup_msix(3);
  create_io_cq(1, 65536, 1);
  create_io_sq(1, 65536, 1);
  create_io_cq(2, 2, 2);
  create_io_sq(2, 2, 2);
  traffic(1, 40, 8, 64'd1000);
  traffic(2, 8, 8, 64'd2000);
  identify(cmd, 1, 0);
  drain();
endtask

// SELECTION
function automatic bit is_rules_test(input string name);
  return is_sglhold_test(name) || name inside {"fw_state_events", "doorbell_strobes", "qcfg_errors",
                                               "rr_priorities", "unmapped_space",
                                               "largest_queues"};
endfunction

task automatic run_rules_test(input string name);
  if (is_sglhold_test(name)) begin
    run_sglhold_test(name);
    return;
  end
  $display("test %s, seed %0d", name, seed);
  case (name)
    "fw_state_events": test_fw_state_events();
    "doorbell_strobes": test_doorbell_strobes();
    "qcfg_errors": test_qcfg_errors();
    "rr_priorities": test_rr_priorities();
    "unmapped_space": test_unmapped_space();
    "largest_queues": test_largest_queues();
    default: tb_fail($sformatf("unknown test %s", name));
  endcase
endtask
