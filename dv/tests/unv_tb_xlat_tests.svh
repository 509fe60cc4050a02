// TRANSLATION TESTS
// Included in tb_top after the data tests, whose throughput counters and helpers they use.
// run_xlat_test picks one by +test=NAME.

// THROUGHPUT WITH WALKER LOAD
// Mixed 128 KiB sequential reads and writes with the host of test_throughput, write responses
// after 2 cycles and the FTL answering after one cycle, read packets and completions in
// random order, with the walkers made to work:
// - sgl: 12 Reads and 12 Writes submitted together on four SQs, PI type 1 on 512 B blocks,
//   every command described by an SGL of 4 KiB Data Block descriptors on page-aligned
//   buffers, eight descriptors a segment. The separate layout has
//   32 descriptors in four segments and MPTR as a contiguous buffer (PSDT 01b). In extended
//   LBA the stream is 133,120 bytes, so a fifth segment holds the last 2 KiB descriptor.
// - prp_many: no PI, PRP lists, 16 SQs with one read and one write each, refilled as they
//   complete, so 32 commands are in flight against eight PRP walkers.
typedef enum int {
  XT_SGL_SEPARATE,
  XT_SGL_EXTENDED,
  XT_PRP_MANY
} xlat_tput_e;

localparam int unsigned XT_SGL_DESC_BYTES = 4096;
localparam int unsigned XT_SGL_PER_SEGMENT = 8;
localparam int unsigned XT_MANY_SQS = 16;

function automatic string xlat_tput_name(input xlat_tput_e kind);
  case (kind)
    XT_SGL_SEPARATE: return "throughput_sgl_pi_separate";
    XT_SGL_EXTENDED: return "throughput_sgl_pi_extended";
    default: return "throughput_prp_many";
  endcase
endfunction

function automatic void xlat_sgl_4k(input unv_tb_xfer xfer);
  int unsigned total;
  int unsigned left;
  total = xfer.blocks * data_model.host_block_bytes(xfer);
  xfer.use_sgl = 1'b1;
  xfer.elems_page_aligned = 1'b1;
  xfer.elems.delete();
  xfer.segment_elems.delete();
  for (int unsigned done = 0; done < total; done += XT_SGL_DESC_BYTES) begin
    unv_tb_sgl_elem elem;
    elem = new(SGL_DATA, (total - done < XT_SGL_DESC_BYTES) ? total - done : XT_SGL_DESC_BYTES);
    xfer.elems.push_back(elem);
  end
  left = xfer.elems.size();
  while (left != 0) begin
    int unsigned take;
    take = (left < XT_SGL_PER_SEGMENT) ? left : XT_SGL_PER_SEGMENT;
    xfer.segment_elems.push_back(take);
    left -= take;
  end
endfunction

