// DIRECTED FUSED AND ABORT CASES

// Marks an SQE already placed in its SQ with FUSE bits, in host memory and in the command
task automatic set_fuse(input unv_tb_cmd cmd, input bit [1:0] fuse);
  bit [63:0] base;
  base = model.sq[cmd.sqid].base + cmd.slot * SQE_BYTES;
  cmd.sqe[9:8] = fuse;
  model.host.write8(base + 1, cmd.sqe[15:8]);
endtask

// Keeps the expected media of a write that must not reach the media
task automatic write_kept_out(output unv_tb_cmd cmd, input int unsigned sqid,
                              input int unsigned nsid, input bit [63:0] slba,
                              input int unsigned blocks);
  bit [7:0] saved[$];
  int unsigned size;
  size = model.ns[nsid].block_bytes();
  for (int unsigned block = 0; block < blocks; block++)
    for (int unsigned offset = 0; offset < size; offset++)
      saved.push_back(model.expected_media.read8(nsid, slba + block, offset));
  io(cmd, OPC_WRITE, sqid, nsid, slba, blocks, 0, 0, 1'b0);
  for (int unsigned block = 0; block < blocks; block++)
    for (int unsigned offset = 0; offset < size; offset++)
      model.expected_media.write8(nsid, slba + block, offset, saved[block * size + offset]);
endtask

task automatic abort_cmd(output unv_tb_cmd cmd, input int unsigned sqid, input bit [15:0] cid,
                         input bit [31:0] dw0, input bit [14:0] status = '0);
  cmd = new_cmd(0);
  cmd.sqe = unv_tb_model::sqe_admin(ADM_ABORT, cmd.cid, 0, 0, 0, {cid, 16'(sqid)}, 0);
  cmd.status = status;
  cmd.dw0 = dw0;
  submit(cmd);
endtask

// Pops the next error log entry and compares it with a command that failed
task automatic check_error_log(input unv_tb_cmd cmd, input bit [15:0] location);
  bit [31:0] value;
  fw.write(FW_ERRLOG_POP, 32'd1);
  wait_cycles(4);
  fw.read(FW_ERRLOG_ID, value);
  if (value != {1'b1, 7'd0, 8'(cmd.sqid), cmd.cid})
    tb_fail($sformatf("error log: ID %08h for %s", value, cmd.name()));
  fw.read(FW_ERRLOG_STATUS_LOC, value);
  if (value != {location, 1'b0, cmd.status})
    tb_fail($sformatf("error log: status and location %08h for %s", value, cmd.name()));
  fw.read(FW_ERRLOG_LBA_LO, value);
  if (value != cmd.slba[31:0]) tb_fail($sformatf("error log: LBA %08h for %s", value, cmd.name()));
  fw.read(FW_ERRLOG_NSID, value);
  if (value != cmd.nsid) tb_fail($sformatf("error log: NSID %08h for %s", value, cmd.name()));
endtask

task automatic test_fused_smoke();
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd other;
  bring_up(2, 16);

  // A pair that matches
  io(compare, OPC_COMPARE, 1, 1, 64'd100, 2, 0, 0, 1'b0);
  io(write, OPC_WRITE, 1, 1, 64'd100, 2, 0, 0, 1'b0);
  set_fuse(compare, 2'b01);
  set_fuse(write, 2'b10);
  ring_sq(1);
  wait_done(write);

  // A Compare that fails ends its Write with 0/09h
  io(compare, OPC_COMPARE, 1, 1, 64'd100, 2, 0, 0, 1'b0);
  model.host.write8(compare.ranges[0].addr, ~model.host.read8(compare.ranges[0].addr));
  compare.status = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
  write_kept_out(write, 1, 1, 64'd100, 2);
  write.status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  set_fuse(compare, 2'b01);
  set_fuse(write, 2'b10);
  ring_sq(1);
  wait_done(write);
  wait_cycles(20);
  check_error_log(compare, 16'hFFFF);
  check_error_log(write, 16'hFFFF);

  // Halves that name different ranges
  io(compare, OPC_COMPARE, 2, 1, 64'd200, 1, 0, 0, 1'b0);
  write_kept_out(write, 2, 1, 64'd201, 1);
  compare.status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  write.status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  set_fuse(compare, 2'b01);
  set_fuse(write, 2'b10);
  ring_sq(2);
  wait_done(write);

  // A first half followed by a plain Read, and a second half alone
  io(compare, OPC_COMPARE, 1, 1, 64'd300, 1, 0, 0, 1'b0);
  compare.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  set_fuse(compare, 2'b01);
  io(other, OPC_READ, 1, 1, 64'd100, 2, 0, 0, 1'b0);
  write_kept_out(write, 2, 1, 64'd400, 1);
  write.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  set_fuse(write, 2'b10);
  ring_sq(1);
  ring_sq(2);
  wait_done(other);
  wait_done(write);

  // Plain writes around a pair on the same range, from both SQs
  for (int round = 0; round < 4; round++) begin
    io(other, OPC_WRITE, 2, 1, 64'd500, 4, 0, 0, 1'b1);
    wait_cycles(40);
    io(compare, OPC_COMPARE, 1, 1, 64'd502, 2, 0, 0, 1'b0);
    io(write, OPC_WRITE, 1, 1, 64'd502, 2, 0, 0, 1'b0);
    set_fuse(compare, 2'b01);
    set_fuse(write, 2'b10);
    ring_sq(1);
    wait_cycles(40);
    io(other, OPC_WRITE, 2, 1, 64'd503, 2, 0, 0, 1'b1);
    wait_done(other);
  end
  drain();

  // A first half left waiting when its SQ is deleted
  io(compare, OPC_COMPARE, 2, 1, 64'd600, 1, 0, 0, 1'b0);
  compare.status = status_of(SCT_GENERIC, SC_ABORT_SQ_DELETED);
  set_fuse(compare, 2'b01);
  ring_sq(2);
  wait_cycles(200);
  delete_io_queue(1'b1, 2);
  wait_done(compare);
  delete_io_queue(1'b0, 2);
  drain();
endtask

task automatic test_abort_smoke();
  unv_tb_cmd abort;
  unv_tb_cmd read;
  bring_up(2, 16);

  // Nothing to abort: a finished command, an unknown CID, SQ 0 and a missing SQ
  io(read, OPC_READ, 1, 1, 64'd10, 1);
  wait_done(read);
  abort_cmd(abort, 1, read.cid, 32'd1);
  wait_done(abort);
  abort_cmd(abort, 2, 16'h7777, 32'd1);
  wait_done(abort);
  abort_cmd(abort, 0, 16'h0001, 32'd1);
  wait_done(abort);
  abort_cmd(abort, 9, 16'h0001, 32'd1);
  wait_done(abort);

  // The reused CID after an Abort that found nothing runs normally
  traffic(2, 10, 4);
  drain();
endtask

// Two pairs on one range from two SQs: exactly one Compare matches, and the media holds the
// winner's data. Which pair wins is free, so the outcome is read from the error log.
task automatic test_fused_overlap();
  unv_tb_cmd compare[2];
  unv_tb_cmd write[2];
  bit [31:0] value;
  bit [31:0] id[2];
  bit [31:0] status[2];
  int unsigned loser;
  int unsigned winner;
  int unsigned size;
  bring_up(2, 16);
  size = model.ns[1].block_bytes();

  for (int round = 0; round < 4; round++) begin
    bit [63:0] slba;
    slba = 64'd700 + 64'(round * 8);
    for (int p = 0; p < 2; p++) io(compare[p], OPC_COMPARE, p + 1, 1, slba, 4, 0, 0, 1'b0);
    for (int p = 0; p < 2; p++) io(write[p], OPC_WRITE, p + 1, 1, slba, 4, 0, 0, 1'b0);
    for (int p = 0; p < 2; p++) begin
      set_fuse(compare[p], 2'b01);
      set_fuse(write[p], 2'b10);
      compare[p].status_mask = '0;
      write[p].status_mask = '0;
    end
    ring_sq(1);
    ring_sq(2);
    for (int p = 0; p < 2; p++) begin
      wait_done(compare[p]);
      wait_done(write[p]);
    end
    wait_cycles(20);

    // Exactly two entries: the losing Compare, then its Write
    fw.read(FW_ERRLOG_STATUS, value);
    if (value[4:0] != 5'd2) begin
      tb_fail($sformatf("overlapping pairs: %0d error log entries, expected 2", value[4:0]));
      return;
    end
    for (int e = 0; e < 2; e++) begin
      fw.write(FW_ERRLOG_POP, 32'd1);
      wait_cycles(4);
      fw.read(FW_ERRLOG_ID, id[e]);
      fw.read(FW_ERRLOG_STATUS_LOC, status[e]);
    end
    loser = (id[0][23:16] == 8'd1) ? 0 : 1;
    winner = 1 - loser;
    if (id[0] != {1'b1, 7'd0, 8'(compare[loser].sqid), compare[loser].cid}
        || status[0][14:0] != status_of(SCT_MEDIA, SC_COMPARE_FAIL))
      tb_fail($sformatf("overlapping pairs: first entry %08h %08h", id[0], status[0]));
    if (id[1] != {1'b1, 7'd0, 8'(write[loser].sqid), write[loser].cid}
        || status[1][14:0] != status_of(SCT_GENERIC, SC_FUSED_FAILED))
      tb_fail($sformatf("overlapping pairs: second entry %08h %08h", id[1], status[1]));

    // The media holds the winner's write
    for (int unsigned block = 0; block < 4; block++)
      for (int unsigned offset = 0; offset < size; offset++)
        model.expected_media.bytes.delete(unv_tb_media::key(1, slba + block, offset));
    begin
      int unsigned index = 0;
      foreach (write[winner].ranges[i])
        for (int unsigned offset = 0; offset < write[winner].ranges[i].length; offset++) begin
          model.expected_media.write8(1, write[winner].slba + index / size, index % size,
                                      model.host.read8(write[winner].ranges[i].addr + offset));
          index++;
        end
    end
  end
  drain();
endtask

// An Abort of a command still in its SQ: the SQ's CQ is full, so the command is not fetched
// until the host frees a slot, and it is then aborted where it is delivered
task automatic test_abort_in_sq();
  unv_tb_cmd first;
  unv_tb_cmd held;
  unv_tb_cmd abort;
  unv_tb_cmd more[4];
  bring_up(0);
  setup_msix(4);
  create_io_cq(1, 2, 1);
  create_io_sq(1, 16, 1);
  reap_hold[1] = 1'b1;
  io(first, OPC_READ, 1, 1, 64'd10, 1);
  wait_done(first);
  io(held, OPC_READ, 1, 1, 64'd20, 1);
  held.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  held.check_data = 1'b0;
  wait_cycles(200);
  abort_cmd(abort, 1, held.cid, 32'd0);
  wait_cycles(200);
  if (abort.done) tb_fail("abort_in_sq: the Abort completed while its command was still in the SQ");

  // Three more fill the slots, and a fifth finds none free
  for (int extra = 0; extra < 3; extra++) abort_cmd(more[extra], 1, held.cid, 32'd0);
  abort_cmd(more[3], 1, held.cid, 32'd0, status_of(SCT_CMD_SPECIFIC, 8'h03));
  wait_done(more[3]);
  reap_hold[1] = 1'b0;
  wait_done(held);
  wait_done(abort);
  drain();
endtask

// A full lock table with pairs that share lock buckets, then an Abort of a Compare that holds
// its entry while the writes of its bucket drain. Pairs 0 to 2 and 4 are in buckets of their
// own, and pair 3 shares pair 0's bucket 512 blocks away from it, so it takes the fourth entry
// and waits for pair 0's Write. The FTL holds every Write completion at first.
task automatic test_fused_lock_shared();
  unv_tb_cmd compare[5];
  unv_tb_cmd write[5];
  unv_tb_cmd earlier;
  unv_tb_cmd abort;
  bit [63:0] slba[5];
  bit [63:0] base;
  longint unsigned start;
  longint unsigned first_free;
  int index[5];
  int write_index[5];
  bring_up(6, 64);
  base = 64'd24000;
  slba = '{base, base + 64'd32, base + 64'd64, base + 64'd520, base + 64'd96};
  start = cycle;
  ftl.hold_writes = 1'b1;

  for (int unsigned pair = 0; pair < 5; pair++) begin
    fused_half(compare[pair], 1 + pair, OPC_COMPARE, 2'b01, 1, slba[pair], 8);
    fused_half(write[pair], 1 + pair, OPC_WRITE, 2'b10, 1, slba[pair], 8);
    submit(compare[pair], 1'b0);
    submit(write[pair]);
    write_landed(write[pair]);
    if (pair >= 2) wait_cycles(1500);
  end
  wait_cycles(1500);

  for (int unsigned pair = 0; pair < 3; pair++)
    if (ftl_command_after(slba[pair], FTL_WRITE, start) < 0)
      tb_fail($sformatf("shared buckets: pair %0d's Write never reached the FTL", pair));
  if (ftl_command_after(slba[3], FTL_COMPARE, start) >= 0)
    tb_fail("shared buckets: pair 3's Compare was issued while pair 0's Write, in its bucket, was held");
  if (ftl_command_after(slba[4], FTL_COMPARE, start) >= 0)
    tb_fail("shared buckets: a fifth pair's Compare was issued while four pairs held entries");
  ftl.hold_writes = 1'b0;
  for (int unsigned pair = 0; pair < 5; pair++) begin
    wait_done(compare[pair]);
    wait_done(write[pair]);
  end

  // every Compare after every write issued before it in its buckets, every Write after its
  // Compare, and the fifth pair only once an entry was free
  first_free = 64'hFFFF_FFFF_FFFF_FFFF;
  for (int unsigned pair = 0; pair < 5; pair++) begin
    index[pair] = ftl_command_after(slba[pair], FTL_COMPARE, start);
    write_index[pair] = ftl_command_after(slba[pair], FTL_WRITE, start);
    if (index[pair] < 0 || write_index[pair] < 0) begin
      tb_fail($sformatf("shared buckets: pair %0d never reached the FTL", pair));
      return;
    end
    if (pair < 4 && ftl_completion_after(ftl_log_tag[write_index[pair]], ftl_log_cycle[write_index[pair]]) < first_free)
      first_free = ftl_completion_after(ftl_log_tag[write_index[pair]], ftl_log_cycle[write_index[pair]]);
    if (ftl_log_cycle[write_index[pair]] < ftl_completion_after(ftl_log_tag[index[pair]], ftl_log_cycle[index[pair]]))
      tb_fail($sformatf("shared buckets: pair %0d's Write was issued before its Compare completed", pair));
    for (int i = 0; i < index[pair]; i++)
      if (ftl_log_cycle[i] > start && ftl_log_opc[i] == FTL_WRITE &&
          (lock_buckets(ftl_log_slba[i], ftl_log_nlb[i]) & lock_buckets(slba[pair], 7)) != '0 &&
          ftl_completion_after(ftl_log_tag[i], ftl_log_cycle[i]) > ftl_log_cycle[index[pair]])
        tb_fail($sformatf("shared buckets: pair %0d's Compare was issued before the write of LBA %0d in its bucket completed",
                          pair, ftl_log_slba[i]));
  end
  if (ftl_log_cycle[index[4]] < first_free)
    tb_fail("shared buckets: the fifth pair's Compare was issued before any entry was free");
  $display("MEASURE fused_lock_shared pair 3 Compare issued %0d cycles after pair 0's Write completed",
           ftl_log_cycle[index[3]] - ftl_completion_after(ftl_log_tag[write_index[0]], ftl_log_cycle[write_index[0]]));
  drain();

  // ABORT WHILE THE BUCKET DRAINS
  // A plain write in the pair's region is held at the FTL. The pair's Compare waits for it and
  // is aborted. A second pair on the same range then waits for the same write.
  base = 64'd26048;
  start = cycle;
  ftl.hold_nsid = 1;
  ftl.hold_first = base + 16;
  ftl.hold_last = base + 23;
  ftl.hold_range = 1'b1;
  io(earlier, OPC_WRITE, 2, 1, base + 16, 8);
  while (ftl_command_after(base + 16, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  fused_half(compare[0], 1, OPC_COMPARE, 2'b01, 1, base, 8);
  submit(compare[0], 1'b0);
  write_kept_out(write[0], 1, 1, base, 8);
  set_fuse(write[0], 2'b10);
  ring_sq(1);
  compare[0].status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  write[0].status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  wait_cycles(2000);
  abort_cmd(abort, 1, compare[0].cid, 32'd0);
  wait_done(abort, 10000);
  wait_done(compare[0], 10000);
  wait_done(write[0], 10000);
  if (ftl_command_after(base, FTL_COMPARE, start) >= 0) tb_fail("the aborted Compare reached the FTL");

  fused_half(compare[1], 3, OPC_COMPARE, 2'b01, 1, base, 8);
  fused_half(write[1], 3, OPC_WRITE, 2'b10, 1, base, 8);
  submit(compare[1], 1'b0);
  submit(write[1]);
  write_landed(write[1]);
  wait_cycles(2000);
  if (ftl_command_after(base, FTL_COMPARE, start) >= 0)
    tb_fail("the next pair's Compare was issued while the write in its bucket was still held");
  ftl.hold_range = 1'b0;
  wait_done(write[1]);
  begin
    int compare_index;
    int earlier_index;
    compare_index = ftl_command_after(base, FTL_COMPARE, start);
    earlier_index = ftl_command_after(base + 16, FTL_WRITE, start);
    if (compare_index >= 0 && earlier_index >= 0 &&
        ftl_log_cycle[compare_index] < ftl_completion_after(ftl_log_tag[earlier_index], ftl_log_cycle[earlier_index]))
      tb_fail("the next pair's Compare was issued before the write in its bucket completed");
  end
  drain();
endtask
