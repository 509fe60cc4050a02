// DATA-SIDE TESTS
// Included in tb_top after the other tests: SGL, protection information, throughput and the
// read completion path. run_data_test picks one by +test=NAME.

import unv_tb_data_pkg::*;

unv_tb_data_model data_model;

// NAMESPACES
// Namespace 3 + 4 (type - 1) + 2 lba4k + ext carries PI type 1 to 3 on 512 B or 4 KiB blocks,
// in separate (ext 0) or extended-LBA (ext 1) layout, with 8 bytes of metadata.
function automatic int unsigned pi_nsid(input int unsigned pi_type, input bit lba4k, input bit ext);
  return 3 + 4 * (pi_type - 1) + 2 * lba4k + ext;
endfunction

// Namespaces 15 and 16 have 8 bytes of metadata and no PI type, separate and extended
localparam int unsigned MD_NSID = 15;

task automatic setup_pi_namespaces();
  for (int ext = 0; ext < 2; ext++) begin
    model.set_ns(MD_NSID + ext, 64'h0001_0000, 1'b0, 1'b1, ext, 2'd0);
    fw.set_namespace(MD_NSID + ext);
  end
  for (int unsigned pi_type = 1; pi_type <= 3; pi_type++)
    for (int lba4k = 0; lba4k < 2; lba4k++)
      for (int ext = 0; ext < 2; ext++) begin
        int unsigned nsid;
        nsid = pi_nsid(pi_type, lba4k, ext);
        model.set_ns(nsid, lba4k ? 64'h0000_2000 : 64'h0001_0000, lba4k, 1'b1, ext, 2'(pi_type));
        fw.set_namespace(nsid);
      end
endtask

