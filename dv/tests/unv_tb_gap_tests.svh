// ISSUE STAGE, TRANSLATION AND ABORT CASES
// Included in tb_top. run_gap_test picks one by +test=NAME.

localparam int unsigned GAP_RATE_WINDOW = 20000;  // cycles a throughput window lasts
localparam int unsigned GAP_RATE_PCT = 90;  // share of the rate without a waiting command
localparam int unsigned GAP_FEED_DEPTH = 8;  // background commands kept outstanding per SQ
localparam int unsigned GAP_ABORT_WAIT = 65536;  // Abort time-out for an unfetched command
localparam int unsigned GAP_ABORT_SLACK = 2000;  // intake and CQE after the time-out
localparam int unsigned GAP_SGL_SEGMENTS = 16;  // segment descriptors in a row without data

// Background load of one SQ: 4 KiB reads and writes on its own LBAs, kept at a fixed depth
bit gap_feed_on = 1'b0;
int unsigned gap_feed_done = 0;

task automatic gap_feed(input int unsigned sqid, input bit [63:0] lba_base);
  unv_tb_cmd live[$];
  bit [63:0] lba;
  lba = lba_base;
  while (gap_feed_on) begin
    for (int i = live.size() - 1; i >= 0; i--)
      if (live[i].done) begin
        live.delete(i);
        gap_feed_done++;
      end
    while (live.size() < GAP_FEED_DEPTH) begin
      unv_tb_cmd cmd;
      io(cmd, ($urandom_range(0, 1) != 0) ? OPC_READ : OPC_WRITE, sqid, 1, lba, 8);
      live.push_back(cmd);
      lba = (lba + 8 >= lba_base + 4096) ? lba_base : lba + 8;
    end
    @(posedge clk);
  end
  foreach (live[i]) wait_done(live[i]);
endtask

// Completions of the background load over one window
task automatic gap_window(output int unsigned count);
  int unsigned first;
  first = gap_feed_done;
  wait_cycles(GAP_RATE_WINDOW);
  count = gap_feed_done - first;
endtask

task automatic gap_hold(input bit [63:0] first, input int unsigned blocks);
  ftl.hold_nsid = 1;
  ftl.hold_first = first;
  ftl.hold_last = first + blocks - 1;
  ftl.hold_range = 1'b1;
endtask

task automatic gap_wait_issue(input bit [63:0] slba, input unv_ftl_op_e opcode,
                              input longint unsigned after, input string what);
  longint unsigned start;
  start = cycle;
  while (ftl_command_after(slba, opcode, after) < 0) begin
    @(posedge clk);
    if (cycle - start > 50000) begin
      tb_fail($sformatf("%s never reached the FTL", what));
      return;
    end
  end
endtask

function automatic longint unsigned gap_done_at(input int index);
  if (index < 0) return 64'hFFFF_FFFF_FFFF_FFFF;
  return ftl_completion_after(ftl_log_tag[index], ftl_log_cycle[index]);
endfunction

// 1. WAITING COMMANDS DO NOT HOLD LATER ONES
// Background reads and writes on SQs 2 and 3 are measured over a window alone, then while a
// fused Compare on SQ 1 waits on a Write that the FTL holds, then while a plain write waits
// for a held lock entry. Each wait lasts longer than a window.
task automatic test_park_rate();
  unv_tb_cmd earlier;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd blocked;
  int unsigned alone;
  int unsigned with_compare;
  int unsigned with_write;
  longint unsigned start;
  bit [63:0] range;
  bring_up(3, 64);
  gap_feed_on = 1'b1;
  fork
    gap_feed(2, 64'd8192);
    gap_feed(3, 64'd12288);
  join_none
  wait_cycles(2000);
  gap_window(alone);

  // a Compare that waits for an earlier write
  range = 64'd40000;
  start = cycle;
  gap_hold(range, 8);
  io(earlier, OPC_WRITE, 1, 1, range, 8);
  gap_wait_issue(range, FTL_WRITE, start, "the earlier write");
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, range, 8);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  wait_cycles(500);
  gap_window(with_compare);
  if (ftl_command_after(range, FTL_COMPARE, start) >= 0)
    tb_fail("the Compare reached the FTL while the write before it was held");
  ftl.hold_range = 1'b0;
  wait_done(write);

  // a plain write that waits for a held lock entry
  range = 64'd48000;
  start = cycle;
  gap_hold(range, 8);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, range, 8);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  gap_wait_issue(range, FTL_WRITE, start, "the pair's Write");
  io(blocked, OPC_WRITE, 1, 1, range + 4, 8);
  wait_cycles(500);
  gap_window(with_write);
  if (ftl_command_after(range + 4, FTL_WRITE, start) >= 0)
    tb_fail("the write over a held entry reached the FTL");
  ftl.hold_range = 1'b0;
  wait_done(blocked);

  gap_feed_on = 1'b0;
  drain();
  $display("MEASURE park_rate background completions per %0d cycles: %0d alone, %0d behind a waiting Compare, %0d behind a waiting Write",
           GAP_RATE_WINDOW, alone, with_compare, with_write);
  if (alone == 0) tb_fail("the background load completed nothing");
  if (with_compare * 100 < alone * GAP_RATE_PCT)
    tb_fail($sformatf("background rate fell to %0d of %0d behind a waiting Compare", with_compare, alone));
  if (with_write * 100 < alone * GAP_RATE_PCT)
    tb_fail($sformatf("background rate fell to %0d of %0d behind a waiting Write", with_write, alone));
endtask

