// Top-level tests of SGL commands whose segment reads are held by the host

localparam int unsigned SGLHOLD_WINDOW = 20000;  // cycles a rate window lasts
localparam int unsigned SGLHOLD_WARMUP = 3000;  // background load before the first window
localparam int unsigned SGLHOLD_SETTLE = 1000;  // from the held read's address to the second window
localparam int unsigned SGLHOLD_HELD = 30000;  // extra latency of the held segment read
localparam int unsigned SGLHOLD_RATE_PCT = 95;  // background rate beside the held command, against alone
localparam int unsigned SGLHOLD_DEPTH = 8;  // background commands outstanding on each of SQs 2 and 3
localparam int unsigned SGLHOLD_SLOTS = 1024;  // 4 KiB LBA slots the background load cycles over
localparam int unsigned SGLHOLD_SEGMENT_ELEMS = 32;  // Data Blocks in each segment of the held command

// Background load: 4 KiB commands of one direction on SQs 2 and 3, PRP and SGL in turn, each
// with its data checked by the data model
bit sglhold_feed_on = 1'b0;
bit sglhold_feed_running = 1'b0;
longint unsigned sglhold_done_cycles[$];  // CQE cycle of every background command
longint unsigned sglhold_worst_latency = 0;

function automatic void sglhold_record(input unv_tb_cmd cmd);
  sglhold_done_cycles.push_back(cmd.cqe_cycle);
  if (cmd.cqe_cycle - cmd.submit_cycle > sglhold_worst_latency)
    sglhold_worst_latency = cmd.cqe_cycle - cmd.submit_cycle;
endfunction