// Bring-up for data tests. MDTS is raised to 256 KiB, so a 128 KiB transfer with extended-LBA
// metadata stays inside it whether or not the metadata counts.
task automatic data_bring_up(input int unsigned pairs, input int unsigned entries = 64);
  if (data_model == null) data_model = new(model);
  bring_up(pairs, entries);
  setup_pi_namespaces();
  fw.write(FW_FEAT_MDTS, 32'd6);
  model.mdts_bytes = 256 * 1024;
endtask

// COMMAND BUILDING
function automatic unv_tb_xfer new_xfer(input bit [7:0] opcode, input int unsigned nsid,
                                        input bit [63:0] slba, input int unsigned blocks);
  unv_tb_xfer xfer;
  xfer = new();
  xfer.opcode = opcode;
  xfer.nsid = nsid;
  xfer.slba = slba;
  xfer.blocks = blocks;
  xfer.ilbrt = slba[31:0];
  xfer.lbat = 16'h5A00 + 16'(nsid);
  xfer.lbatm = 16'hFFFF;
  return xfer;
endfunction

// Every check the format has, with PRACT as given
function automatic void protect(input unv_tb_xfer xfer, input bit pract, input bit [2:0] prchk = 3'b111);
  xfer.pract = pract;
  xfer.prchk = prchk;
  if (model.ns[xfer.nsid].pit == 2'd3) xfer.prchk[PRCHK_REF] = 1'b0;
endfunction

// Splits the host stream into data descriptors at random byte cuts and at the cuts given,
// and the descriptors into segments
function automatic void sgl_layout(input unv_tb_xfer xfer, input int unsigned pieces,
                                   input int unsigned segments, input int unsigned forced[$] = {});
  int unsigned total;
  int unsigned cuts[$];
  int unsigned previous;
  int unsigned left;
  if (data_model == null) data_model = new(model);
  total = xfer.blocks * data_model.host_block_bytes(xfer);
  xfer.use_sgl = 1'b1;
  xfer.elems.delete();
  xfer.segment_elems.delete();
  foreach (forced[i]) if (forced[i] > 0 && forced[i] < total) cuts.push_back(forced[i]);
  while (cuts.size() + 1 < pieces) cuts.push_back($urandom_range(1, total - 1));
  cuts.sort();
  cuts = cuts.unique();
  previous = 0;
  foreach (cuts[i]) begin
    unv_tb_sgl_elem elem;
    elem = new(SGL_DATA, cuts[i] - previous);
    xfer.elems.push_back(elem);
    previous = cuts[i];
  end
  begin
    unv_tb_sgl_elem elem;
    elem = new(SGL_DATA, total - previous);
    xfer.elems.push_back(elem);
  end
  if (segments > xfer.elems.size()) segments = xfer.elems.size();
  if (segments == 0 && xfer.elems.size() > 1) segments = 1;
  left = xfer.elems.size();
  for (int unsigned k = 0; k < segments; k++) begin
    int unsigned take;
    take = (k + 1 == segments) ? left : $urandom_range(1, left - (segments - k - 1));
    xfer.segment_elems.push_back(take);
    left -= take;
  end
endfunction

// Builds host memory for a command; a test may spoil it before data_submit predicts it
function automatic unv_tb_cmd data_build(input unv_tb_xfer xfer, input int unsigned sqid);
  unv_tb_cmd cmd;
  if (data_model == null) data_model = new(model);
  cmd = new_cmd(sqid);
  data_model.build(xfer, cmd);
  return cmd;
endfunction

task automatic data_submit(input unv_tb_xfer xfer, input unv_tb_cmd cmd, input bit ring = 1'b1);
  data_model.predict(xfer, cmd);
  submit(cmd, ring);
endtask

task automatic data_io(output unv_tb_cmd cmd, input unv_tb_xfer xfer, input int unsigned sqid,
                       input bit ring = 1'b1);
  cmd = data_build(xfer, sqid);
  data_submit(xfer, cmd, ring);
endtask

// One of two texts; a conditional between string literals would give them equal widths
function automatic string choose(input bit which, input string when_set, input string when_clear);
  return which ? when_set : when_clear;
endfunction

task automatic expect_status(input unv_tb_cmd cmd, input string what);
  wait_done(cmd);
  $display("[%0d] %s: %s", cycle, what, status_text(cmd.status));
endtask

// SGL
// The 13 KB read of "Understanding NVMe over PCIe", section 4.3: host regions of 3 KiB, 4 KiB
// and 4 KiB. We assume, as in the base specification's own SGL example, that the remaining
// 2 KiB of the 13 KiB is discarded through a Bit Bucket between the second and third region.
// The SQE points to a segment of one data descriptor and a Segment descriptor, the next
// segment holds 4 KiB and the bit bucket and a Last Segment descriptor, and the last holds
// the final 4 KiB.
task automatic test_sgl_13k();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  int unsigned lengths[4] = '{3072, 4096, 2048, 4096};
  data_bring_up(1);
  for (int pass = 0; pass < 2; pass++) begin
    xfer = new_xfer(OPC_READ, 1, 64'd2000 + 100 * pass, 26);
    xfer.use_sgl = 1'b1;
    foreach (lengths[i]) begin
      unv_tb_sgl_elem elem;
      elem = new(i == 2 ? SGL_BUCKET : SGL_DATA, lengths[i]);
      xfer.elems.push_back(elem);
    end
    xfer.segment_elems = '{1, 2, 1};
    data_io(cmd, xfer, 1);
    wait_done(cmd);
    if (cmd.length() != 11 * 1024) tb_fail($sformatf("sgl_13k: %0d host bytes, expected 11 KiB", cmd.length()));
  end
  drain();
endtask

// SGL reads and writes of 4 KiB and 128 KiB: descriptors ending mid-page, mid-block and in
// the middle of a PI piece, chains of several segments, and a bit bucket inside a read
task automatic test_sgl_transfers(input bit long_transfers);
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  int unsigned nsids[4];
  bit [63:0] lba;
  data_bring_up(1);
  nsids = '{1, 2, pi_nsid(1, 1'b0, 1'b1), pi_nsid(2, 1'b0, 1'b0)};
  lba = 64'd4000;
  foreach (nsids[n]) begin
    int unsigned nsid;
    int unsigned blocks;
    int unsigned size;
    int unsigned forced[$];
    nsid = nsids[n];
    size = model.ns[nsid].block_bytes();
    blocks = (long_transfers ? 128 * 1024 : 4096) / size;
    if (nsid == 2) lba = 64'd200;

    for (int pass = 0; pass < 3; pass++) begin
      // write with cuts mid-block and, on the PI format, four bytes into a PI piece
      xfer = new_xfer(OPC_WRITE, nsid, lba, blocks);
      protect(xfer, 1'b0);
      forced.delete();
      forced.push_back(size / 2 + 3 * pass);
      if (model.ns[nsid].ms8) forced.push_back(data_model.host_block_bytes(xfer) - 4);
      sgl_layout(xfer, long_transfers ? 12 + 4 * pass : 3 + pass, 1 + 2 * pass, forced);
      xfer.meta_sgl = (pass == 1);
      data_io(cmd, xfer, 1);
      wait_done(cmd);

      // read it back through a different list
      xfer = new_xfer(OPC_READ, nsid, lba, blocks);
      protect(xfer, 1'b0);
      sgl_layout(xfer, long_transfers ? 9 + 3 * pass : 2 + pass, 1 + pass, forced);
      xfer.meta_sgl = (pass != 0);
      data_io(cmd, xfer, 1);
      wait_done(cmd);
      lba += blocks;
    end

    // a read with a bit bucket over the middle of the transfer
    xfer = new_xfer(OPC_READ, nsid, lba - blocks, blocks);
    protect(xfer, 1'b0);
    sgl_layout(xfer, 5, 2);
    xfer.elems[2].kind = SGL_BUCKET;
    data_io(cmd, xfer, 1);
    wait_done(cmd);
  end
  drain();
endtask

// Descriptor shapes that carry no data or more than the transfer: SGL1 as the only Data
// Block, zero-length Data Blocks, Bit Buckets in a write (they stand for no bytes), and an
// SGL longer than the transfer whose last segment ends in a descriptor of a reserved type,
// which the walk never reaches
task automatic test_sgl_shapes();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [63:0] lba;
  data_bring_up(1);
  lba = 64'd6000;
  for (int write = 1; write >= 0; write--) begin
    bit [7:0] opcode;
    opcode = write ? OPC_WRITE : OPC_READ;

    // one Data Block in the SQE
    xfer = new_xfer(opcode, 1, lba, 8);
    sgl_layout(xfer, 1, 0);
    data_io(cmd, xfer, 1);
    wait_done(cmd);

    // zero-length Data Blocks between the others, and Bit Buckets in the write
    xfer = new_xfer(opcode, 1, lba + 8, 16);
    sgl_layout(xfer, 4, 2);
    for (int i = 3; i >= 1; i -= 2) begin
      unv_tb_sgl_elem elem;
      elem = new(write && i == 3 ? SGL_BUCKET : SGL_DATA, write && i == 3 ? 1024 : 0);
      xfer.elems.insert(i, elem);
    end
    xfer.segment_elems[xfer.segment_elems.size() - 1] += 2;
    data_io(cmd, xfer, 1);
    wait_done(cmd);

    // 1,000 bytes more than the transfer, then a descriptor never reached
    xfer = new_xfer(opcode, 1, lba + 24, 16);
    sgl_layout(xfer, 3, 2);
    xfer.elems[xfer.elems.size() - 1].length += 1000;
    begin
      unv_tb_sgl_elem elem;
      elem = new(4'hE, 64);
      xfer.elems.push_back(elem);
    end
    xfer.segment_elems[xfer.segment_elems.size() - 1] += 1;
    data_io(cmd, xfer, 1);
    wait_done(cmd);
    if (!write) begin
      unv_tb_range last;
      int unsigned written;
      last = cmd.ranges[cmd.ranges.size() - 1];
      written = 0;
      wait_cycles(100);
      for (int unsigned i = last.length - 1000; i < last.length; i++)
        if (model.host.read8(last.addr + i) != 8'hDB) written++;
      if (written != 0)
        tb_fail($sformatf("%s: %0d host bytes written past the end of the transfer", cmd.name(),
                          written));
    end
  end
  drain();
endtask

// Several SGL reads in flight with reads returning out of order and interleaved, and one
// command's later segments held back so its segment reads return after data of later reads
task automatic test_sgl_segment_order();
  unv_tb_cmd cmds[$];
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  data_bring_up(2);
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  host.read_latency_min = 10;
  host.read_latency_max = 80;
  host.slow_read_cycles = 600;
  for (int i = 0; i < 8; i++) begin
    xfer = new_xfer(i % 2 ? OPC_WRITE : OPC_READ, 1, 64'd8000 + 64 * i, 64);
    sgl_layout(xfer, 10, 4);
    cmd = data_build(xfer, 1 + i % 2);
    if (i == 2)
      for (int k = 1; k < xfer.segment_addr.size(); k++) begin
        host.slow_read_first.push_back(xfer.segment_addr[k]);
        host.slow_read_last.push_back(xfer.segment_addr[k] + 15);
      end
    data_submit(xfer, cmd);
    cmds.push_back(cmd);
  end
  drain();
endtask

// Each SGL error on a read and a write, then normal traffic
task automatic test_sgl_errors();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  unv_tb_sgl_fault_e faults[7] = '{SGL_BAD_TYPE, SGL_BAD_SUBTYPE, SGL_SEGMENT_IN_LAST,
                                   SGL_SEGMENT_NOT_LAST, SGL_EMPTY_SEGMENT, SGL_ODD_SEGMENT,
                                   SGL_SHORT};
  bit [63:0] lba;
  data_bring_up(1);
  lba = 64'd12000;
  foreach (faults[f])
    for (int write = 0; write < 2; write++) begin
      xfer = new_xfer(write ? OPC_WRITE : OPC_READ, 1, lba, 16);
      sgl_layout(xfer, 4, 3);
      xfer.sgl_fault = faults[f];
      if (faults[f] == SGL_SHORT) xfer.elems[3].length -= 1;
      data_io(cmd, xfer, 1);
      expect_status(cmd, $sformatf("SGL fault %s on a %s", faults[f].name(), choose(write, "write", "read")));
      lba += 16;
    end

  // a segment read error ends with Data Transfer Error
  for (int write = 0; write < 2; write++) begin
    xfer = new_xfer(write ? OPC_WRITE : OPC_READ, 1, lba, 16);
    sgl_layout(xfer, 4, 3);
    cmd = data_build(xfer, 1);
    host.read_error_first.push_back(xfer.segment_addr[1]);
    host.read_error_last.push_back(xfer.segment_addr[1] + 15);
    data_model.predict(xfer, cmd);
    model.controller_error(cmd, SCT_GENERIC, SC_DATA_XFER_ERROR);
    if (write) data_model.forget(xfer);
    submit(cmd);
    expect_status(cmd, $sformatf("segment read error on a %s", choose(write, "write", "read")));
    lba += 16;
  end
  host.read_error_first.delete();
  host.read_error_last.delete();

  // a metadata SGL shorter than the metadata
  for (int write = 0; write < 2; write++) begin
    xfer = new_xfer(write ? OPC_WRITE : OPC_READ, pi_nsid(1, 1'b0, 1'b0), lba, 16);
    protect(xfer, 1'b0);
    if (!write) data_model.preload_pi(xfer.nsid, lba, 16, xfer.lbat, xfer.ilbrt);
    sgl_layout(xfer, 3, 2);
    xfer.meta_sgl = 1'b1;
    xfer.sgl_fault = SGL_META_SHORT;
    data_io(cmd, xfer, 1);
    expect_status(cmd, $sformatf("short metadata SGL on a %s", choose(write, "write", "read")));
    lba += 16;
  end

  // PSDT 11b is never valid
  xfer = new_xfer(OPC_READ, 1, lba, 8);
  sgl_layout(xfer, 2, 1);
  cmd = data_build(xfer, 1);
  cmd.sqe[15:14] = 2'b11;
  data_model.predict(xfer, cmd);
  model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
  submit(cmd);
  expect_status(cmd, "PSDT 11b");

  traffic(1, 16, 8, 64'd20000);
  drain();
endtask

// BIT BUCKETS OVER 4 KIB UNITS
// A 4 KiB block's tuple comes with its last piece, and a unit whose data all go to Bit
// Buckets has no data segment ahead of its PI segment to hold it back. The read stream runs
// at 5 to 25 % of its rate, so the first piece of a unit lands long before its tuple.
localparam int unsigned BUCKET_SHAPES = 7;

bit bucket_watch = 1'b0;
int unsigned bucket_pi_early = 0;  // PI segments stored before their chunk's tuple was taken
int unsigned bucket_pi_released = 0;
int unsigned bucket_pi_short = 0;  // released to wait for fewer pieces than the whole block

// The netlist of the gate-level tests keeps no names inside the units
`ifndef UNV_GATES
always @(posedge clk)
  if (rst_n && bucket_watch) begin
    if (dut.u_dma.u_rel.in_valid && dut.u_dma.u_rel.in_ready &&
        dut.u_dma.u_rel.in_target == SEG_PI && !dut.u_dma.u_rel.in_err &&
        dut.u_dma.u_rel.taken[dut.u_dma.u_rel.in_chunk] < 4'd8)
      bucket_pi_early++;
    if (dut.u_dma.u_rel.out_valid && dut.u_dma.u_rel.out_ready &&
        dut.u_dma.u_rel.out_target == SEG_PI && dut.u_dma.u_rel.out_bytes &&
        !dut.u_dma.u_rel.out_drop) begin
      bucket_pi_released++;
      if (dut.u_dma.u_rel.out_need != 4'd8) bucket_pi_short++;
    end
  end
`endif

function automatic string bucket_shape_name(input int unsigned shape);
  case (shape)
    0: return "one bucket over a unit";
    1: return "a unit in three buckets and an empty one";
    2: return "one bucket from the unit before over a unit";
    3: return "two units in a row";
    4: return "every unit";
    5: return "a bucket over the first part of a unit";
    default: return "one bucket over a unit and part of its tuple";
  endcase
endfunction

// Bit Buckets over the stream spans of one shape, and data descriptors cut at random around
// them. ending returns the units whose last data byte goes to a bucket.
function automatic void bucket_layout(input unv_tb_xfer xfer, input int unsigned shape,
                                      ref int unsigned ending[$]);
  int unsigned host_block;
  int unsigned unit;
  int unsigned first[$];
  int unsigned length[$];
  int unsigned forced[$];
  int unsigned position;
  host_block = data_model.host_block_bytes(xfer);
  unit = $urandom_range(shape == 2 ? 1 : 0, xfer.blocks - (shape == 3 ? 2 : 1));
  ending.delete();
  case (shape)
    0, 1: begin
      first = '{unit * host_block};
      length = '{4096};
      ending = '{unit};
    end
    2: begin
      first = '{unit * host_block - 1000};
      length = '{5096};
      ending = '{unit - 1, unit};
    end
    3: begin
      first = '{unit * host_block, (unit + 1) * host_block};
      length = '{4096, 4096};
      ending = '{unit, unit + 1};
    end
    4:
    for (int unsigned block = 0; block < xfer.blocks; block++) begin
      first.push_back(block * host_block);
      length.push_back(4096);
      ending.push_back(block);
    end
    5: begin
      first = '{unit * host_block};
      length = '{$urandom_range(1, 4095)};
    end
    default: begin
      first = '{unit * host_block};
      length = '{4099};
      ending = '{unit};
    end
  endcase

  foreach (first[i]) begin
    forced.push_back(first[i]);
    forced.push_back(first[i] + length[i]);
  end
  if (shape == 1) begin
    forced.push_back(first[0] + $urandom_range(1, 2047));
    forced.push_back(first[0] + $urandom_range(2048, 4095));
  end
  sgl_layout(xfer, forced.size() + $urandom_range(1, 6), $urandom_range(1, 4), forced);
  position = 0;
  foreach (xfer.elems[e]) begin
    foreach (first[i])
      if (position >= first[i] && position < first[i] + length[i]) xfer.elems[e].kind = SGL_BUCKET;
    position += xfer.elems[e].length;
  end

  // an empty bucket after the unit's first one, in the same segment
  if (shape == 1) begin
    unv_tb_sgl_elem empty;
    int unsigned at;
    int unsigned held;
    at = 0;
    while (xfer.elems[at].kind != SGL_BUCKET) at++;
    empty = new(SGL_BUCKET, 0);
    xfer.elems.insert(at + 1, empty);
    held = 0;
    foreach (xfer.segment_elems[k]) begin
      held += xfer.segment_elems[k];
      if (at < held) begin
        xfer.segment_elems[k]++;
        break;
      end
    end
  end
endfunction

// The tuple bytes of one unit that reach the host, against the media. Returns how many were
// compared.
function automatic int unsigned check_unit_tuple(input unv_tb_xfer xfer, input unv_tb_cmd cmd,
                                                 input int unsigned unit, input string shape);
  bit [63:0] addrs[$];
  int unsigned skip_first[$];
  int unsigned skip_length[$];
  bit [63:0] tuple;
  int unsigned compared;
  int unsigned wrong;
  data_model.range_addresses(cmd, addrs);
  data_model.bucket_spans(xfer, skip_first, skip_length);
  tuple = media_tuple(model.expected_media, xfer.nsid, xfer.slba + unit, 4096);
  compared = 0;
  wrong = 0;
  for (int unsigned i = 0; i < PI_BYTES; i++) begin
    int index;
    index = data_model.tuple_index(xfer, addrs.size(), unit, i, skip_first, skip_length);
    if (index < 0) continue;
    compared++;
    if (model.host.read8(addrs[index]) != tuple_host_byte(tuple, i)) wrong++;
  end
  if (wrong != 0)
    tb_fail($sformatf("%s, %s: %0d of %0d tuple bytes of unit %0d wrong at the host",
                      cmd.name(), shape, wrong, compared, unit));
  return compared;
endfunction

// Reads on PI type 1 with 4 KiB blocks, with separate metadata at a contiguous MPTR, through
// a metadata SGL, and in extended LBA, each shape on one command
task automatic test_sgl_bucket_units();
  unv_tb_cmd cmds[$];
  unv_tb_xfer xfers[$];
  int unsigned shapes[$];
  int unsigned check_cmd[$];  // command and unit of every unit whose data end in a bucket
  int unsigned check_unit[$];
  int unsigned tuple_bytes;
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [63:0] lba;
  data_bring_up(1, 64);
  ftl.out_of_order = 1'b1;

  // every chunk's PI slot holds a tuple of other blocks, so a tuple read too early shows
  for (int ext = 0; ext < 2; ext++) begin
    int unsigned nsid;
    nsid = pi_nsid(1, 1'b1, ext);
    data_model.preload_pi(nsid, 64'd3000, 40, 16'h5A00 + 16'(nsid), 32'd3000);
    xfer = new_xfer(OPC_READ, nsid, 64'd3000, 40);
    protect(xfer, 1'b0);
    data_io(cmd, xfer, 1);
    wait_done(cmd);
  end

  bucket_watch = 1'b1;
  tuple_bytes = 0;
  lba = 64'd1000;
  for (int layout = 0; layout < 3; layout++) begin
    int unsigned nsid;
    int unsigned count;
    nsid = pi_nsid(1, 1'b1, layout == 2);
    count = (layout == 2) ? BUCKET_SHAPES : BUCKET_SHAPES - 1;
    cmds.delete();
    xfers.delete();
    shapes.delete();
    check_cmd.delete();
    check_unit.delete();
    ftl.rd_valid_pct = $urandom_range(5, 25);
    for (int unsigned shape = 0; shape < count; shape++) begin
      int unsigned ending[$];
      xfer = new_xfer(OPC_READ, nsid, lba, $urandom_range(3, 6));
      protect(xfer, 1'b0);
      data_model.preload_pi(nsid, lba, xfer.blocks, xfer.lbat, 32'(lba));
      bucket_layout(xfer, shape, ending);
      xfer.meta_sgl = (layout == 1);
      cmd = data_build(xfer, 1);
      data_submit(xfer, cmd, 1'b0);
      foreach (ending[i]) begin
        check_cmd.push_back(cmds.size());
        check_unit.push_back(ending[i]);
      end
      cmds.push_back(cmd);
      xfers.push_back(xfer);
      shapes.push_back(shape);
      lba += 8;
    end
    ring_sq(1);
    foreach (cmds[i]) wait_done(cmds[i]);
    foreach (check_cmd[i])
      tuple_bytes += check_unit_tuple(xfers[check_cmd[i]], cmds[check_cmd[i]], check_unit[i],
                                      bucket_shape_name(shapes[check_cmd[i]]));
    $display("sgl_bucket_pi_4k %s: %0d commands, read stream at %0d %%, %0d units end in buckets",
             choose(layout == 2, "extended", choose(layout == 1, "metadata SGL", "MPTR")),
             cmds.size(), ftl.rd_valid_pct, check_cmd.size());
    ftl.rd_valid_pct = 100;
  end
  bucket_watch = 1'b0;

  $display("sgl_bucket_pi_4k: %0d tuple bytes of those units checked at the host", tuple_bytes);
  $display("sgl_bucket_pi_4k: %0d PI segments released, %0d stored before their tuple was taken",
           bucket_pi_released, bucket_pi_early);
  $display("sgl_bucket_pi_4k: %0d released to wait for fewer than eight pieces", bucket_pi_short);
  if (tuple_bytes == 0)
    tb_fail("sgl_bucket_pi_4k: no tuple of a unit ending in a bucket was checked");
  if (bucket_pi_early == 0)
    tb_fail("sgl_bucket_pi_4k: no PI segment was stored before its tuple was taken");
  if (bucket_pi_short != 0)
    tb_fail($sformatf("sgl_bucket_pi_4k: %0d PI segments left before their block's last piece",
                      bucket_pi_short));
  drain();
endtask

// PROTECTION INFORMATION
// One PI type on both formats and both layouts, PRACT off and on: writes with every check,
// read back with every check, and reads of preloaded blocks
task automatic test_pi_type(input int unsigned pi_type);
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  data_bring_up(1);
  for (int lba4k = 0; lba4k < 2; lba4k++)
    for (int ext = 0; ext < 2; ext++)
      for (int pract = 0; pract < 2; pract++) begin
        int unsigned nsid;
        int unsigned blocks;
        bit [63:0] lba;
        nsid = pi_nsid(pi_type, lba4k, ext);
        blocks = lba4k ? 3 : 17;
        lba = 64'd100 + 64 * pract;

        xfer = new_xfer(OPC_WRITE, nsid, lba, blocks);
        protect(xfer, pract);
        xfer.first_offset = 12'h200;
        data_io(cmd, xfer, 1);
        wait_done(cmd);

        xfer = new_xfer(OPC_READ, nsid, lba, blocks);
        protect(xfer, pract);
        xfer.first_offset = 12'h040;
        data_io(cmd, xfer, 1);
        wait_done(cmd);

        // type 3 refuses a reference tag check
        if (pi_type == 3 && pract == 0) begin
          xfer = new_xfer(OPC_READ, nsid, lba, blocks);
          xfer.prchk = 3'b111;
          data_io(cmd, xfer, 1);
          expect_status(cmd, "type 3 read with the reference tag check");
        end

        // preloaded blocks, with an application tag mask that hides the low byte
        data_model.preload_pi(nsid, lba + 32, blocks, 16'h5A00 + 16'(nsid) ^ 16'h0033,
                              pi_type == 3 ? 32'h1234_5678 : 32'(lba + 32), pi_type != 3);
        xfer = new_xfer(OPC_READ, nsid, lba + 32, blocks);
        protect(xfer, !pract);
        xfer.lbatm = 16'hFF00;
        data_io(cmd, xfer, 1);
        wait_done(cmd);
      end
  drain();
endtask

// After a failed read check, no byte of a block that lands after the failing one may reach
// the host
task automatic check_unwritten_from(input unv_tb_xfer xfer, input unv_tb_cmd cmd,
                                    input int unsigned block);
  bit [63:0] addrs[$];
  int unsigned size;
  int unsigned host_block;
  int unsigned written;
  wait_cycles(100);
  data_model.range_addresses(cmd, addrs);
  size = model.ns[xfer.nsid].block_bytes();
  host_block = data_model.host_block_bytes(xfer);
  written = 0;
  for (int unsigned i = block * host_block; i < xfer.blocks * host_block; i++)
    if (model.host.read8(addrs[i]) != 8'hDB) written++;
  if (data_model.separate_metadata(xfer))
    for (int unsigned i = block * PI_BYTES; i < xfer.blocks * PI_BYTES; i++)
      if (model.host.read8(addrs[xfer.blocks * size + i]) != 8'hDB) written++;
  if (written != 0)
    tb_fail($sformatf("%s: %0d host bytes of block %0d or later were written after a check failed",
                      cmd.name(), written, block));
endtask

// A guard, an application tag and a reference tag error each in a read and in a write, on
// PI type 1 in both layouts, then the escape values that turn the checks off
task automatic test_pi_errors();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [63:0] flips[3] = '{64'h0001_0000_0000_0000, 64'h0000_0100_0000_0000, 64'h0000_0000_0000_0010};
  string names[3] = '{"guard", "application tag", "reference tag"};
  bit [63:0] lba;
  data_bring_up(1);
  lba = 64'd1000;
  for (int ext = 0; ext < 2; ext++)
    foreach (flips[e]) begin
      int unsigned nsid;
      nsid = pi_nsid(1, 1'b0, ext);

      // write: the host tuple of block 5 is spoilt
      xfer = new_xfer(OPC_WRITE, nsid, lba, 16);
      protect(xfer, 1'b0);
      cmd = data_build(xfer, 1);
      for (int i = 0; i < PI_BYTES; i++)
        if (tuple_host_byte(flips[e], i) != 0) begin
          bit [63:0] addr;
          addr = data_model.tuple_address(xfer, cmd, 5, i);
          model.host.write8(addr, model.host.read8(addr) ^ tuple_host_byte(flips[e], i));
        end
      data_submit(xfer, cmd);
      expect_status(cmd, $sformatf("%s error in a write, %s", names[e], choose(ext, "extended", "separate")));

      // read: the stored tuple of block 11 is spoilt
      data_model.preload_pi(nsid, lba + 16, 16, 16'h5A00 + 16'(nsid), 32'(lba + 16));
      data_model.corrupt_media_tuple(nsid, lba + 16 + 11, flips[e]);
      xfer = new_xfer(OPC_READ, nsid, lba + 16, 16);
      protect(xfer, 1'b0);
      data_io(cmd, xfer, 1);
      expect_status(cmd, $sformatf("%s error in a read, %s", names[e], choose(ext, "extended", "separate")));
      check_unwritten_from(xfer, cmd, 12);
      lba += 32;
    end

  // escape values: application tag FFFFh turns type 1 checks off, and type 3 needs the
  // reference tag FFFFFFFFh as well
  for (int pi_type = 1; pi_type <= 3; pi_type += 2) begin
    int unsigned nsid;
    nsid = pi_nsid(pi_type, 1'b0, 1'b1);
    data_model.preload_pi(nsid, lba, 8, 16'hFFFF, pi_type == 3 ? 32'hFFFF_FFFF : 32'(lba),
                          pi_type != 3);
    data_model.corrupt_media_tuple(nsid, lba + 3, 64'h00FF_0000_0000_0000);
    xfer = new_xfer(OPC_READ, nsid, lba, 8);
    protect(xfer, 1'b0);
    data_io(cmd, xfer, 1);
    expect_status(cmd, $sformatf("escape values on type %0d", pi_type));

    // type 3 never checks the reference tag
    if (pi_type != 3) begin
      lba += 16;
      continue;
    end
    data_model.preload_pi(nsid, lba + 8, 8, 16'h5A00 + 16'(nsid), 32'hCAFE_0000, 1'b0);
    data_model.corrupt_media_tuple(nsid, lba + 9, 64'h0000_0000_0000_0F00);
    xfer = new_xfer(OPC_READ, nsid, lba + 8, 8);
    protect(xfer, 1'b0);
    xfer.ilbrt = 32'hCAFE_0000;
    data_io(cmd, xfer, 1);
    expect_status(cmd, $sformatf("reference tag change on type %0d", pi_type));
    lba += 16;
  end

  traffic(1, 16, 8, 64'd30000);
  drain();
endtask

// The error log after PI errors: one entry a failed command, in completion order, with the
// status, SQ ID, CID, NSID, the LBA of the failing block and location FFFFh. The failing
// blocks sit in the first, second and middle units of 512 B and 4 KiB commands.
task automatic test_pi_error_log();
  unv_tb_cmd cmds[$];
  int unsigned fail_blocks[$];
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [31:0] value;
  data_bring_up(1);

  // a guard error in block 5 of a write
  xfer = new_xfer(OPC_WRITE, pi_nsid(1, 1'b0, 1'b0), 64'd300, 16);
  protect(xfer, 1'b0);
  cmd = data_build(xfer, 1);
  begin
    bit [63:0] addr;
    addr = data_model.tuple_address(xfer, cmd, 5, 1);
    model.host.write8(addr, model.host.read8(addr) ^ 8'h01);
  end
  data_submit(xfer, cmd);
  wait_done(cmd);
  cmds.push_back(cmd);
  fail_blocks.push_back(5);

  // an application tag error in block 11 of a read
  data_model.preload_pi(pi_nsid(2, 1'b0, 1'b1), 64'd400, 16, 16'h5A00 + 16'(pi_nsid(2, 1'b0, 1'b1)),
                        32'h0000_7000);
  data_model.corrupt_media_tuple(pi_nsid(2, 1'b0, 1'b1), 64'd411, 64'h0000_0400_0000_0000);
  xfer = new_xfer(OPC_READ, pi_nsid(2, 1'b0, 1'b1), 64'd400, 16);
  protect(xfer, 1'b0);
  xfer.ilbrt = 32'h0000_7000;
  data_io(cmd, xfer, 1);
  wait_done(cmd);
  cmds.push_back(cmd);
  fail_blocks.push_back(11);

  // a guard error in block 12, the middle block, of a 25-block read: the second of four units
  data_model.preload_pi(pi_nsid(1, 1'b0, 1'b0), 64'd500, 25,
                        16'h5A00 + 16'(pi_nsid(1, 1'b0, 1'b0)), 32'd500);
  data_model.corrupt_media_tuple(pi_nsid(1, 1'b0, 1'b0), 64'd512, 64'h0001_0000_0000_0000);
  xfer = new_xfer(OPC_READ, pi_nsid(1, 1'b0, 1'b0), 64'd500, 25);
  protect(xfer, 1'b0);
  data_io(cmd, xfer, 1);
  wait_done(cmd);
  cmds.push_back(cmd);
  fail_blocks.push_back(12);

  // a reference tag error in block 4, the middle block, of a 9-block write on 4 KiB blocks,
  // where every block is a unit of its own
  xfer = new_xfer(OPC_WRITE, pi_nsid(1, 1'b1, 1'b1), 64'd600, 9);
  protect(xfer, 1'b0);
  cmd = data_build(xfer, 1);
  begin
    bit [63:0] addr;
    addr = data_model.tuple_address(xfer, cmd, 4, 7);
    model.host.write8(addr, model.host.read8(addr) ^ 8'h10);
  end
  data_submit(xfer, cmd);
  wait_done(cmd);
  cmds.push_back(cmd);
  fail_blocks.push_back(4);

  fw.read(FW_ERRLOG_STATUS, value);
  if (value[4:0] != cmds.size())
    tb_fail($sformatf("ERRLOG_STATUS reads %h, expected %0d entries", value, cmds.size()));
  foreach (cmds[i]) begin
    bit [31:0] id;
    bit [31:0] status_loc;
    bit [31:0] lba_low;
    bit [31:0] lba_high;
    bit [31:0] nsid;
    fw.write(FW_ERRLOG_POP, 32'd1);
    wait_cycles(20);
    fw.read(FW_ERRLOG_ID, id);
    fw.read(FW_ERRLOG_STATUS_LOC, status_loc);
    fw.read(FW_ERRLOG_LBA_LO, lba_low);
    fw.read(FW_ERRLOG_LBA_HI, lba_high);
    fw.read(FW_ERRLOG_NSID, nsid);
    if (id != {1'b1, 7'd0, 8'(cmds[i].sqid), cmds[i].cid})
      tb_fail($sformatf("error log entry %0d: ID %h, expected SQ %0d CID %h", i, id, cmds[i].sqid,
                        cmds[i].cid));
    if (status_loc != {16'hFFFF, 1'b0, cmds[i].status})
      tb_fail($sformatf("error log entry %0d: status and location %h, expected %h", i,
                        status_loc, {16'hFFFF, 1'b0, cmds[i].status}));
    if (cmds[i].status == '0)
      tb_fail($sformatf("error log entry %0d: the command completed without an error", i));
    if ({lba_high, lba_low} != cmds[i].slba + fail_blocks[i])
      tb_fail($sformatf("error log entry %0d: LBA %0d, expected %0d (SLBA %0d, block %0d)", i,
                        {lba_high, lba_low}, cmds[i].slba + fail_blocks[i], cmds[i].slba,
                        fail_blocks[i]));
    if (nsid != cmds[i].nsid)
      tb_fail($sformatf("error log entry %0d: NSID %0d, expected %0d", i, nsid, cmds[i].nsid));
  end
  drain();
endtask

// RANDOM DATA TRAFFIC
// PRP and SGL, every PI format, PRACT on and off, and now and then an SGL or PI fault, with
// backpressure on every port
task automatic random_data_command(input int unsigned sqid, input int unsigned index,
                                   input int unsigned max_bytes, input bit faults,
                                   input bit pi_only);
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  int unsigned nsid;
  int unsigned size;
  int unsigned blocks;
  bit [63:0] lba;
  bit write;
  if (pi_only || $urandom_range(0, 3) != 0)
    nsid = pi_nsid($urandom_range(1, 3), $urandom_range(0, 1), $urandom_range(0, 1));
  else nsid = $urandom_range(0, 1) ? MD_NSID + $urandom_range(0, 1) : $urandom_range(1, 2);
  size = model.ns[nsid].block_bytes();
  blocks = $urandom_range(1, max_bytes / size);

  // every command in flight has LBAs of its own: 128 KiB of them by queue and index
  lba = 64'(index) * (128 * 1024 / size) + 64'(sqid) * 64'd4096 * 1024 / size;
  write = $urandom_range(0, 1);
  xfer = new_xfer(write ? OPC_WRITE : OPC_READ, nsid, lba, blocks);
  if (model.ns[nsid].ms8) begin
    protect(xfer, $urandom_range(0, 1));
    xfer.prchk = 3'($urandom_range(0, 7));
  end
  xfer.first_offset = 4 * $urandom_range(0, 1023);
  xfer.list_offset = 8 * $urandom_range(0, 511);
  if (!pi_only && $urandom_range(0, 1)) begin
    sgl_layout(xfer, $urandom_range(1, 8), $urandom_range(0, 3));
    xfer.meta_sgl = $urandom_range(0, 1);

    // now and then an SGL fault, on lists of two segments or more
    if (faults && xfer.segment_elems.size() >= 2 && $urandom_range(0, 9) == 0) begin
      unv_tb_sgl_fault_e choices[7] = '{SGL_BAD_TYPE, SGL_BAD_SUBTYPE, SGL_SEGMENT_IN_LAST,
                                        SGL_SEGMENT_NOT_LAST, SGL_EMPTY_SEGMENT, SGL_ODD_SEGMENT,
                                        SGL_SHORT};
      xfer.sgl_fault = choices[$urandom_range(0, 6)];
      if (xfer.sgl_fault == SGL_SHORT) xfer.elems[xfer.elems.size() - 1].length -= 1;
    end
  end
  if (model.ns[nsid].pit != 0 && !write)
    data_model.preload_pi(nsid, lba, blocks, xfer.lbat,
                          model.ns[nsid].pit == 1 ? 32'(lba) : xfer.ilbrt, model.ns[nsid].pit != 3);
  cmd = data_build(xfer, sqid);
  if (faults && xfer.sgl_fault == SGL_OK && $urandom_range(0, 9) == 0) begin
    int unsigned block;
    block = $urandom_range(0, blocks - 1);
    if (write && data_model.pi_on_link(xfer)) begin
      bit [63:0] addr;
      addr = data_model.tuple_address(xfer, cmd, block, $urandom_range(0, 7));
      model.host.write8(addr, ~model.host.read8(addr));
    end else if (!write && model.ns[nsid].ms8)
      data_model.corrupt_media_tuple(nsid, lba + block, 64'd1 << $urandom_range(0, 63));
  end
  data_submit(xfer, cmd);
endtask

task automatic data_traffic(input int unsigned sqid, input int unsigned count,
                            input int unsigned max_bytes, input bit faults, input bit pi_only);
  for (int unsigned i = 0; i < count; i++) random_data_command(sqid, i, max_bytes, faults, pi_only);
endtask

task automatic test_data_random(input int unsigned pairs, input int unsigned commands,
                                input int unsigned max_bytes, input bit faults,
                                input bit pi_only, input int unsigned percent);
  data_bring_up(pairs, 32);
  if (percent < 100) set_backpressure(percent);
  ep_max_payload <= 3'($urandom_range(0, 2));
  ep_max_read_req <= 3'($urandom_range(0, 3));
  for (int unsigned qid = 1; qid <= pairs; qid++) begin
    automatic int unsigned queue = qid;
    fork
      data_traffic(queue, commands, max_bytes, faults, pi_only);
    join_none
  end
  wait fork;
  drain(2_000_000);
endtask

// THROUGHPUT
// Data bytes moved each way over a window, PI not counted. A page map says, for every host
// page a data buffer uses, where its bytes sit in their command's host stream.
typedef struct {
  bit [63:0] first;
  bit [63:0] last;
  longint unsigned stream;
  bit metadata;
  int unsigned period;  // host block with inline PI, 0 without
  int unsigned data_bytes;  // data bytes at the start of each period
} tput_page_t;

tput_page_t tput_pages[bit [51:0]];
bit tput_counting = 1'b0;
longint unsigned tput_read_bytes = 0;
longint unsigned tput_write_bytes = 0;
bit [63:0] tput_ar_addr[bit [7:0]][$];
int unsigned tput_r_beat[bit [7:0]];
bit [63:0] tput_aw_addr[$];
int unsigned tput_w_beat = 0;
longint unsigned tput_ftl_write_beats = 0;
longint unsigned tput_ftl_read_beats = 0;
longint unsigned tput_data_ars = 0;  // read requests into the commands' buffers
longint unsigned tput_data_aws = 0;  // write requests into the commands' buffers

function automatic void tput_register(input unv_tb_xfer xfer, input unv_tb_cmd cmd);
  longint unsigned stream;
  int unsigned meta_range;
  stream = 0;
  meta_range = data_model.separate_metadata(xfer) ? cmd.ranges.size() - 1 : cmd.ranges.size();
  foreach (cmd.ranges[i]) begin
    bit [63:0] addr;
    int unsigned left;
    addr = cmd.ranges[i].addr;
    left = cmd.ranges[i].length;
    while (left != 0) begin
      tput_page_t page;
      int unsigned piece;
      piece = PAGE_BYTES - addr[11:0];
      if (piece > left) piece = left;
      page.first = addr;
      page.last = addr + piece - 1;
      page.stream = stream;
      page.metadata = (i >= meta_range);
      page.period = (model.ns[xfer.nsid].ext && data_model.pi_on_link(xfer)) ?
          data_model.host_block_bytes(xfer) : 0;
      page.data_bytes = model.ns[xfer.nsid].block_bytes();
      tput_pages[addr[63:12]] = page;
      addr += piece;
      left -= piece;
      if (!page.metadata) stream += piece;
    end
  end
endfunction

function automatic int unsigned tput_data_bytes(input bit [63:0] aligned, input bit [31:0] lanes);
  int unsigned count;
  tput_page_t page;
  count = 0;
  if (!tput_pages.exists(aligned[63:12])) return 0;
  page = tput_pages[aligned[63:12]];
  if (page.metadata) return 0;
  for (int lane = 0; lane < 32; lane++) begin
    bit [63:0] addr;
    addr = aligned + lane;
    if (!lanes[lane] || addr < page.first || addr > page.last) continue;
    if (page.period == 0 || (page.stream + (addr - page.first)) % page.period < page.data_bytes)
      count++;
  end
  return count;
endfunction

always @(posedge clk) begin
  if (rst_n && tput_counting) begin
    if (ftl_wr_tvalid && ftl_wr_tready) tput_ftl_write_beats++;
    if (ftl_rd_tvalid && ftl_rd_tready) tput_ftl_read_beats++;
    if (host_arvalid && host_arready && host_arid < ARID_FETCH_BASE &&
        tput_pages.exists(host_araddr[63:12]))
      tput_data_ars++;
    if (host_awvalid && host_awready && tput_pages.exists(host_awaddr[63:12])) tput_data_aws++;
  end
  if (rst_n && tput_pages.num() != 0) begin
    if (host_arvalid && host_arready && host_arid < ARID_FETCH_BASE)
      tput_ar_addr[host_arid].push_back(host_araddr);
    if (host_rvalid && host_rready && host_rid < ARID_FETCH_BASE &&
        tput_ar_addr.exists(host_rid) && tput_ar_addr[host_rid].size() != 0) begin
      bit [63:0] start;
      bit [63:0] aligned;
      bit [31:0] lanes;
      int unsigned beat;
      start = tput_ar_addr[host_rid][0];
      beat = tput_r_beat.exists(host_rid) ? tput_r_beat[host_rid] : 0;
      aligned = {start[63:5], 5'd0} + 32 * beat;
      lanes = (beat == 0) ? ~32'd0 << start[4:0] : ~32'd0;
      if (tput_counting) tput_read_bytes += tput_data_bytes(aligned, lanes);
      tput_r_beat[host_rid] = beat + 1;
      if (host_rlast) begin
        void'(tput_ar_addr[host_rid].pop_front());
        tput_r_beat[host_rid] = 0;
      end
    end
    if (host_awvalid && host_awready) tput_aw_addr.push_back(host_awaddr);
    if (host_wvalid && host_wready && tput_aw_addr.size() != 0) begin
      bit [63:0] aligned;
      aligned = {tput_aw_addr[0][63:5], 5'd0} + 32 * tput_w_beat;
      if (tput_counting) tput_write_bytes += tput_data_bytes(aligned, host_wstrb);
      tput_w_beat++;
      if (host_wlast) begin
        void'(tput_aw_addr.pop_front());
        tput_w_beat = 0;
      end
    end
  end
end

// 128 KiB sequential reads and writes, evenly mixed on four SQs, 512 B payloads and read
// requests, 600 cycles of host latency on reads and write responses, read data interleaved
// between IDs every beat, the FTL always ready with 10 to 50 cycles of media latency, its
// read packets alternating at random between the ready Reads and its completions out of order.
// layout: 0 no PI, 1 type 1 separate metadata, 2 type 1 extended LBA.
localparam longint unsigned TPUT_WARMUP = 6000;
localparam longint unsigned TPUT_WINDOW = 40000;
localparam real TPUT_TARGET_GBPS = 13.5;
localparam int unsigned TPUT_IN_FLIGHT = 16;  // commands of each direction

// Host requests for the buffers, per 512 B block moved each way. With 512 B payloads and read
// requests, a 4 KiB unit of eight 512 B blocks carries 4,160 B in extended LBA (4,096 B and a
// 64 B metadata piece in separate layout), so it needs at least nine requests, 1.125 a block,
// and a little more where a cut misses a 512 B boundary. We allow ten a unit. A PI piece sent
// or fetched on its own costs one more request a block and ends near two.
localparam real TPUT_MAX_REQUESTS_PER_BLOCK = 1.25;

// One command of the load, on LBAs of its own
function automatic unv_tb_cmd tput_command(input int unsigned layout, input int unsigned nsid,
                                           input int unsigned index, input bit write,
                                           input int unsigned sqid);
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [63:0] lba;
  lba = 64'd256 * (index % 256);
  xfer = new_xfer(write ? OPC_WRITE : OPC_READ, nsid, lba, 256);
  if (layout != 0) protect(xfer, 1'b0);
  if (layout != 0 && !write) data_model.preload_pi(nsid, lba, 256, xfer.lbat, xfer.ilbrt);
  cmd = data_build(xfer, sqid);
  tput_register(xfer, cmd);
  data_model.predict(xfer, cmd);
  return cmd;
endfunction

task automatic test_throughput(input int unsigned layout);
  unv_tb_cmd cmds[$];
  unv_tb_cmd cmd;
  int unsigned nsid;
  int unsigned next_index;
  longint unsigned reads_out_sum;
  longint unsigned writes_out_sum;
  real reads_out_mean;
  real writes_out_mean;
  longint unsigned start;
  longint unsigned sampled;
  bit [4:0] ring;  // SQs whose tail moved
  real read_gbps;
  real write_gbps;
  real ar_per_block;
  real aw_per_block;
  string name;
  name = choose(layout == 0, "nopi", choose(layout == 1, "pi_separate", "pi_extended"));
  data_bring_up(4, 32);
  ep_max_payload <= 3'd2;
  ep_max_read_req <= 3'd2;
  host.read_latency_min = 600;
  host.read_latency_max = 600;
  host.write_latency = 600;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.read_latency_min = 10;
  ftl.read_latency_max = 50;
  ftl.cpl_latency_min = 10;
  ftl.cpl_latency_max = 50;
  ftl.out_of_order = 1'b1;
  nsid = (layout == 0) ? 1 : pi_nsid(1, 1'b0, layout == 2);
  wait_cycles(100);

  // four reads and four writes on each SQ, alternating
  next_index = 0;
  for (int unsigned i = 0; i < 2 * TPUT_IN_FLIGHT; i++) begin
    cmds.push_back(tput_command(layout, nsid, next_index, (i / 4) % 2 != 0, 1 + i % 4));
    next_index++;
  end
  start = cycle;
  foreach (cmds[i]) submit(cmds[i], 1'b0);
  for (int sqid = 1; sqid <= 4; sqid++) ring_sq(sqid);

  // Each completed command is replaced at once on its SQ by one of the same direction, with
  // one doorbell write a queue, until the window closes
  reads_out_sum = 0;
  writes_out_sum = 0;
  sampled = start + TPUT_WARMUP;
  while (cycle < start + TPUT_WARMUP + TPUT_WINDOW) begin
    int unsigned reads_out;
    int unsigned writes_out;
    @(posedge clk);
    tput_counting = (cycle >= start + TPUT_WARMUP);
    reads_out = 0;
    writes_out = 0;
    foreach (cmds[i]) begin
      if (!cmds[i].done && cmds[i].to_host) reads_out++;
      if (!cmds[i].done && !cmds[i].to_host) writes_out++;
    end
    // doorbell writes take cycles, and the count stands for all of them
    if (tput_counting) begin
      reads_out_sum += reads_out * (cycle - sampled);
      writes_out_sum += writes_out * (cycle - sampled);
      sampled = cycle;
    end

    ring = '0;
    foreach (cmds[i]) begin
      if (cmds[i].done) begin
        cmd = tput_command(layout, nsid, next_index, !cmds[i].to_host, cmds[i].sqid);
        next_index++;
        ring[cmds[i].sqid] = 1'b1;
        cmds[i] = cmd;
        submit(cmd, 1'b0);
      end
    end
    for (int sqid = 1; sqid <= 4; sqid++) if (ring[sqid]) ring_sq(sqid);
  end
  tput_counting = 1'b0;

  read_gbps = 0.6 * real'(tput_write_bytes) / real'(TPUT_WINDOW);
  write_gbps = 0.6 * real'(tput_read_bytes) / real'(TPUT_WINDOW);
  $display("MEASURE throughput_%s controller_to_host %.2f GB/s host_to_controller %.2f GB/s target %.1f",
           name, read_gbps, write_gbps, TPUT_TARGET_GBPS);
  // the FTL side carries the same data bytes, PI in TUSER, as a cross-check of the host side
  $display("FTL streams in the window: %.2f GB/s read stream, %.2f GB/s write stream",
           0.6 * 32.0 * real'(tput_ftl_read_beats) / real'(TPUT_WINDOW),
           0.6 * 32.0 * real'(tput_ftl_write_beats) / real'(TPUT_WINDOW));
  reads_out_mean = real'(reads_out_sum) / real'(TPUT_WINDOW);
  writes_out_mean = real'(writes_out_sum) / real'(TPUT_WINDOW);
  $display("throughput_%s: %0d commands submitted, %.2f reads and %.2f writes in flight on average in the window",
           name, next_index, reads_out_mean, writes_out_mean);
  ar_per_block = real'(tput_data_ars) / (real'(tput_read_bytes) / 512.0);
  aw_per_block = real'(tput_data_aws) / (real'(tput_write_bytes) / 512.0);
  $display("MEASURE throughput_%s requests per 512 B block: %.3f AR (%0d), %.3f AW (%0d), limit %.2f",
           name, ar_per_block, tput_data_ars, aw_per_block, tput_data_aws,
           TPUT_MAX_REQUESTS_PER_BLOCK);
  if (tput_read_bytes == 0 || tput_write_bytes == 0)
    tb_fail("throughput: no data moved in one direction inside the window");
  if (ar_per_block > TPUT_MAX_REQUESTS_PER_BLOCK)
    tb_fail($sformatf("throughput: %.3f read requests a block, above %.2f", ar_per_block,
                      TPUT_MAX_REQUESTS_PER_BLOCK));
  if (aw_per_block > TPUT_MAX_REQUESTS_PER_BLOCK)
    tb_fail($sformatf("throughput: %.3f write requests a block, above %.2f", aw_per_block,
                      TPUT_MAX_REQUESTS_PER_BLOCK));
  // the load counts a command from its submission to its CQE
  if (reads_out_mean < real'(TPUT_IN_FLIGHT) - 0.5 || writes_out_mean < real'(TPUT_IN_FLIGHT) - 0.5)
    tb_fail($sformatf("throughput: %.2f reads and %.2f writes in flight on average, below %0d",
                      reads_out_mean, writes_out_mean, TPUT_IN_FLIGHT));
  if (read_gbps < TPUT_TARGET_GBPS)
    tb_fail($sformatf("throughput: %.2f GB/s controller to host, below %.1f", read_gbps,
                      TPUT_TARGET_GBPS));
  if (write_gbps < TPUT_TARGET_GBPS)
    tb_fail($sformatf("throughput: %.2f GB/s host to controller, below %.1f", write_gbps,
                      TPUT_TARGET_GBPS));
  drain(2_000_000);
endtask

// LATENCY AT EACH FORMAT
// FTL completion to CQE write address for idle 4 KiB reads and writes, at 512 B and 4 KiB
// formats, with PI off and on (type 1, extended LBA, every check)
task automatic test_latency_formats();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  data_bring_up(1, 16);
  wait_cycles(200);
  for (int pi = 0; pi < 2; pi++)
    for (int lba4k = 0; lba4k < 2; lba4k++)
      for (int write = 0; write < 2; write++) begin
        int unsigned nsid;
        int unsigned blocks;
        string name;
        nsid = pi ? pi_nsid(1, lba4k, 1'b1) : 1 + lba4k;
        blocks = lba4k ? 1 : 8;
        xfer = new_xfer(write ? OPC_WRITE : OPC_READ, nsid, 64'd16 * (write + 1), blocks);
        if (pi) protect(xfer, 1'b0);
        if (pi && !write) data_model.preload_pi(nsid, xfer.slba, blocks, xfer.lbat, xfer.ilbrt);
        clear_stamps();
        data_io(cmd, xfer, 1);
        wait_done(cmd);
        wait_cycles(50);
        name = $sformatf("ftl_cpl_to_cqe_%s_4k_%s_pi_%s", choose(write, "write", "read"),
                         choose(lba4k, "4096", "512"), choose(pi, "on", "off"));
        measure(name, ftl_cpl_cycles, cqe_aw_cycles, 12);
        wait_cycles(200);
      end
  drain();
endtask

// READ COMPLETION PATH
// The last block passes its check while earlier blocks are still leaving: a slow W channel
// keeps the first blocks' writes queued when the last one lands
task automatic test_read_cut_draining();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  data_bring_up(1, 16);
  for (int pi = 0; pi < 2; pi++) begin
    int unsigned nsid;
    nsid = pi ? pi_nsid(1, 1'b0, 1'b1) : 1;
    host.w_ready_pct = 20;
    xfer = new_xfer(OPC_READ, nsid, 64'd64 + 64 * pi, 16);
    if (pi) begin
      protect(xfer, 1'b0);
      data_model.preload_pi(nsid, xfer.slba, 16, xfer.lbat, xfer.ilbrt);
    end
    data_io(cmd, xfer, 1);
    wait_done(cmd);
    host.w_ready_pct = 100;
  end
  drain();
endtask

// A guard error on the last block: the CQE carries the guard status and follows every host
// write of the command
task automatic test_read_cut_guard_last();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  int unsigned nsid;
  data_bring_up(1, 16);
  for (int lba4k = 0; lba4k < 2; lba4k++) begin
    int unsigned blocks;
    int unsigned size;
    bit [63:0] lba;
    nsid = pi_nsid(1, lba4k, 1'b1);
    size = model.ns[nsid].block_bytes();
    blocks = lba4k ? 2 : 8;
    lba = 64'd200;
    data_model.preload_pi(nsid, lba, blocks, 16'h5A00 + 16'(nsid), 32'(lba));
    data_model.corrupt_media_tuple(nsid, lba + blocks - 1, 64'h8000_0000_0000_0000);
    xfer = new_xfer(OPC_READ, nsid, lba, blocks);
    protect(xfer, 1'b0);
    data_io(cmd, xfer, 1);
    wait_done(cmd);
    wait_cycles(100);

  end
  drain();
endtask

// The last block sits in a chunk still landing from the FTL: the read stream is slow, and a
// second read's packets alternate with it
task automatic test_read_cut_landing();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  data_bring_up(1, 16);
  ftl.out_of_order = 1'b1;
  for (int pi = 0; pi < 2; pi++) begin
    int unsigned nsid;
    nsid = pi ? pi_nsid(1, 1'b0, 1'b0) : 1;
    ftl.rd_valid_pct = 25;
    for (int i = 0; i < 2; i++) begin
      xfer = new_xfer(OPC_READ, nsid, 64'd512 + 64 * i + 256 * pi, 9 + 8 * i);
      if (pi) begin
        protect(xfer, 1'b0);
        data_model.preload_pi(nsid, xfer.slba, xfer.blocks, xfer.lbat, xfer.ilbrt);
      end
      data_io(cmd, xfer, 1, 1'b0);
    end
    ring_sq(1);
    drain();
    ftl.rd_valid_pct = 100;
  end
endtask

// JOINED HOST WRITES
// Fewest writes that can carry a buffer: each range is cut at 4 KiB pages, and each piece
// into payloads of at most max_payload bytes
function automatic int unsigned fewest_writes(input unv_tb_cmd cmd, input int unsigned max_payload);
  int unsigned count;
  count = 0;
  foreach (cmd.ranges[i]) begin
    bit [63:0] addr;
    int unsigned left;
    addr = cmd.ranges[i].addr;
    left = cmd.ranges[i].length;
    while (left != 0) begin
      int unsigned piece;
      piece = PAGE_BYTES - addr[11:0];
      if (piece > left) piece = left;
      count += (piece + max_payload - 1) / max_payload;
      addr += piece;
      left -= piece;
    end
  end
  return count;
endfunction

bit join_counting = 1'b0;
int unsigned join_data_aws = 0;

always @(posedge clk)
  if (rst_n && join_counting && host_awvalid && host_awready) begin
    unv_tb_window window;
    window = model.find_window(host_awaddr);
    if (window != null && window.kind == WIN_DATA) join_data_aws++;
  end

// Idle 4 KiB reads on PI type 1, 512 B blocks, in extended LBA and with separate metadata,
// at each payload size and at buffer offsets that put the page cut at and off 512 B. Data
// and tuples must leave joined, in the fewest writes the payload size and the pages allow.
// The scoreboard checks every byte of the buffers at the CQE, and any write outside them.
task automatic test_join_reads();
  int unsigned offsets[3] = '{12'h000, 12'h040, 12'h1F8};
  data_bring_up(1, 16);
  for (int payload_code = 0; payload_code < 3; payload_code++)
    for (int ext = 0; ext < 2; ext++)
      foreach (offsets[o]) begin
        unv_tb_cmd cmd;
        unv_tb_xfer xfer;
        int unsigned nsid;
        int unsigned max_payload;
        int unsigned fewest;
        bit [63:0] lba;
        ep_max_payload <= 3'(payload_code);
        max_payload = 128 << payload_code;
        wait_cycles(20);
        nsid = pi_nsid(1, 1'b0, ext);
        lba = 64'd64 * (o + 3 * (ext + 2 * payload_code));
        data_model.preload_pi(nsid, lba, 8, 16'h5A00 + 16'(nsid), 32'(lba));
        xfer = new_xfer(OPC_READ, nsid, lba, 8);
        protect(xfer, 1'b0);
        xfer.first_offset = offsets[o];
        xfer.mptr_offset = offsets[o] + 8;
        cmd = data_build(xfer, 1);
        fewest = fewest_writes(cmd, max_payload);
        join_data_aws = 0;
        join_counting = 1'b1;
        data_submit(xfer, cmd);
        wait_done(cmd);
        wait_cycles(50);
        join_counting = 1'b0;
        $display("MEASURE join_reads %s payload %0d offset %03h: %0d data writes, fewest %0d",
                 choose(ext, "extended", "separate"), max_payload, offsets[o], join_data_aws,
                 fewest);
        if (join_data_aws != fewest)
          tb_fail($sformatf("join_reads: %s read at payload %0d and offset %03h took %0d host writes, fewest %0d",
                            choose(ext, "extended", "separate"), max_payload, offsets[o],
                            join_data_aws, fewest));
      end
  drain();
endtask

// SELECTION
function automatic bit is_data_test(input string name);
  return name inside {"sgl_13k", "sgl_4k", "sgl_128k", "sgl_shapes", "sgl_segment_order",
                      "sgl_errors", "sgl_bucket_pi_4k", "pi_type1", "pi_type2", "pi_type3",
                      "pi_errors", "pi_error_log", "data_random", "pi_random", "throughput_nopi",
                      "throughput_pi_separate", "throughput_pi_extended", "latency_formats",
                      "read_cut_draining", "read_cut_guard_last", "read_cut_landing",
                      "join_reads"};
endfunction

task automatic run_data_test(input string name);
  case (name)
    "sgl_13k": test_sgl_13k();
    "sgl_4k": test_sgl_transfers(1'b0);
    "sgl_128k": test_sgl_transfers(1'b1);
    "sgl_shapes": test_sgl_shapes();
    "sgl_segment_order": test_sgl_segment_order();
    "sgl_errors": test_sgl_errors();
    "sgl_bucket_pi_4k": test_sgl_bucket_units();
    "pi_type1": test_pi_type(1);
    "pi_type2": test_pi_type(2);
    "pi_type3": test_pi_type(3);
    "pi_errors": test_pi_errors();
    "pi_error_log": test_pi_error_log();
    "data_random": test_data_random(4, 24, 32 * 1024, 1'b1, 1'b0, 60);
    "pi_random": test_data_random(4, 12, 128 * 1024, 1'b0, 1'b1, 100);
    "throughput_nopi": test_throughput(0);
    "throughput_pi_separate": test_throughput(1);
    "throughput_pi_extended": test_throughput(2);
    "latency_formats": test_latency_formats();
    "read_cut_draining": test_read_cut_draining();
    "read_cut_guard_last": test_read_cut_guard_last();
    "read_cut_landing": test_read_cut_landing();
    "join_reads": test_join_reads();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