// 2. TWO PAIRS AND A PLAIN WRITE ON ONE RANGE FROM THREE SQS
// Pair 1 takes the range first and its Write is held at the FTL. A plain write from SQ 3 is
// delivered next and must wait for the entry, then pair 2 from SQ 2. Both Compares carry the
// old data, so exactly one of them may match: pair 2 must see the plain write.
task automatic test_fused_three_sq();
  unv_tb_cmd compare[2];
  unv_tb_cmd write[2];
  unv_tb_cmd plain;
  longint unsigned start;
  bit [63:0] range;
  int first_compare;
  int second_compare;
  int plain_index;
  bring_up(3, 16);
  ftl.out_of_order = 1'b1;
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 400;

  for (int unsigned round = 0; round < 3; round++) begin
    range = 64'd50000 + 64'd64 * round;
    start = cycle;
    for (int p = 0; p < 2; p++) fused_half(compare[p], p + 1, OPC_COMPARE, 2'b01, 1, range, 8);
    compare[1].status = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
    submit(compare[1], 1'b0);
    write_kept_out(write[1], 2, 1, range, 8);
    set_fuse(write[1], 2'b10);
    write[1].status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
    fused_half(write[0], 1, OPC_WRITE, 2'b10, 1, range, 8);
    write_landed(write[0]);
    io(plain, OPC_WRITE, 3, 1, range + 1 + round, 7 - round, 0, 0, 1'b0);
    gap_hold(range, 8);
    submit(compare[0], 1'b0);
    submit(write[0]);
    gap_wait_issue(range, FTL_COMPARE, start, "pair 1's Compare");
    ring_sq(3);
    wait_cycles(1500);
    ring_sq(2);
    wait_cycles(3000);
    ftl.hold_range = 1'b0;
    for (int p = 0; p < 2; p++) begin
      wait_done(compare[p]);
      wait_done(write[p]);
    end
    wait_done(plain);

    first_compare = ftl_command_after(range, FTL_COMPARE, start);
    second_compare = first_compare < 0 ? -1 : ftl_command_after(range, FTL_COMPARE, ftl_log_cycle[first_compare]);
    plain_index = ftl_command_after(range + 1 + round, FTL_WRITE, start);
    if (second_compare >= 0 && second_compare < ftl_log_tag.size() && plain_index >= 0 &&
        ftl_log_cycle[second_compare] < gap_done_at(plain_index))
      tb_fail($sformatf("round %0d: pair 2's Compare was issued before the plain write delivered ahead of it completed",
                        round));
  end
  drain();
endtask

// 3. A FULL WAIT LIST AND THE PAIR'S WRITE BEHIND IT
// Arbitration burst 1. The first half of a pair on SQ 1 is delivered alone, then one-block
// writes inside its range from SQs 2 to 10, and its second half last. The FTL holds the
// completions of writes in the range. In round 1 an earlier pair holds the range, so the
// writes park and fill the wait list, and the head of the issue stage waits behind them.
// The writes carry the data the media holds, so the Compare matches in any order, and the
// pair's Write is issued after every one of them has completed.
task automatic test_fused_wait_full();
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd holder[2];
  unv_tb_cmd plain[9];
  longint unsigned start;
  bit [63:0] range;
  int write_index;
  int unsigned size;
  bring_up(10, 16);
  fw.write(FW_FEAT_ARB, 32'd0);
  size = model.ns[1].block_bytes();

  for (int unsigned round = 0; round < 2; round++) begin
    range = 64'd60000 + 64'd64 * round;
    start = cycle;
    gap_hold(range, 16);
    if (round == 1) begin
      fused_half(holder[0], 1, OPC_COMPARE, 2'b01, 1, range, 16);
      fused_half(holder[1], 1, OPC_WRITE, 2'b10, 1, range, 16);
      submit(holder[0], 1'b0);
      submit(holder[1]);
      write_landed(holder[1]);
      gap_wait_issue(range, FTL_WRITE, start, "the holding pair's Write");
    end
    fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 16);
    fused_half(write, 1, OPC_WRITE, 2'b10, 1, range, 16);
    for (int k = 0; k < 9; k++) begin
      bit [7:0] media[$];
      media.delete();
      for (int unsigned offset = 0; offset < size; offset++)
        media.push_back(model.expected_media.read8(1, range + 1 + k, offset));
      io(plain[k], OPC_WRITE, 2 + k, 1, range + 1 + k, 1, 0, 0, 1'b0);
      foreach (plain[k].ranges[i])
        for (int unsigned offset = 0; offset < plain[k].ranges[i].length; offset++)
          model.host.write8(plain[k].ranges[i].addr + offset, media[offset]);
      for (int unsigned offset = 0; offset < size; offset++)
        model.expected_media.write8(1, range + 1 + k, offset, media[offset]);
    end
    submit(compare);
    wait_cycles(500);
    for (int k = 0; k < 9; k++) ring_sq(2 + k);
    wait_cycles(2000);
    submit(write);
    write_landed(write);
    wait_cycles(3000);
    ftl.hold_range = 1'b0;
    wait_done(compare, 100000);
    wait_done(write, 100000);
    foreach (plain[k]) wait_done(plain[k], 100000);
    if (round == 1) wait_done(holder[1], 100000);

    write_index = ftl_command_after(range, FTL_WRITE, round == 1 ? ftl_issue_cycle(range, FTL_WRITE, start) : start);
    foreach (plain[k]) begin
      int index;
      index = ftl_command_after(range + 1 + k, FTL_WRITE, start);
      if (index < 0 || write_index < 0) continue;
      if (ftl_log_cycle[write_index] < gap_done_at(index))
        tb_fail($sformatf("round %0d: the pair's Write was issued before write %0d, delivered ahead of it, completed",
                          round, k));
    end
  end
  drain();
endtask

// 4. ABORT OF A WAITING WRITE AND OF A WAITING FUSED COMPARE
task automatic test_abort_waiting();
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd earlier;
  unv_tb_cmd target;
  unv_tb_cmd abort;
  longint unsigned start;
  bit [63:0] range;
  bring_up(3, 16);

  // a plain write that waits for the entry of a pair whose Write the FTL holds
  range = 64'd42000;
  start = cycle;
  gap_hold(range, 8);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, range, 8);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  gap_wait_issue(range, FTL_WRITE, start, "the pair's Write");
  write_kept_out(target, 2, 1, range + 2, 4);
  ring_sq(2);
  target.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  wait_cycles(2000);
  abort_command(abort, 2, target.cid, 32'd0);
  wait_done(abort, 5000);
  wait_done(target, 5000);
  if (write.done) tb_fail("the pair's Write completed before the Abort, so the write never waited");
  ftl.hold_range = 1'b0;
  wait_done(write);
  if (ftl_command_after(range + 2, FTL_WRITE, start) >= 0)
    tb_fail("the aborted write reached the FTL");

  // a fused Compare that holds its entry and waits for an earlier write the FTL holds
  range = 64'd43000;
  start = cycle;
  gap_hold(range, 8);
  io(earlier, OPC_WRITE, 3, 1, range, 8);
  gap_wait_issue(range, FTL_WRITE, start, "the earlier write");
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 8);
  submit(compare, 1'b0);
  write_kept_out(write, 1, 1, range, 8);
  set_fuse(write, 2'b10);
  ring_sq(1);
  compare.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  write.status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  wait_cycles(2000);
  abort_command(abort, 1, compare.cid, 32'd0);
  wait_done(abort, 5000);
  wait_done(compare, 5000);
  wait_done(write, 5000);
  if (ftl_command_after(range, FTL_COMPARE, start) >= 0) tb_fail("the aborted Compare reached the FTL");

  // the entry is free: a pair on the range runs once the earlier write completes
  ftl.hold_range = 1'b0;
  wait_done(earlier);
  fused_half(compare, 2, OPC_COMPARE, 2'b01, 1, range, 8);
  fused_half(write, 2, OPC_WRITE, 2'b10, 1, range, 8);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  wait_done(write, 20000);
  drain();
endtask

// 5. SHUTDOWN WHILE A FIRST HALF WAITS AND ITS SECOND HALF IS BEING READ
longint unsigned gap_bar0_beat = 0;  // last BAR0 write beat

always @(posedge clk) if (rst_n && bar0_wvalid && bar0_wready) gap_bar0_beat = cycle;

// The first half is the last SQE of a 4 KiB page of the SQ, so it is fetched alone. CC.SHN is
// written as soon as the fetch of the second half has its read address out, and the host
// holds that read. Both halves were fetched before the shutdown, so the pair runs. After a
// reset a first half alone meets CC.SHN and completes with 0/0Ah.
task automatic test_shutdown_fused_fetched();
  unv_tb_cmd cmd;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  bit [31:0] csts;
  bit [63:0] slot_addr;
  longint unsigned start;
  longint unsigned shn_beat;
  bring_up(1, 128);
  for (int i = 0; i < 63; i++) io(cmd, OPC_FLUSH, 1, 1, 0, 1, 0, 0, 1'b0);
  ring_sq(1);
  drain();
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd44000, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd44000, 8);
  submit(compare);
  wait_cycles(2000);
  if (compare.done) tb_fail("the first half completed before its second half was written");

  host.read_latency_min = 600;
  host.read_latency_max = 600;
  slot_addr = model.sq[1].base + 64'd64 * SQE_BYTES;
  submit(write);
  write_landed(write);
  start = cycle;
  while (!(host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE && host_arid < ARID_LIST_BASE &&
           host_araddr == slot_addr)) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      tb_fail("the second half was never fetched");
      break;
    end
  end
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  wait_done(compare);
  wait_done(write);
  wait_shutdown_done(csts);
  drain();

  // a first half with nothing fetched behind it completes alone, 64 cycles after the beat
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 100000);
  host_forgets();
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd44100, 8);
  compare.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  submit(compare);
  wait_cycles(2000);
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  shn_beat = gap_bar0_beat;
  wait_done(compare);
  $display("MEASURE shutdown_fused_fetched lone first half CQE %0d cycles after the CC.SHN beat",
           compare.cqe_cycle - shn_beat);
  if (compare.done && compare.cqe_cycle < shn_beat + 64)
    tb_fail($sformatf("the lone first half completed %0d cycles after the CC.SHN beat",
                      compare.cqe_cycle - shn_beat));
  wait_shutdown_done(csts);
  drain();
endtask

// 6. SHUTDOWN AFTER THE READ OF A SECOND HALF FAILS
// As in 5, the first half is fetched alone and waits. The read of the next page, which holds
// its second half, ends in an error, so CSTS.CFS rises and the second half is never delivered.
// CC.SHN must still reach SHST 10b, with the first half completed alone with 0/0Ah.
localparam int unsigned GAP_SHUTDOWN_BOUND = 1000;  // CC.SHN beat to SHST 10b, idle host and FTL

task automatic test_shutdown_fused_read_error();
  unv_tb_cmd cmd;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  bit [31:0] csts;
  bit [63:0] slot_addr;
  longint unsigned start;
  longint unsigned shn_beat;
  bring_up(1, 128);
  for (int i = 0; i < 63; i++) io(cmd, OPC_FLUSH, 1, 1, 0, 1, 0, 0, 1'b0);
  ring_sq(1);
  drain();
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd44200, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd44200, 8);
  compare.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  submit(compare);
  wait_cycles(2000);
  if (compare.done) tb_fail("the first half completed before its second half was written");

  // the second half's read fails
  slot_addr = model.sq[1].base + 64'd64 * SQE_BYTES;
  host.read_error_first.push_back(slot_addr);
  host.read_error_last.push_back(slot_addr + SQE_BYTES - 1);
  submit(write);
  start = cycle;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - start > 20000) begin
      tb_fail($sformatf("CSTS.CFS did not rise after the SQE read error (CSTS %h)", csts));
      break;
    end
  end while (!csts[CSTS_CFS]);
  host.read_error_first.delete();
  host.read_error_last.delete();
  wait_cycles(500);
  if (compare.done) tb_fail("the first half completed before CC.SHN was written");

  // shutdown
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  shn_beat = gap_bar0_beat;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - shn_beat > GAP_SHUTDOWN_BOUND) begin
      tb_fail($sformatf("CSTS.SHST did not reach 10b within %0d cycles of the CC.SHN beat (CSTS %h)",
                        GAP_SHUTDOWN_BOUND, csts));
      break;
    end
  end while (csts[CSTS_SHST_LSB+:2] != 2'b10);
  if (csts[CSTS_SHST_LSB+:2] == 2'b10)
    $display("MEASURE shutdown_fused_read_error SHST 10b read %0d cycles after the CC.SHN beat",
             cycle - shn_beat);
  if (!csts[CSTS_CFS])
    tb_fail($sformatf("CSTS.CFS is clear at the end of the shutdown (CSTS %h)", csts));
  if (!compare.done) tb_fail("the first half has no CQE at the end of the shutdown");
  else if (compare.cqe_cycle < shn_beat + 64)
    tb_fail($sformatf("the first half completed %0d cycles after the CC.SHN beat, before the 64th",
                      compare.cqe_cycle - shn_beat));
  retire(write);

  // a reset clears CFS, and the controller runs again
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 200000);
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_CFS]) tb_fail($sformatf("CSTS.CFS still set after the reset (CSTS %h)", csts));
  host_forgets();
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  for (int i = 0; i < 4; i++) io(cmd, OPC_READ, 1, 1, 64'd44200 + 8 * i, 8);
  drain();
endtask

// 7. ABORT OF A COMMAND THE HOST LEAVES UNFETCHED
// The SQ's CQ is full, so the named command is never fetched. The Abort gives up after its
// bound and reports that nothing was aborted, and its slot is free again.
task automatic test_abort_unfetched();
  unv_tb_cmd cmd;
  unv_tb_cmd target;
  unv_tb_cmd abort;
  unv_tb_cmd more[4];
  longint unsigned armed;
  bring_up(2, 16);
  reap_hold[2] = 1'b1;
  for (int i = 0; i < 15; i++) io(cmd, OPC_READ, 2, 1, 64'd45000 + i, 1);
  wait_cycles(3000);
  io(target, OPC_WRITE, 2, 1, 64'd45100, 8);
  wait_cycles(200);
  armed = cycle;
  abort_command(abort, 2, target.cid, 32'd1);
  wait_done(abort, GAP_ABORT_WAIT + GAP_ABORT_SLACK);
  if (abort.done) begin
    $display("MEASURE abort_unfetched Abort completed %0d cycles after its submission", abort.cqe_cycle - armed);
    if (abort.cqe_cycle - armed < GAP_ABORT_WAIT)
      tb_fail($sformatf("the Abort gave up %0d cycles after its submission, before the time-out",
                        abort.cqe_cycle - armed));
  end
  if (target.done) tb_fail("the unfetched command completed while its CQ was full");

  // every slot can be armed again, and each times out the same way
  armed = cycle;
  for (int k = 0; k < 4; k++) abort_command(more[k], 2, target.cid, 32'd1);
  foreach (more[k]) wait_done(more[k], GAP_ABORT_WAIT + GAP_ABORT_SLACK);
  foreach (more[k])
    if (more[k].done && more[k].cqe_cycle - armed < GAP_ABORT_WAIT)
      tb_fail($sformatf("Abort %0d gave up before the time-out", k));
  reap_hold[2] = 1'b0;
  wait_done(target);
  drain();
endtask

// 8. FIRMWARE TRANSFERS OF A DATASET MANAGEMENT COMMAND UNDER AN SGL
// The test takes firmware's place for the command: it moves the ranges into the firmware
// chunk and compares the chunk with the host buffer in descriptor order.
task automatic gap_fw_dsm(input bit [1:0] psdt, input int unsigned ranges, input int unsigned pieces,
                          input int unsigned segments);
  unv_tb_xfer xfer;
  unv_tb_cmd cmd;
  bit [127:0] sgl1;
  bit [7:0] expected[$];
  bit [31:0] handle;
  bit [31:0] status;
  bit [31:0] value;
  bit arrived;
  int unsigned total;
  longint unsigned start;
  total = 16 * ranges;
  xfer = new_xfer(OPC_DSM, 1, 0, 1);
  xfer.use_sgl = 1'b1;
  xfer.elems.delete();
  xfer.segment_elems.delete();
  for (int unsigned k = 0; k < pieces; k++) begin
    unv_tb_sgl_elem elem;
    elem = new(SGL_DATA, k + 1 == pieces ? total - (pieces - 1) * (total / pieces) : total / pieces);
    xfer.elems.push_back(elem);
  end
  for (int unsigned k = 0; k < segments; k++)
    xfer.segment_elems.push_back(k + 1 == segments ? pieces - (segments - 1) * (pieces / segments) :
                                 pieces / segments);
  if (segments == 0 && pieces > 1) xfer.segment_elems.push_back(pieces);
  sgl1 = data_model.build_sgl(xfer);
  cmd = new_cmd(1);
  foreach (xfer.elems[k])
    for (int unsigned offset = 0; offset < xfer.elems[k].length; offset++) begin
      bit [7:0] value8;
      value8 = 8'($urandom);
      model.host.write8(xfer.elems[k].addr + offset, value8);
      expected.push_back(value8);
    end
  cmd.sqe = unv_tb_model::sqe_io(OPC_DSM, cmd.cid, 1, 0, 0, 0, 0);
  cmd.sqe[15:14] = psdt;
  cmd.sqe[319:192] = sgl1;
  cmd.sqe[351:320] = ranges - 1;
  cmd.sqe[383:352] = 32'd4;  // deallocate
  cmd.status = '0;
  submit(cmd);

  fw.pop_mailbox(50000, arrived, handle);
  if (!arrived) begin
    tb_fail("the Dataset Management command never reached the mailbox");
    return;
  end
  fw.read(FW_MBOX_SQE, value);
  if (value[7:0] != OPC_DSM) tb_fail($sformatf("mailbox opcode %02h, expected the Dataset Management command", value[7:0]));
  fw.write(FW_XFER_HANDLE, handle);
  fw.write(FW_XFER_TOTAL, total);
  fw.write(FW_XFER_OFFSET, 0);
  fw.write(FW_XFER_LEN, total);
  fw.write(FW_XFER_CTRL, 32'd1);
  start = cycle;
  do begin
    fw.read(FW_XFER_STATUS, status);
    if (cycle - start > 50000) begin
      tb_fail("the firmware transfer never finished");
      break;
    end
  end while (status[0] || !status[1]);
  if (status[2] || status[30:16] != 0)
    tb_fail($sformatf("PSDT %02b: firmware transfer status %h", psdt, status));
  begin
    int unsigned wrong;
    wrong = 0;
    for (int unsigned word = 0; word < total / 4; word++) begin
      fw.read(FW_WINDOW + 4 * word, value);
      for (int i = 0; i < 4; i++) if (value[8*i+:8] != expected[4 * word + i]) wrong++;
    end
    if (wrong != 0)
      tb_fail($sformatf("PSDT %02b, %0d ranges in %0d descriptors and %0d segments: %0d of %0d bytes wrong in the firmware chunk",
                        psdt, ranges, pieces, segments, wrong, total));
  end
  fw.complete(handle, 32'd0, 32'd0, '0);
  wait_done(cmd);
endtask

task automatic test_fw_sgl_transfer();
  data_bring_up(1);
  fw.service_on = 1'b0;
  gap_fw_dsm(2'b01, 1, 1, 0);
  gap_fw_dsm(2'b10, 1, 1, 0);
  gap_fw_dsm(2'b01, 256, 5, 2);
  gap_fw_dsm(2'b10, 256, 7, 3);
  gap_fw_dsm(2'b01, 37, 3, 1);
  gap_fw_dsm(2'b10, 37, 4, 2);
  fw.service_on = 1'b1;
  drain();
endtask

// 8B. FIRMWARE TRANSFERS AT OFFSETS IN ANY ORDER
// The test takes firmware's place for a vendor admin command under PRP and a vendor I/O
// command under an SGL of segments. Each gets transfers of both directions at its 4 KiB
// offsets in a random order, the first not at offset 0, and each transfer is checked against
// the host bytes at its offset. gap_xfer_addr holds the host address of every data byte.
bit [63:0] gap_xfer_addr[$];

task automatic gap_fw_take(input bit [7:0] opcode, output bit [31:0] handle);
  bit [31:0] value;
  bit arrived;
  fw.pop_mailbox(50000, arrived, handle);
  if (!arrived) begin
    tb_fail($sformatf("command %02h never reached the mailbox", opcode));
    return;
  end
  fw.read(FW_MBOX_SQE, value);
  if (value[7:0] != opcode) tb_fail($sformatf("mailbox opcode %02h, expected %02h", value[7:0], opcode));
endtask

// One transfer, its status against the expected one and, when that is 0, its bytes
task automatic gap_fw_move(input string name, input bit [31:0] handle, input int unsigned total,
                           input int unsigned offset, input int unsigned length, input bit to_chunk,
                           input bit [14:0] expected_status, output bit ok);
  bit [31:0] status;
  bit [31:0] value;
  bit [7:0] sent[$];
  int unsigned wrong;
  longint unsigned start;
  ok = 1'b0;
  if (!to_chunk) begin
    for (int unsigned word = 0; word < length / 4; word++) begin
      value = $urandom;
      fw.write(FW_WINDOW + 4 * word, value);
      for (int i = 0; i < 4; i++) sent.push_back(value[8*i+:8]);
    end
  end
  fw.write(FW_XFER_HANDLE, handle);
  fw.write(FW_XFER_TOTAL, total);
  fw.write(FW_XFER_OFFSET, offset);
  fw.write(FW_XFER_LEN, length);
  fw.write(FW_XFER_CTRL, {31'd0, to_chunk});
  start = cycle;
  do begin
    fw.read(FW_XFER_STATUS, status);
    if (cycle - start > 30000) begin
      tb_fail($sformatf("%s: transfer at %0d of %0d bytes stayed busy", name, offset, length));
      return;
    end
  end while (status[0] || !status[1]);
  if (status[2] || status[15:3] != 0 || status[31] || status[30:16] != expected_status) begin
    tb_fail($sformatf("%s: transfer at %0d of %0d bytes %s, XFER_STATUS %h, expected status %h",
                      name, offset, length, to_chunk ? "to the chunk" : "to the host", status,
                      expected_status));
    return;
  end
  ok = 1'b1;
  if (expected_status != 0) return;
  wrong = 0;
  if (to_chunk) begin
    for (int unsigned word = 0; word < length / 4; word++) begin
      fw.read(FW_WINDOW + 4 * word, value);
      for (int i = 0; i < 4; i++)
        if (value[8*i+:8] != model.host.read8(gap_xfer_addr[offset + 4 * word + i])) wrong++;
    end
  end else begin
    wait_cycles(400);
    foreach (sent[i]) if (model.host.read8(gap_xfer_addr[offset + i]) != sent[i]) wrong++;
  end
  if (wrong != 0)
    tb_fail($sformatf("%s: transfer at %0d of %0d bytes %s: %0d bytes wrong", name, offset, length,
                      to_chunk ? "to the chunk" : "to the host", wrong));
endtask

// Every 4 KiB offset of the command once, in a random order that does not start at 0, then a
// few more at random. bad_first and bad_last give the data bytes that fail with bad_status. A
// transfer that stays busy or ends with the wrong status ends the list.
task automatic gap_fw_offsets(input string name, input bit [31:0] handle, input int unsigned total,
                              input int unsigned bad_first, input int unsigned bad_last,
                              input bit [14:0] bad_status);
  int unsigned order[$];
  for (int unsigned offset = 0; offset < total; offset += 4096) order.push_back(offset);
  order.shuffle();
  if (order[0] == 0) begin
    order.delete(0);
    order.push_back(0);
  end
  repeat (4) order.push_back(4096 * $urandom_range(0, (total - 1) / 4096));
  foreach (order[k]) begin
    int unsigned length;
    int unsigned room;
    bit [14:0] expected;
    bit ok;
    room = total - order[k] > 4096 ? 4096 : total - order[k];
    length = $urandom_range(0, 3) == 0 ? room : 4 * $urandom_range(1, room / 16);
    expected = (order[k] <= bad_last && order[k] + length > bad_first) ? bad_status : '0;
    gap_fw_move(name, handle, total, order[k], length, $urandom_range(0, 1), expected, ok);
    if (!ok) break;
  end
endtask

function automatic bit [63:0] gap_read64(input bit [63:0] addr);
  bit [63:0] value;
  for (int i = 0; i < 8; i++) value[8*i+:8] = model.host.read8(addr + i);
  return value;
endfunction

// A vendor admin command whose PRP list chains after its first entries, with a bad entry
// offset under one page when bad_page is not 0
task automatic gap_fw_prp(input int unsigned total, input int unsigned first_offset,
                          input int unsigned list_offset, input int unsigned bad_page);
  unv_tb_cmd cmd;
  bit [63:0] prp1;
  bit [63:0] prp2;
  bit [31:0] handle;
  int unsigned bad_first;
  int unsigned bad_last;
  cmd = new_cmd(0);
  model.build_prp(cmd, total, first_offset, list_offset, prp1, prp2);
  gap_xfer_addr.delete();
  foreach (cmd.ranges[k])
    for (int unsigned i = 0; i < cmd.ranges[k].length; i++) begin
      model.host.write8(cmd.ranges[k].addr + i, 8'($urandom));
      gap_xfer_addr.push_back(cmd.ranges[k].addr + i);
    end
  // the entry of a page lies wherever build_prp put it, so it is found by its value
  bad_first = '1;
  bad_last = 0;
  if (bad_page != 0) begin
    bit [63:0] slot;
    slot = prp2;
    // a page's last slot that is not the entry chains to the next list page
    while (gap_read64(slot) != cmd.ranges[bad_page].addr)
      slot = (slot[11:0] == 12'hFF8) ? gap_read64(slot) : slot + 8;
    model.host.write64(slot, cmd.ranges[bad_page].addr + 64'h80);
    bad_first = 4096 * bad_page - first_offset;
    bad_last = bad_first + 4095;
  end
  cmd.sqe = unv_tb_model::sqe_admin(8'hC7, cmd.cid, 0, prp1, prp2, total / 4, 0);
  cmd.status = '0;
  cmd.to_host = 1'b1;
  cmd.check_data = 1'b0;
  submit(cmd);
  gap_fw_take(8'hC7, handle);
  gap_fw_offsets($sformatf("PRP %0d bytes at %h, list at %h", total, first_offset, list_offset),
                 handle, total, bad_first, bad_last, status_of(SCT_GENERIC, SC_PRP_OFFSET));
  fw.complete(handle, 32'd0, 32'd0, '0);
  wait_done(cmd);
endtask

// A vendor I/O command under an SGL of short Data Blocks in segments
task automatic gap_fw_sgl(input int unsigned total, input int unsigned pieces,
                          input int unsigned segments);
  unv_tb_xfer xfer;
  unv_tb_cmd cmd;
  bit [127:0] sgl1;
  bit [31:0] handle;
  int unsigned cut;
  xfer = new_xfer(OPC_DSM, 1, 0, 1);
  xfer.use_sgl = 1'b1;
  xfer.elems.delete();
  xfer.segment_elems.delete();
  cut = 0;
  for (int unsigned k = 0; k < pieces; k++) begin
    unv_tb_sgl_elem elem;
    elem = new(SGL_DATA, k + 1 == pieces ? total - cut : total / pieces);
    cut += elem.length;
    xfer.elems.push_back(elem);
  end
  for (int unsigned k = 0; k < segments; k++)
    xfer.segment_elems.push_back(k + 1 == segments ? pieces - (segments - 1) * (pieces / segments) :
                                 pieces / segments);
  sgl1 = data_model.build_sgl(xfer);
  gap_xfer_addr.delete();
  foreach (xfer.elems[k])
    for (int unsigned i = 0; i < xfer.elems[k].length; i++) begin
      model.host.write8(xfer.elems[k].addr + i, 8'($urandom));
      gap_xfer_addr.push_back(xfer.elems[k].addr + i);
    end
  cmd = new_cmd(1);
  foreach (xfer.elems[k]) begin
    unv_tb_range range;
    range = new(xfer.elems[k].addr, xfer.elems[k].length);
    cmd.ranges.push_back(range);
  end
  cmd.to_host = 1'b1;
  cmd.check_data = 1'b0;
  cmd.sqe = unv_tb_model::sqe_io(8'h81, cmd.cid, 1, 0, 0, 0, 0);
  cmd.sqe[15:14] = 2'b01;
  cmd.sqe[319:192] = sgl1;
  cmd.status = '0;
  submit(cmd);
  gap_fw_take(8'h81, handle);
  gap_fw_offsets($sformatf("SGL %0d bytes in %0d descriptors and %0d segments", total, pieces,
                           segments), handle, total, '1, 0, '0);
  fw.complete(handle, 32'd0, 32'd0, '0);
  wait_done(cmd);
endtask

task automatic test_fw_transfer_offsets();
  data_bring_up(1);
  fw.service_on = 1'b0;
  // lists that chain after two entries and after one
  gap_fw_prp(40960, 12'h300, 12'hFE8, 0);
  gap_fw_prp(49152, 12'h000, 12'hFF0, 0);
  gap_fw_prp(24576, 12'h000, 12'h100, 0);
  gap_fw_prp(8192, 12'h000, 0, 0);
  gap_fw_prp(12288, 12'h000, 0, 0);
  gap_fw_prp(40960, 12'h000, 12'hFE8, 6);
  gap_fw_sgl(20480, 9, 3);
  gap_fw_sgl(40960, 40, 5);
  fw.service_on = 1'b1;
  drain();
endtask

// 9. A FAILED SGL WRITE WHOSE SEGMENT READ IS STILL OUT, AND ITS CONTEXT REUSED
// The write has three segments. The first data read of its second segment fails while the
// host holds the read of its third. SGL reads with one Data Block descriptor in the SQE
// follow until one gets the write's context at the FTL. They read no segment, so they are
// not ordered behind the held read, and they are checked as usual while it returns.
localparam int unsigned GAP_HELD_READ = 150000;  // extra latency of the held segment read

bit [63:0] gap_watch_addr = '1;
longint unsigned gap_watch_cycle = 0;

always @(posedge clk)
  if (rst_n && host_arvalid && host_arready && gap_watch_cycle == 0 && host_araddr <= gap_watch_addr &&
      host_araddr + 64'd32 * (host_arlen + 1) > gap_watch_addr)
    gap_watch_cycle = cycle;

task automatic gap_sgl_read(output unv_tb_cmd cmd, input bit [63:0] lba);
  unv_tb_xfer xfer;
  xfer = new_xfer(OPC_READ, 1, lba, 1);
  sgl_layout(xfer, 1, 0);
  data_io(cmd, xfer, 1);
endtask

task automatic test_sgl_stale_segment();
  unv_tb_xfer xfer;
  unv_tb_cmd cmd;
  unv_tb_cmd failed;
  unv_tb_cmd live[$];
  longint unsigned start;
  longint unsigned returns_at;
  int write_index;
  int unsigned old_tag;
  int unsigned failing;
  int unsigned issued;
  int unsigned third_start;
  int unsigned before_third;
  int unsigned cuts[$];
  bit reused;
  bit [63:0] lba;
  data_bring_up(1, 64);
  // Without reordering the host answers every read in the order it was asked, so the held
  // read would hold the failing data read and every read after it
  host.reorder = 1'b1;
  host.slow_read_cycles = GAP_HELD_READ;
  host.read_latency_min = 150;
  host.read_latency_max = 150;

  // The third segment starts a 4 KiB unit. An engine offers a request, or the rest of a
  // parked one, only once its queue holds every descriptor the request needs or is full, so a
  // unit shared by the second and third segments would hold the failing read back until the
  // held read returns.
  third_start = 4096 * $urandom_range(1, 3);
  cuts = '{$urandom_range(1, third_start - 1), third_start};
  xfer = new_xfer(OPC_WRITE, 1, 64'd30000, 32);
  sgl_layout(xfer, 9, 3, cuts);
  before_third = 0;
  for (int unsigned offset = 0; offset < third_start; before_third++)
    offset += xfer.elems[before_third].length;
  xfer.segment_elems = '{$urandom_range(1, before_third - 1), 0, xfer.elems.size() - before_third};
  xfer.segment_elems[1] = before_third - xfer.segment_elems[0];
  failed = data_build(xfer, 1);
  failing = xfer.segment_elems[0];
  host.slow_read_first.push_back(xfer.segment_addr[2]);
  host.slow_read_last.push_back(xfer.segment_addr[2] + 15);
  host.read_error_first.push_back(xfer.elems[failing].addr);
  host.read_error_last.push_back(xfer.elems[failing].addr + xfer.elems[failing].length - 1);
  gap_watch_addr = xfer.segment_addr[2];
  gap_watch_cycle = 0;
  data_model.predict(xfer, failed);
  model.controller_error(failed, SCT_GENERIC, SC_DATA_XFER_ERROR);
  data_model.forget(xfer);
  start = cycle;
  submit(failed);
  wait_done(failed, GAP_HELD_READ + 20000);
  host.read_error_first.delete();
  host.read_error_last.delete();
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  returns_at = gap_watch_cycle + 150 + GAP_HELD_READ;
  $display("MEASURE sgl_stale_segment failed write CQE %0d cycles after its third segment's read went out",
           failed.cqe_cycle - gap_watch_cycle);
  write_index = ftl_command_after(64'd30000, FTL_WRITE, start);
  if (gap_watch_cycle == 0 || !failed.done || failed.cqe_cycle >= returns_at) begin
    tb_fail("the failed write did not complete while its third segment's read was held, so its context was never free with the read out");
    host.slow_read_first.delete();
    host.slow_read_last.delete();
    drain();
    return;
  end
  if (write_index < 0) begin
    tb_fail("the failed write never reached the FTL, so its context cannot be followed from the top");
    host.slow_read_first.delete();
    host.slow_read_last.delete();
    drain();
    return;
  end
  old_tag = ftl_log_tag[write_index];

  // SGL reads until one runs in the old context, while the segment read is still held
  reused = 1'b0;
  issued = 0;
  lba = 64'd31000;
  while (!reused && cycle + 2000 < returns_at) begin
    for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
    if (live.size() < 16) begin
      gap_sgl_read(cmd, lba);
      live.push_back(cmd);
      issued++;
      lba = (lba + 1 >= 64'd33000) ? 64'd31000 : lba + 1;
    end
    @(posedge clk);
    for (int i = write_index + 1; i < ftl_log_tag.size(); i++)
      if (ftl_log_tag[i] == old_tag) reused = 1'b1;
  end
  $display("MEASURE sgl_stale_segment context %0d %s reused after %0d SGL reads, %0d cycles before the held read returned",
           old_tag, reused ? "was" : "was not", issued, returns_at - cycle);
  if (!reused) tb_fail("no later command got the failed write's context while its segment read was held");

  // the reads in flight as the old segment read returns
  while (cycle < returns_at + 500) begin
    for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
    if (live.size() < 16) begin
      gap_sgl_read(cmd, lba);
      live.push_back(cmd);
      lba = (lba + 1 >= 64'd33000) ? 64'd31000 : lba + 1;
    end
    @(posedge clk);
  end
  drain(100000);
  host.slow_read_first.delete();
  host.slow_read_last.delete();
  host.slow_read_cycles = 0;
  traffic(1, 16, 8, 64'd34000);
  drain();
endtask

// 8b. SGL REQUESTS THAT RUN OUT OF DESCRIPTORS
// An 8 KiB write, then a read of it, each with 60 descriptors over three segments, while the
// host holds the read of the second segment's first descriptor. One-block SGL commands of
// the same direction follow once the held read is out. The host reads of the writes' data,
// and the completions of both the one-block reads and the one-block writes, must come before
// the held read returns, since the FTL takes the packets of different tags in any order.
// Every command is checked against the model.
localparam int unsigned GAP_PIECE_HOLD = 6000;  // extra latency of the held segment read

bit [63:0] gap_data_addr[$];
longint unsigned gap_data_cycle[$];

always @(posedge clk)
  if (rst_n && host_arvalid && host_arready)
    foreach (gap_data_addr[i])
      if (gap_data_cycle[i] == 0 && host_araddr <= gap_data_addr[i] &&
          host_araddr + 64'd32 * (host_arlen + 1) > gap_data_addr[i])
        gap_data_cycle[i] = cycle;

task automatic test_sgl_pieces();
  unv_tb_xfer xfer;
  unv_tb_cmd long_cmd;
  unv_tb_cmd cmd;
  unv_tb_cmd quick[$];
  longint unsigned held_at;
  longint unsigned last_quick;
  data_bring_up(1, 64);
  host.reorder = 1'b1;
  host.slow_read_cycles = GAP_PIECE_HOLD;
  for (int pass = 0; pass < 2; pass++) begin
    xfer = new_xfer(pass == 0 ? OPC_WRITE : OPC_READ, 1, 64'd40000, 16);
    sgl_layout(xfer, 60, 3);
    long_cmd = data_build(xfer, 1);
    host.slow_read_first.push_back(xfer.segment_addr[1]);
    host.slow_read_last.push_back(xfer.segment_addr[1] + 15);
    gap_watch_addr = xfer.segment_addr[1];
    gap_watch_cycle = 0;
    data_submit(xfer, long_cmd);
    while (gap_watch_cycle == 0 && !long_cmd.done) @(posedge clk);
    held_at = gap_watch_cycle;
    repeat (200) @(posedge clk);

    quick.delete();
    gap_data_addr.delete();
    gap_data_cycle.delete();
    for (int k = 0; k < 8; k++) begin
      unv_tb_xfer one;
      one = new_xfer(pass == 0 ? OPC_WRITE : OPC_READ, 1, 64'd41000 + k, 1);
      sgl_layout(one, 1, 0);
      data_io(cmd, one, 1);
      quick.push_back(cmd);
      if (pass == 0) begin
        gap_data_addr.push_back(one.elems[0].addr);
        gap_data_cycle.push_back(0);
      end
    end
    if (pass == 0) begin
      bit all_read;
      all_read = 1'b0;
      while (!all_read && cycle < held_at + GAP_PIECE_HOLD + 2000) begin
        @(posedge clk);
        all_read = 1'b1;
        foreach (gap_data_cycle[i]) if (gap_data_cycle[i] == 0) all_read = 1'b0;
      end
      last_quick = cycle;
      if (all_read) begin
        last_quick = 0;
        foreach (gap_data_cycle[i])
          if (gap_data_cycle[i] > last_quick) last_quick = gap_data_cycle[i];
      end
    end else begin
      foreach (quick[k]) wait_done(quick[k]);
      last_quick = cycle;
    end
    $display("MEASURE sgl_pieces %s: eight one-block commands %s %0d cycles after the held read went out, long command %s",
             choose(pass == 0, "write", "read"), choose(pass == 0, "read from the host", "done"),
             last_quick - held_at, choose(long_cmd.done, "done", "waiting"));
    if (held_at == 0 || long_cmd.done)
      tb_fail("the long command did not wait for its held segment read");
    else if (last_quick >= held_at + GAP_PIECE_HOLD)
      tb_fail("later commands of the same direction waited for another command's segment read");
    if (pass == 0) begin
      bit all_done;
      int unsigned done_count;
      longint unsigned last_cqe;
      all_done = 1'b0;
      while (!all_done && cycle < held_at + GAP_PIECE_HOLD) begin
        @(posedge clk);
        all_done = 1'b1;
        foreach (quick[k]) if (!quick[k].done) all_done = 1'b0;
      end
      done_count = 0;
      last_cqe = held_at;
      foreach (quick[k])
        if (quick[k].done) begin
          done_count++;
          if (quick[k].cqe_cycle > last_cqe) last_cqe = quick[k].cqe_cycle;
        end
      $display("MEASURE sgl_pieces write: %0d of eight one-block writes completed while the held read was out, the last %0d cycles after it went out, long write %s",
               done_count, last_cqe - held_at, choose(long_cmd.done, "done", "waiting"));
      if (!all_done)
        tb_fail("one-block writes waited for the FTL write stream behind a write whose host data was held");
      else if (long_cmd.done)
        tb_fail("the long write completed before the one-block writes, so nothing was held");
    end
    foreach (quick[k]) wait_done(quick[k]);
    wait_done(long_cmd);
    host.slow_read_first.delete();
    host.slow_read_last.delete();
  end
  host.slow_read_cycles = 0;
  drain();
endtask

// 10. SGL SEGMENTS THAT CHAIN IN A LOOP WITHOUT DATA
// Two segments of one Segment descriptor each point at one another, and SGL1 points at the
// first. The 17th segment descriptor in a row ends the command with 0/0Dh before its segment
// is read, and nothing is written to the host.
task automatic test_sgl_loop();
  unv_tb_cmd cmd;
  bit [63:0] first;
  bit [63:0] second;
  int unsigned segment_reads;
  longint unsigned start;
  data_bring_up(1);
  for (int write = 0; write < 2; write++) begin
    first = model.alloc_pages(1) + 64'h100;
    second = model.alloc_pages(1) + 64'h200;
    data_model.write_descriptor(first, unv_tb_data_model::descriptor(second, SGL_DESC_BYTES, SGL_SEGMENT));
    data_model.write_descriptor(second, unv_tb_data_model::descriptor(first, SGL_DESC_BYTES, SGL_SEGMENT));
    cmd = new_cmd(1);
    cmd.sqe = unv_tb_model::sqe_io(write ? OPC_WRITE : OPC_READ, cmd.cid, 1, 0, 0, 64'd33000, 16'd7);
    cmd.sqe[15:14] = 2'b01;
    cmd.sqe[319:192] = unv_tb_data_model::descriptor(first, SGL_DESC_BYTES, SGL_SEGMENT);
    cmd.nsid = 1;
    cmd.slba = 64'd33000;
    cmd.blocks = 8;
    model.controller_error(cmd, SCT_GENERIC, SC_SGL_SEG_DESC);
    segment_reads = 0;
    start = cycle;
    submit(cmd);
    while (!cmd.done && cycle - start < 100000) begin
      @(posedge clk);
      if (host_arvalid && host_arready && (host_araddr == first || host_araddr == second))
        segment_reads++;
    end
    $display("MEASURE sgl_loop %s: %0d segment reads in %0d cycles", write ? "write" : "read",
             segment_reads, cycle - start);
    if (!cmd.done) tb_fail("the looping SGL never completed");
    else if (segment_reads > GAP_SGL_SEGMENTS)
      tb_fail($sformatf("the looping SGL read %0d segments, past the bound of %0d", segment_reads,
                        GAP_SGL_SEGMENTS));
  end
  traffic(1, 8, 8, 64'd34000);
  drain();
endtask

// 11. A MISSING WRITE WAIT SEEN IN THE DATA
// A plain write from SQ 2 is held at the FTL, and a pair on SQ 1 compares against the data
// that write brings. The FTL model applies a write at its completion, so a Compare issued
// before the write completes reads the old data and fails.
task automatic test_fused_write_wait_data();
  unv_tb_cmd earlier;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  longint unsigned start;
  bit [63:0] range;
  bring_up(2, 16);
  ftl.out_of_order = 1'b1;
  ftl.cpl_latency_min = 20;
  ftl.cpl_latency_max = 600;
  for (int unsigned round = 0; round < 4; round++) begin
    range = 64'd36000 + 64'd64 * round;
    start = cycle;
    gap_hold(range, 8);
    io(earlier, OPC_WRITE, 2, 1, range + round, 4);
    gap_wait_issue(range + round, FTL_WRITE, start, "the earlier write");
    fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, range, 8);
    fused_half(write, 1, OPC_WRITE, 2'b10, 1, range, 8);
    submit(compare, 1'b0);
    submit(write);
    write_landed(write);
    wait_cycles(3000);
    ftl.hold_range = 1'b0;
    wait_done(write);
  end
  drain();
endtask

// Overlapping pairs with delayed, reordered FTL completions
task automatic test_fused_overlap_reorder();
  ftl.out_of_order = 1'b1;
  ftl.cpl_latency_min = 50;
  ftl.cpl_latency_max = 3000;
  test_fused_overlap();
endtask

// SELECTION
function automatic bit is_gap_test(input string name);
  return name inside {"park_rate", "fused_three_sq", "fused_wait_full", "abort_waiting",
                      "shutdown_fused_fetched", "shutdown_fused_read_error", "abort_unfetched",
                      "fw_sgl_transfer", "fw_transfer_offsets", "sgl_stale_segment", "sgl_pieces", "sgl_loop",
                      "fused_write_wait_data", "fused_overlap_reorder", "fused_lock_shared"};
endfunction

task automatic run_gap_test(input string name);
  $display("test %s, seed %0d", name, seed);
  case (name)
    "park_rate": test_park_rate();
    "fused_three_sq": test_fused_three_sq();
    "fused_wait_full": test_fused_wait_full();
    "abort_waiting": test_abort_waiting();
    "shutdown_fused_fetched": test_shutdown_fused_fetched();
    "shutdown_fused_read_error": test_shutdown_fused_read_error();
    "abort_unfetched": test_abort_unfetched();
    "fw_sgl_transfer": test_fw_sgl_transfer();
    "fw_transfer_offsets": test_fw_transfer_offsets();
    "sgl_stale_segment": test_sgl_stale_segment();
    "sgl_pieces": test_sgl_pieces();
    "sgl_loop": test_sgl_loop();
    "fused_write_wait_data": test_fused_write_wait_data();
    "fused_overlap_reorder": test_fused_overlap_reorder();
    "fused_lock_shared": test_fused_lock_shared();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