function automatic unv_tb_cmd xlat_tput_command(input xlat_tput_e kind, input int unsigned nsid,
                                                input int unsigned index, input bit write,
                                                input int unsigned sqid);
  unv_tb_xfer xfer;
  unv_tb_cmd cmd;
  bit [63:0] lba;
  lba = 64'd256 * index;
  xfer = new_xfer(write ? OPC_WRITE : OPC_READ, nsid, lba, 256);
  if (kind != XT_PRP_MANY) begin
    protect(xfer, 1'b0);
    if (!write) data_model.preload_pi(nsid, lba, 256, xfer.lbat, xfer.ilbrt);
    xlat_sgl_4k(xfer);
  end
  cmd = data_build(xfer, sqid);
  tput_register(xfer, cmd);
  data_model.predict(xfer, cmd);
  return cmd;
endfunction

task automatic test_xlat_throughput(input xlat_tput_e kind);
  unv_tb_cmd cmds[$];
  unv_tb_cmd cmd;
  int unsigned nsid;
  int unsigned sqs;
  int unsigned next_index;
  int unsigned reads_left;
  int unsigned writes_left;
  longint unsigned start;
  real read_gbps;
  real write_gbps;
  real ar_per_block;
  real aw_per_block;
  bit refill;

  refill = (kind == XT_PRP_MANY);
  sqs = refill ? XT_MANY_SQS : 4;
  data_bring_up(sqs, 32);
  ep_max_payload <= 3'd2;
  ep_max_read_req <= 3'd2;
  host.read_latency_min = 600;
  host.read_latency_max = 600;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.out_of_order = 1'b1;
  nsid = refill ? 1 : pi_nsid(1, 1'b0, kind == XT_SGL_EXTENDED);
  wait_cycles(100);

  // 12 reads and 12 writes on four SQs, or one read and one write on each of the 16 SQs
  next_index = 0;
  for (int unsigned i = 0; i < (refill ? 2 * sqs : 24); i++) begin
    int unsigned sqid;
    bit write;
    sqid = 1 + i % sqs;
    write = refill ? (i >= sqs) : ((i / 4) % 2 != 0);
    cmds.push_back(xlat_tput_command(kind, nsid, next_index, write, sqid));
    next_index += 2;
  end
  start = cycle;
  foreach (cmds[i]) submit(cmds[i], 1'b0);
  for (int sqid = 1; sqid <= int'(sqs); sqid++) ring_sq(sqid);

  // A completed command is replaced on its SQ by one of the same direction until the window
  // closes. Each command has LBAs of its own.
  while (cycle < start + TPUT_WARMUP + TPUT_WINDOW) begin
    @(posedge clk);
    tput_counting = (cycle >= start + TPUT_WARMUP);
    if (!refill) continue;
    for (int i = 0; i < cmds.size(); i++) begin
      if (cmds[i].done) begin
        cmd = xlat_tput_command(kind, nsid, next_index, !cmds[i].to_host, cmds[i].sqid);
        next_index += 2;
        cmds.delete(i);
        cmds.push_back(cmd);
        submit(cmd, 1'b1);
        break;
      end
    end
  end
  tput_counting = 1'b0;

  // the window only means something while both directions still had work
  reads_left = 0;
  writes_left = 0;
  foreach (cmds[i]) begin
    if (!cmds[i].done && cmds[i].to_host) reads_left++;
    if (!cmds[i].done && !cmds[i].to_host) writes_left++;
  end
  read_gbps = 0.6 * real'(tput_write_bytes) / real'(TPUT_WINDOW);
  write_gbps = 0.6 * real'(tput_read_bytes) / real'(TPUT_WINDOW);
  $display("MEASURE %s controller_to_host %.2f GB/s host_to_controller %.2f GB/s target %.1f",
           xlat_tput_name(kind), read_gbps, write_gbps, TPUT_TARGET_GBPS);
  $display("FTL streams in the window: %.2f GB/s read stream, %.2f GB/s write stream",
           0.6 * 32.0 * real'(tput_ftl_read_beats) / real'(TPUT_WINDOW),
           0.6 * 32.0 * real'(tput_ftl_write_beats) / real'(TPUT_WINDOW));
  $display("%s: %0d reads and %0d writes still in flight at the end of the window",
           xlat_tput_name(kind), reads_left, writes_left);
  ar_per_block = real'(tput_data_ars) / (real'(tput_read_bytes) / 512.0);
  aw_per_block = real'(tput_data_aws) / (real'(tput_write_bytes) / 512.0);
  $display("MEASURE %s requests per 512 B block: %.3f AR (%0d), %.3f AW (%0d), limit %.2f",
           xlat_tput_name(kind), ar_per_block, tput_data_ars, aw_per_block, tput_data_aws,
           TPUT_MAX_REQUESTS_PER_BLOCK);
  if (tput_read_bytes == 0 || tput_write_bytes == 0)
    tb_fail("throughput: no data moved in one direction inside the window");
  if (ar_per_block > TPUT_MAX_REQUESTS_PER_BLOCK)
    tb_fail($sformatf("throughput: %.3f read requests a block, above %.2f", ar_per_block,
                      TPUT_MAX_REQUESTS_PER_BLOCK));
  if (aw_per_block > TPUT_MAX_REQUESTS_PER_BLOCK)
    tb_fail($sformatf("throughput: %.3f write requests a block, above %.2f", aw_per_block,
                      TPUT_MAX_REQUESTS_PER_BLOCK));
  if (reads_left == 0 || writes_left == 0)
    tb_fail("throughput: one direction ran out of commands inside the window");
  if (read_gbps < TPUT_TARGET_GBPS)
    tb_fail($sformatf("throughput: %.2f GB/s controller to host, below %.1f", read_gbps,
                      TPUT_TARGET_GBPS));
  if (write_gbps < TPUT_TARGET_GBPS)
    tb_fail($sformatf("throughput: %.2f GB/s host to controller, below %.1f", write_gbps,
                      TPUT_TARGET_GBPS));
  drain(2_000_000);
endtask

// SELECTION
function automatic bit is_xlat_test(input string name);
  return name inside {"throughput_sgl_pi_separate", "throughput_sgl_pi_extended",
                      "throughput_prp_many"};
endfunction

task automatic run_xlat_test(input string name);
  case (name)
    "throughput_sgl_pi_separate": test_xlat_throughput(XT_SGL_SEPARATE);
    "throughput_sgl_pi_extended": test_xlat_throughput(XT_SGL_EXTENDED);
    "throughput_prp_many": test_xlat_throughput(XT_PRP_MANY);
    default: tb_fail($sformatf("unknown translation test %s", name));
  endcase
endtask