task automatic sglhold_feed(input bit to_host, input bit [63:0] lba_base);
  unv_tb_cmd live[$];
  int unsigned serial;
  serial = 0;
  while (sglhold_feed_on) begin
    for (int i = live.size() - 1; i >= 0; i--)
      if (live[i].done) begin
        sglhold_record(live[i]);
        live.delete(i);
      end
    while (live.size() < 2 * SGLHOLD_DEPTH) begin
      unv_tb_xfer xfer;
      unv_tb_cmd cmd;
      xfer = new_xfer(to_host ? OPC_READ : OPC_WRITE, 1, lba_base + 64'd8 * (serial % SGLHOLD_SLOTS), 8);
      if (serial[1]) sgl_layout(xfer, 3, 1);
      else begin
        xfer.first_offset = 4 * $urandom_range(0, 1023);
        xfer.list_offset = 8 * $urandom_range(0, 511);
      end
      data_io(cmd, xfer, 2 + serial % 2);
      live.push_back(cmd);
      serial++;
    end
    @(posedge clk);
  end
  foreach (live[i]) begin
    wait_done(live[i]);
    sglhold_record(live[i]);
  end
  sglhold_feed_running = 1'b0;
endtask

function automatic int unsigned sglhold_count(input longint unsigned first, input longint unsigned last);
  int unsigned count;
  count = 0;
  foreach (sglhold_done_cycles[i])
    if (sglhold_done_cycles[i] >= first && sglhold_done_cycles[i] < last) count++;
  return count;
endfunction

// A 128 KiB command described by Data Blocks of shortest to longest bytes, in segments of
// SGLHOLD_SEGMENT_ELEMS
function automatic unv_tb_xfer sglhold_xfer(input bit to_host, input bit [63:0] lba,
                                           input int unsigned shortest, input int unsigned longest);
  unv_tb_xfer xfer;
  int unsigned total;
  int unsigned cuts[$];
  int unsigned previous;
  xfer = new_xfer(to_host ? OPC_READ : OPC_WRITE, 1, lba, 256);
  total = xfer.blocks * data_model.host_block_bytes(xfer);
  previous = 0;
  while (previous + longest < total) begin
    previous += $urandom_range(shortest, longest);
    cuts.push_back(previous);
  end
  sgl_layout(xfer, 1, 1, cuts);
  xfer.segment_elems.delete();
  for (int unsigned left = xfer.elems.size(); left != 0;) begin
    int unsigned take;
    take = left < SGLHOLD_SEGMENT_ELEMS ? left : SGLHOLD_SEGMENT_ELEMS;
    xfer.segment_elems.push_back(take);
    left -= take;
  end
  return xfer;
endfunction

// Address handshake of the held segment read, sampled at the edge
bit [63:0] sglhold_watch_addr = '1;
longint unsigned sglhold_watch_cycle = 0;

always @(posedge clk)
  if (rst_n && sglhold_watch_cycle == 0 && host_arvalid && host_arready &&
      host_araddr <= sglhold_watch_addr && host_araddr + 64'd32 * (host_arlen + 1) > sglhold_watch_addr)
    sglhold_watch_cycle = cycle;

// 1. A HELD SEGMENT READ HOLDS ONLY ITS OWN COMMAND
// A 128 KiB command on SQ 1 is described by Data Blocks of shortest to longest bytes, in
// segments of SGLHOLD_SEGMENT_ELEMS. At 160 to 224 bytes each 4 KiB unit needs about 21
// descriptors, more than a walk's queue holds, and at 400 to 600 bytes about 8. The host holds
// the first read of the middle segment for SGLHOLD_HELD cycles. Background commands of the
// same direction must complete at the rate they had alone, measured over a window before the
// held command and one while its read is held.
task automatic test_sgl_segment_hold(input bit to_host, input bit background_to_host,
                                     input int unsigned shortest, input int unsigned longest);
  unv_tb_xfer xfer;
  unv_tb_cmd held;
  longint unsigned alone_from;
  longint unsigned beside_from;
  longint unsigned returns_at;
  int unsigned alone;
  int unsigned beside;
  int unsigned segment;
  string direction;
  direction = to_host ? "read" : "write";
  data_bring_up(3, 64);
  sglhold_done_cycles.delete();
  sglhold_worst_latency = 0;
  sglhold_watch_cycle = 0;

  xfer = sglhold_xfer(to_host, 64'd20000, shortest, longest);
  held = data_build(xfer, 1);
  segment = xfer.segment_addr.size() / 2;

  // Reads of other IDs must pass the held one, or the host itself stops every later read
  host.reorder = 1'b1;
  host.slow_read_cycles = SGLHOLD_HELD;
  host.slow_read_first.push_back(xfer.segment_addr[segment]);
  host.slow_read_last.push_back(xfer.segment_addr[segment] + SGL_DESC_BYTES - 1);
  sglhold_watch_addr = xfer.segment_addr[segment];

  // background alone
  sglhold_feed_on = 1'b1;
  sglhold_feed_running = 1'b1;
  fork
    sglhold_feed(background_to_host, 64'd40000);
  join_none
  wait_cycles(SGLHOLD_WARMUP);
  alone_from = cycle;
  wait_cycles(SGLHOLD_WINDOW);

  // background beside the held command
  data_submit(xfer, held);
  while (sglhold_watch_cycle == 0 && !held.done && cycle - alone_from < SGLHOLD_WINDOW + 50000)
    @(posedge clk);
  if (sglhold_watch_cycle == 0) begin
    tb_fail($sformatf("the held %s's segment %0d was never read", direction, segment));
    sglhold_feed_on = 1'b0;
    while (sglhold_feed_running) @(posedge clk);
    host.slow_read_first.delete();
    host.slow_read_last.delete();
    drain();
    return;
  end
  beside_from = sglhold_watch_cycle + SGLHOLD_SETTLE;
  returns_at = sglhold_watch_cycle + SGLHOLD_HELD;
  while (cycle < beside_from + SGLHOLD_WINDOW) @(posedge clk);
  wait_done(held, 2 * SGLHOLD_HELD);
  sglhold_feed_on = 1'b0;
  while (sglhold_feed_running) @(posedge clk);

  alone = sglhold_count(alone_from, alone_from + SGLHOLD_WINDOW);
  beside = sglhold_count(beside_from, beside_from + SGLHOLD_WINDOW);
  $display("MEASURE %s: %0d descriptors in %0d segments, segment %0d held from cycle %0d, CQE %0d cycles after the read went out",
           test_name, xfer.elems.size(), xfer.segment_addr.size(), segment, sglhold_watch_cycle,
           held.cqe_cycle - sglhold_watch_cycle);
  $display("MEASURE %s: background CQEs in %0d cycles: %0d alone, %0d beside the held command (%0d %%), worst latency %0d cycles",
           test_name, SGLHOLD_WINDOW, alone, beside, alone == 0 ? 0 : beside * 100 / alone,
           sglhold_worst_latency);
  if (alone == 0) tb_fail("no background command completed in the window without the held command");
  else if (beside * 100 < alone * SGLHOLD_RATE_PCT)
    tb_fail($sformatf("background %ss beside the held segment read completed %0d CQEs against %0d alone (below %0d %%)",
                      background_to_host ? "read" : "write", beside, alone, SGLHOLD_RATE_PCT));
  if (held.cqe_cycle < returns_at)
    tb_fail($sformatf("the held %s completed at cycle %0d, before its segment read returned at %0d, so nothing was held",
                      direction, held.cqe_cycle, returns_at));

  host.slow_read_first.delete();
  host.slow_read_last.delete();
  host.slow_read_cycles = 0;
  host.reorder = 1'b0;
  drain();
endtask

// 2. THE FTL SENDS THE HELD READ FIRST
// As test 1 for reads, with the FTL model sending the held command's packets whenever it may,
// other tags out of order, pauses taken every other cycle and each resume applied 200 cycles
// after it is taken. Only the read pauses let the background reads through. The checker
// fails the run if a packet of a paused tag starts after its pause was taken.
task automatic test_sgl_segment_hold_first();
  ftl.out_of_order = 1'b1;
  ftl.prefer_blocks = 256;
  ftl.pause_ready_pct = 50;
  ftl.resume_delay = 200;
  test_sgl_segment_hold(1'b1, 1'b1, 160, 224);
  $display("MEASURE %s: the FTL took %0d pauses and %0d resumes", test_name, ftl.pauses,
           ftl.resumes);
  if (ftl.pauses == 0) tb_fail("the FTL took no read pause");
  ftl.prefer_blocks = 0;
  ftl.pause_ready_pct = 100;
  ftl.resume_delay = 0;
endtask

// 3. MANY SMALL DESCRIPTORS BESIDE THE OTHER DIRECTION
// 128 KiB writes on SQ 1, two at a time, each described by Data Blocks of 160 to 224 bytes,
// with no read held. Background reads on SQs 2 and 3 must complete at the rate they had alone.
bit sglhold_writes_on = 1'b0;
bit sglhold_writes_running = 1'b0;

task automatic sglhold_small_writes();
  unv_tb_cmd live[$];
  int unsigned serial;
  serial = 0;
  while (sglhold_writes_on) begin
    for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
    while (live.size() < 2) begin
      unv_tb_xfer xfer;
      unv_tb_cmd cmd;
      xfer = sglhold_xfer(1'b0, 64'd20000 + 64'd256 * (serial % 8), 160, 224);
      data_io(cmd, xfer, 1);
      live.push_back(cmd);
      serial++;
    end
    @(posedge clk);
  end
  foreach (live[i]) wait_done(live[i]);
  sglhold_writes_running = 1'b0;
endtask

task automatic test_sgl_small_descriptors_cross();
  longint unsigned alone_from;
  longint unsigned beside_from;
  int unsigned alone;
  int unsigned beside;
  data_bring_up(3, 64);
  sglhold_done_cycles.delete();
  sglhold_worst_latency = 0;
  host.reorder = 1'b1;

  sglhold_feed_on = 1'b1;
  sglhold_feed_running = 1'b1;
  fork
    sglhold_feed(1'b1, 64'd40000);
  join_none
  wait_cycles(SGLHOLD_WARMUP);
  alone_from = cycle;
  wait_cycles(SGLHOLD_WINDOW);

  sglhold_writes_on = 1'b1;
  sglhold_writes_running = 1'b1;
  fork
    sglhold_small_writes();
  join_none
  wait_cycles(SGLHOLD_SETTLE);
  beside_from = cycle;
  wait_cycles(SGLHOLD_WINDOW);
  sglhold_writes_on = 1'b0;
  sglhold_feed_on = 1'b0;
  while (sglhold_writes_running || sglhold_feed_running) @(posedge clk);

  alone = sglhold_count(alone_from, alone_from + SGLHOLD_WINDOW);
  beside = sglhold_count(beside_from, beside_from + SGLHOLD_WINDOW);
  $display("MEASURE %s: background CQEs in %0d cycles: %0d alone, %0d beside the writes (%0d %%), worst latency %0d cycles",
           test_name, SGLHOLD_WINDOW, alone, beside, alone == 0 ? 0 : beside * 100 / alone,
           sglhold_worst_latency);
  if (alone == 0) tb_fail("no background command completed in the window without the writes");
  else if (beside * 100 < alone * SGLHOLD_RATE_PCT)
    tb_fail($sformatf("background reads beside the writes completed %0d CQEs against %0d alone (below %0d %%)",
                      beside, alone, SGLHOLD_RATE_PCT));
  host.reorder = 1'b0;
  drain();
endtask

// SELECTION
function automatic bit is_sglhold_test(input string name);
  return name inside {"sgl_segment_hold_read", "sgl_segment_hold_write", "sgl_segment_hold_read_few",
                      "sgl_segment_hold_write_few", "sgl_segment_hold_cross",
                      "sgl_segment_hold_read_first", "sgl_small_descriptors_cross"};
endfunction

task automatic run_sglhold_test(input string name);
  $display("test %s, seed %0d", name, seed);
  case (name)
    "sgl_segment_hold_read": test_sgl_segment_hold(1'b1, 1'b1, 160, 224);
    "sgl_segment_hold_write": test_sgl_segment_hold(1'b0, 1'b0, 160, 224);
    "sgl_segment_hold_read_few": test_sgl_segment_hold(1'b1, 1'b1, 400, 600);
    "sgl_segment_hold_write_few": test_sgl_segment_hold(1'b0, 1'b0, 400, 600);
    "sgl_segment_hold_cross": test_sgl_segment_hold(1'b0, 1'b1, 160, 224);
    "sgl_segment_hold_read_first": test_sgl_segment_hold_first();
    "sgl_small_descriptors_cross": test_sgl_small_descriptors_cross();
    default: tb_fail($sformatf("unknown test %s", name));
  endcase
endtask
