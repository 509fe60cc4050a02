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
