// ORDERING RULES AT THE TOP: SHUTDOWN, FIRMWARE TRANSFER OFFSETS AND LIST READS AFTER THE CQE
// Included in tb_top. run_order_test picks one by +test=NAME.

// SHUTDOWN WITH AN SQE READ OUT
localparam int unsigned ORDER_SQE_LATENCY = 300;  // SQ 1 read address to its first beat
localparam int unsigned ORDER_SHUTDOWN_BOUND = 100000;  // CC.SHN beat to SHST 10b
localparam int unsigned ORDER_SETTLE = 2000;  // cycles watched after the last CQE of a trial

bit [63:0] order_sq_base = '1;
longint unsigned order_fetch_offer = 0;  // first ARVALID cycle of the latest SQE read of SQ 1
longint unsigned order_fetch_return = 0;  // first beat of that read
bit order_ar_waiting = 1'b0;
longint unsigned order_ftl_write_last = 0;  // latest FTL write beat
longint unsigned order_bar0_read_beat = 0;  // latest BAR0 read data beat
bit [31:0] order_bar0_aw_addr = '0;
longint unsigned order_shn_beat = 0;  // latest BAR0 data beat that writes CC with SHN set

always @(posedge clk) begin
  if (!rst_n) order_ar_waiting = 1'b0;
  else begin
    if (host_arvalid && !order_ar_waiting && host_arid >= ARID_FETCH_BASE &&
        host_arid < ARID_LIST_BASE && host_araddr >= order_sq_base &&
        host_araddr < order_sq_base + PAGE_BYTES) begin
      order_fetch_offer = cycle;
      order_fetch_return = 0;
    end
    order_ar_waiting = host_arvalid && !host_arready;
    if (host_rvalid && host_rready && host_rid >= ARID_FETCH_BASE && host_rid < ARID_LIST_BASE &&
        order_fetch_offer != 0 && order_fetch_return == 0)
      order_fetch_return = cycle;
    if (ftl_wr_tvalid && ftl_wr_tready) order_ftl_write_last = cycle;
    if (bar0_rvalid && bar0_rready) order_bar0_read_beat = cycle;
    if (bar0_awvalid && bar0_awready) order_bar0_aw_addr = bar0_awaddr;
    if (bar0_wvalid && bar0_wready && order_bar0_aw_addr[BAR0_SIZE_W-1:0] == BAR0_CC &&
        bar0_wdata[32+CC_SHN_LSB+:2] != 2'b00)
      order_shn_beat = cycle;
  end
end

// One trial: count Writes published on SQ 1, CC.SHN written offset cycles after the SQE read
// address, then SHST 10b awaited and the order of flush, writes and CQEs checked. The queues
// are created here, on a controller just enabled. A Write counts as finished at its FTL
// completion, so its CQE may still follow the flush, but not SHST 10b. The controller sends
// the flush a few cycles ahead of the last CQE also when no SQE read is out at CC.SHN.
task automatic order_shutdown_trial(input int unsigned trial, input bit [1:0] shn,
                                    input int unsigned count, input int unsigned offset);
  unv_tb_cmd writes[$];
  unv_tb_cmd cmd;
  bit [31:0] csts;
  string name;
  longint unsigned start;
  longint unsigned offer;
  longint unsigned shst_beat;
  longint unsigned flush_cycle;
  longint unsigned flush_done;
  longint unsigned last_cqe;
  int flush_index;
  int unsigned flushes;
  int unsigned log_start;
  int unsigned fetched;

  create_io_cq(1, 64, 1);
  create_io_sq(1, 64, 1);
  order_sq_base = model.sq[1].base;
  host.slow_read_first.delete();
  host.slow_read_last.delete();
  host.slow_read_first.push_back(model.sq[1].base);
  host.slow_read_last.push_back(model.sq[1].base + 64 * SQE_BYTES - 1);
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  host.slow_read_cycles = ORDER_SQE_LATENCY - 2;
  ftl.cpl_latency_min = 80;
  ftl.cpl_latency_max = 140;
  wait_cycles(200);

  for (int unsigned i = 0; i < count; i++) begin
    io(cmd, OPC_WRITE, 1, 1, 64'(2048 * trial + 256 * i), $urandom_range(8, 32), 0, 0, 1'b0);
    writes.push_back(cmd);
  end
  name = $sformatf("trial %0d (SHN %02b, %0d Writes, offset %0d)", trial, shn, count, offset);
  log_start = ftl_log_tag.size();
  order_fetch_offer = 0;
  start = cycle;
  ring_sq(1);
  while (order_fetch_offer == 0) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      tb_fail($sformatf("%s: SQ 1 was never fetched", name));
      return;
    end
  end
  offer = order_fetch_offer;
  while (cycle + 1 < offer + offset) @(posedge clk);
  bar0.write32(BAR0_CC, cc_value(1'b1, shn));

  // SHST 10b, then every fetched command's CQE and a quiet period
  start = cycle;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - start > ORDER_SHUTDOWN_BOUND) begin
      tb_fail($sformatf("%s: SHST did not reach 10b in %0d cycles (CSTS %h)", name,
                        ORDER_SHUTDOWN_BOUND, csts));
      break;
    end
  end while (csts[CSTS_SHST_LSB+:2] != 2'b10);
  shst_beat = order_bar0_read_beat;
  fetched = 0;
  foreach (writes[i])
    if (model.sq[1].slot_state[writes[i].slot] == 2) begin
      fetched++;
      wait_done(writes[i], 20000);
    end
  wait_cycles(ORDER_SETTLE);

  // the one flush
  flushes = 0;
  flush_index = -1;
  for (int unsigned i = log_start; i < ftl_log_tag.size(); i++)
    if (ftl_log_nsid[i] == 32'hFFFF_FFFF) begin
      flushes++;
      if (flush_index < 0) flush_index = i;
    end
  if (flushes != 1) tb_fail($sformatf("%s: %0d FTL flushes of NSID FFFFFFFFh, expected 1", name, flushes));
  if (flush_index < 0) return;
  flush_cycle = ftl_log_cycle[flush_index];
  flush_done = ftl_completion_after(ftl_log_tag[flush_index], flush_cycle);
  $display("[%0d] %s: fetch address %0d, CC.SHN beat %0d, SQE read returns %0d, flush %0d, flush completion %0d, SHST 10b read %0d, %0d of %0d Writes fetched",
           cycle, name, offer, order_shn_beat, order_fetch_return, flush_cycle, flush_done,
           shst_beat, fetched, count);

  // every fetched Write runs before the flush
  last_cqe = 0;
  foreach (writes[i]) begin
    int write_index;
    longint unsigned write_done;
    if (model.sq[1].slot_state[writes[i].slot] != 2) continue;
    write_index = ftl_command_after(writes[i].slba, FTL_WRITE, offer);
    if (write_index < 0) begin
      tb_fail($sformatf("%s: fetched %s never reached the FTL", name, writes[i].name()));
      continue;
    end
    write_done = ftl_completion_after(ftl_log_tag[write_index], ftl_log_cycle[write_index]);
    $display("  %s: FTL command %0d, FTL completion %0d, CQE address %0d, CQE written %0d",
             writes[i].name(), ftl_log_cycle[write_index], write_done,
             writes[i].done ? writes[i].cqe_offer_cycle : 0, writes[i].done ? writes[i].cqe_cycle : 0);
    if (ftl_log_cycle[write_index] > flush_cycle || write_done > flush_cycle)
      tb_fail($sformatf("%s: %s at the FTL at cycle %0d and completed at %0d, the flush at %0d",
                        name, writes[i].name(), ftl_log_cycle[write_index], write_done, flush_cycle));
    if (writes[i].done && writes[i].cqe_cycle > last_cqe) last_cqe = writes[i].cqe_cycle;
  end
  if (order_ftl_write_last > flush_cycle)
    tb_fail($sformatf("%s: FTL write data at cycle %0d, after the flush at %0d", name,
                      order_ftl_write_last, flush_cycle));
  if (shst_beat <= flush_done)
    tb_fail($sformatf("%s: SHST read 10b at cycle %0d, the flush completed at %0d", name, shst_beat,
                      flush_done));
  if (shst_beat <= last_cqe)
    tb_fail($sformatf("%s: SHST read 10b at cycle %0d, before the CQE at %0d", name, shst_beat,
                      last_cqe));
endtask

task automatic test_shutdown_sqe_read_out();
  int unsigned trials;
  int unsigned offsets[$];
  int unsigned failed;
  trials = 16;
  failed = 0;
  void'($value$plusargs("trials=%d", trials));
  bring_up(0);
  offsets = '{7, 0, 250, 3};
  for (int unsigned trial = 0; trial < trials; trial++) begin
    bit [1:0] shn;
    int unsigned failures_before;
    shn = (trial % 2 == 0) ? 2'b01 : 2'b10;
    failures_before = check_failures;
    fw.write(FW_FEAT_ARB, 32'd2);  // bursts of four SQEs
    order_shutdown_trial(trial, shn, 1 + (trial / 2) % 4,
                         trial < offsets.size() ? offsets[trial] : $urandom_range(0, 250));
    if (check_failures != failures_before) failed++;

    // CC.EN 0 and 1 between trials
    bar0.write32(BAR0_CC, cc_value(1'b0));
    wait_ready(1'b0, 100000);
    host_forgets();
    enable_controller();
    setup_msix(2);
  end
  $display("MEASURE shutdown_sqe_read_out %0d of %0d trials failed", failed, trials);
  drain();
endtask

// FIRMWARE TRANSFERS AT ANY OFFSET
// The test takes firmware's place for these commands: it pops them from the mailbox, moves
// pieces of their data through the window and posts their completions.
localparam int unsigned ORDER_XFER_BOUND = 20000;  // cycles from XFER_CTRL to done
localparam bit [7:0] ORDER_ADMIN_VENDOR = 8'hC7;
localparam bit [7:0] ORDER_IO_VENDOR_IN = 8'h81;  // host to controller
localparam bit [7:0] ORDER_IO_VENDOR_OUT = 8'h82;  // controller to host

bit order_xfer_hung = 1'b0;

task automatic order_fw_pop(output bit [31:0] handle);
  bit arrived;
  fw.pop_mailbox(50000, arrived, handle);
  if (!arrived) begin
    tb_fail("no command reached the firmware mailbox");
    return;
  end
  if (!handle[31]) tb_fail("mailbox entry popped with its valid bit clear");
endtask

// Host address of a byte of the command's data
function automatic bit [63:0] order_data_addr(input unv_tb_cmd cmd, input int unsigned offset);
  foreach (cmd.ranges[i]) begin
    if (offset < cmd.ranges[i].length) return cmd.ranges[i].addr + offset;
    offset -= cmd.ranges[i].length;
  end
  return '1;
endfunction

// One transfer as firmware makes it. Host to chunk compares the window with host memory at
// the offset; chunk to host fills the window first and records what the host must hold.
task automatic order_xfer(input string what, input unv_tb_cmd cmd, input bit [31:0] handle,
                          input int unsigned total, input int unsigned offset,
                          input int unsigned length, input bit to_chunk);
  bit [31:0] status;
  bit [31:0] value;
  longint unsigned start;
  int unsigned wrong;
  if (order_xfer_hung) return;
  if (!to_chunk)
    for (int unsigned word = 0; word < length / 4; word++) begin
      value = $urandom;
      fw.write(FW_WINDOW + 4 * word, value);
      for (int i = 0; i < 4; i++) cmd.data[offset + 4 * word + i] = value[8*i+:8];
    end
  fw.write(FW_XFER_HANDLE, handle);
  fw.write(FW_XFER_TOTAL, total);
  fw.write(FW_XFER_OFFSET, offset);
  fw.write(FW_XFER_LEN, length);
  fw.write(FW_XFER_CTRL, {31'd0, to_chunk});
  start = cycle;
  do begin
    fw.read(FW_XFER_STATUS, status);
    if (cycle - start > ORDER_XFER_BOUND) begin
      tb_fail($sformatf("%s: transfer of %0d bytes at offset %0d still busy %0d cycles after XFER_CTRL (XFER_STATUS %h)",
                        what, length, offset, ORDER_XFER_BOUND, status));
      order_xfer_hung = 1'b1;
      return;
    end
  end while (status[0] || !status[1]);
  $display("[%0d] %s: %0d bytes at offset %0d %s done in %0d cycles, XFER_STATUS %h", cycle, what,
           length, offset, to_chunk ? "host to chunk" : "chunk to host", cycle - start, status);
  if (status[2] || status[30:16] != 0)
    tb_fail($sformatf("%s: transfer of %0d bytes at offset %0d ended with XFER_STATUS %h, expected done with status 0",
                      what, length, offset, status));
  if (!to_chunk) return;
  wrong = 0;
  for (int unsigned word = 0; word < length / 4; word++) begin
    fw.read(FW_WINDOW + 4 * word, value);
    for (int i = 0; i < 4; i++)
      if (value[8*i+:8] != model.host.read8(order_data_addr(cmd, offset + 4 * word + i))) wrong++;
  end
  if (wrong != 0)
    tb_fail($sformatf("%s: %0d of %0d window bytes differ from the host data at offset %0d", what,
                      wrong, length, offset));
endtask

// Builds a firmware command of total bytes under PRP (admin) or an SGL (SQ 1) and submits it.
// Host data is random; a command that moves data to the host starts from the poison fill.
task automatic order_fw_command(output unv_tb_cmd cmd, input bit sgl, input int unsigned total,
                                input bit to_chunk);
  bit [63:0] prp1;
  bit [63:0] prp2;
  if (!sgl) begin
    cmd = new_cmd(0);
    model.build_prp(cmd, total, 0, 0, prp1, prp2);
    cmd.sqe = unv_tb_model::sqe_admin(ORDER_ADMIN_VENDOR, cmd.cid, 0, prp1, prp2, total / 4 - 1, 0);
  end else begin
    unv_tb_xfer xfer;
    xfer = new_xfer(to_chunk ? ORDER_IO_VENDOR_IN : ORDER_IO_VENDOR_OUT, 1, 0, total / 512);
    sgl_layout(xfer, 9, 3);
    cmd = new_cmd(1);
    cmd.sqe = unv_tb_model::sqe_io(xfer.opcode, cmd.cid, 1, 0, 0, 0, 0);
    cmd.sqe[15:14] = 2'b01;
    cmd.sqe[319:192] = data_model.build_sgl(xfer);
    cmd.sqe[351:320] = total / 4 - 1;
    data_model.stream_ranges(xfer, cmd);
  end
  cmd.status = '0;
  cmd.check_dw0 = 1'b1;
  cmd.to_host = !to_chunk;
  if (to_chunk)
    foreach (cmd.ranges[i])
      for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++)
        model.host.write8(cmd.ranges[i].addr + offset, 8'($urandom));
  else begin
    model.poison(cmd);
    for (int unsigned offset = 0; offset < total; offset++) cmd.data.push_back(8'hDB);
  end
  submit(cmd);
endtask

// A hung transfer holds the engine, so the controller is reset before the next case
task automatic order_fw_recover();
  if (!order_xfer_hung) return;
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 100000);
  host_forgets();
  order_xfer_hung = 1'b0;
  fw.service_on = 1'b1;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 64, 1);
  create_io_sq(1, 64, 1);
  fw.service_on = 1'b0;
endtask

// One command with transfers at the offsets and lengths given, in that order
task automatic order_fw_case(input string what, input bit sgl, input int unsigned total,
                             input int unsigned offsets[$], input int unsigned lengths[$],
                             input bit to_chunk);
  unv_tb_cmd cmd;
  bit [31:0] handle;
  order_fw_command(cmd, sgl, total, to_chunk);
  order_fw_pop(handle);
  foreach (offsets[i]) order_xfer(what, cmd, handle, total, offsets[i], lengths[i], to_chunk);
  if (order_xfer_hung) begin
    retire(cmd);
    order_fw_recover();
    return;
  end
  fw.complete(handle, 32'd0, 32'd0, '0);
  wait_done(cmd, 20000);
endtask

// Commands with transfers in ascending order until a new command gets a context that one of
// them used, whose transfers then start at a lower offset than the walker was left at
localparam int unsigned ORDER_REUSE_TRIES = 1100;

task automatic order_fw_reuse(input bit to_chunk);
  unv_tb_cmd cmd;
  bit [31:0] handle;
  int unsigned left_at[int unsigned];
  int unsigned context_index;
  string what;
  for (int unsigned attempt = 0; attempt < ORDER_REUSE_TRIES; attempt++) begin
    order_fw_command(cmd, 1'b0, 12288, to_chunk);
    order_fw_pop(handle);
    context_index = handle[9:0];
    what = $sformatf("context %0d, command %0d", context_index, attempt);
    if (left_at.exists(context_index)) begin
      $display("[%0d] context %0d used again after %0d commands, its walker left at offset %0d",
               cycle, context_index, attempt, left_at[context_index]);
      order_xfer({what, " again"}, cmd, handle, 12288, 4096, 32, to_chunk);
      order_xfer({what, " again"}, cmd, handle, 12288, 0, 16, to_chunk);
      if (order_xfer_hung) begin
        retire(cmd);
        order_fw_recover();
      end else begin
        fw.complete(handle, 32'd0, 32'd0, '0);
        wait_done(cmd, 20000);
      end
      return;
    end
    if (attempt < 4) begin
      order_xfer(what, cmd, handle, 12288, 0, 64, to_chunk);
      order_xfer(what, cmd, handle, 12288, 4096, 64, to_chunk);
      order_xfer(what, cmd, handle, 12288, 8192, 64, to_chunk);
      left_at[context_index] = 8192 + 64;
    end
    if (order_xfer_hung) begin
      retire(cmd);
      order_fw_recover();
      return;
    end
    fw.complete(handle, 32'd0, 32'd0, '0);
    wait_done(cmd, 20000);
  end
  tb_fail($sformatf("no context of the first four commands came back in %0d commands", ORDER_REUSE_TRIES));
endtask

task automatic test_fw_xfer_offsets();
  data_bring_up(1);
  fw.service_on = 1'b0;

  // PRP list, the first transfer at the third page
  order_fw_case("PRP 12 KiB", 1'b0, 12288, '{8192}, '{64}, 1'b1);
  // offsets out of order
  order_fw_case("PRP 20 KiB", 1'b0, 20480, '{0, 12288, 4096}, '{4, 64, 32}, 1'b1);
  order_fw_case("PRP 20 KiB to host", 1'b0, 20480, '{8192, 0, 16384, 4096}, '{64, 4, 128, 32}, 1'b0);
  // SGL of three segments
  order_fw_case("SGL 12 KiB", 1'b1, 12288, '{8192, 0, 4096}, '{64, 4, 32}, 1'b1);
  order_fw_case("SGL 20 KiB to host", 1'b1, 20480, '{12288, 4096, 0}, '{64, 32, 4}, 1'b0);
  // a context whose walker an earlier command left behind
  order_fw_reuse(1'b1);

  fw.service_on = 1'b1;
  drain();
endtask

// LIST AND SEGMENT READS AFTER THE CQE
// The host model fails any new read of a command's PRP list or SGL segment pages offered
// after its CQE address. These commands fail early while much of their list is still unread.
localparam int unsigned ORDER_LIST_COMMANDS = 8;

// PI type 1 Reads whose SGL has one Data Block of 200 to 700 bytes and a pointer in every
// segment, with a wrong reference tag in one of the first four blocks
task automatic test_sgl_reftag_late_segments();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  int unsigned nsid;
  int unsigned total;
  int unsigned used;
  bit [63:0] lba;
  bit [14:0] expected;
  data_bring_up(1);
  nsid = pi_nsid(1, 1'b0, 1'b1);
  lba = 64'd6000;
  // segment reads slow enough that the walk trails the FTL's data
  host.read_latency_min = 100;
  host.read_latency_max = 400;
  for (int unsigned k = 0; k < ORDER_LIST_COMMANDS; k++) begin
    int unsigned bad;
    xfer = new_xfer(OPC_READ, nsid, lba, 40);
    protect(xfer, 1'b0);
    xfer.use_sgl = 1'b1;
    total = 40 * data_model.host_block_bytes(xfer);
    used = 0;
    while (used < total) begin
      unv_tb_sgl_elem elem;
      int unsigned length;
      length = $urandom_range(200, 700);
      if (total - used < length + 200) length = total - used;
      elem = new(SGL_DATA, length);
      xfer.elems.push_back(elem);
      used += length;
    end
    foreach (xfer.elems[i]) xfer.segment_elems.push_back(1);
    xfer.segment_elems[$] = 0;
    xfer.segment_elems[xfer.segment_elems.size() - 2] = 2;
    void'(xfer.segment_elems.pop_back());

    data_model.preload_pi(nsid, lba, 40, xfer.lbat, 32'(lba));
    bad = $urandom_range(0, 3);
    data_model.corrupt_media_tuple(nsid, lba + bad, 64'h0000_0000_0000_0100);
    data_io(cmd, xfer, 1);
    expected = status_of(SCT_MEDIA, SC_REFTAG_CHECK);
    if (cmd.status[10:0] != expected[10:0])
      tb_fail($sformatf("testbench: the Read of block %0d predicts %s, not 2/84h", bad,
                        status_text(cmd.status)));
    wait_done(cmd, 50000);
    $display("[%0d] %s: %0d Data Blocks in %0d segments, block %0d wrong, CQE address %0d",
             cycle, cmd.name(), xfer.elems.size(), xfer.segment_elems.size(), bad,
             cmd.cqe_offer_cycle);
    lba += 64;
  end
  wait_cycles(2000);
  $display("MEASURE sgl_reftag_late_segments %0d list or segment reads after their CQE address",
           model.late_list_reads);
  drain();
endtask

// Reads and Writes with PRP1 not dword aligned and a PRP list, half of them chained from the
// list's first entry, ARREADY low at random, while valid Writes on SQ 2 keep the read channel
// busy
bit order_load_on = 1'b0;

task automatic order_write_load();
  unv_tb_cmd live[$];
  unv_tb_cmd cmd;
  bit [63:0] lba;
  lba = 64'd20000;
  while (order_load_on) begin
    for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
    if (live.size() < 6) begin
      io(cmd, OPC_WRITE, 2, 1, lba, 128);
      live.push_back(cmd);
      lba = (lba + 128 >= 64'd40000) ? 64'd20000 : lba + 128;
    end
    @(posedge clk);
  end
  foreach (live[i]) wait_done(live[i]);
endtask

task automatic test_prp_misaligned_late_list();
  unv_tb_cmd cmd;
  bit [14:0] expected;
  bring_up(2);
  host.read_latency_min = 20;
  host.read_latency_max = 300;
  host.ar_ready_pct = 30;
  order_load_on = 1'b1;
  fork
    order_write_load();
  join_none
  wait_cycles(3000);
  for (int unsigned k = 0; k < 2 * ORDER_LIST_COMMANDS; k++) begin
    int unsigned offset;
    offset = 4 * $urandom_range(0, 1000) + $urandom_range(1, 3);
    io(cmd, (k % 2 == 0) ? OPC_READ : OPC_WRITE, 1, 1, 64'd7000 + 256 * k,
       $urandom_range(128, 256), offset, (k % 4 < 2) ? 12'hFF8 : 8 * $urandom_range(0, 511));
    expected = status_of(SCT_GENERIC, SC_PRP_OFFSET);
    if (cmd.status[10:0] != expected[10:0])
      tb_fail($sformatf("testbench: PRP1 offset %h predicts %s, not 0/13h", offset,
                        status_text(cmd.status)));
    wait_done(cmd, 100000);
    $display("[%0d] %s: PRP1 offset %h, %0d list pages, CQE address %0d", cycle, cmd.name(), offset,
             cmd.list_pages.size(), cmd.cqe_offer_cycle);
  end
  order_load_on = 1'b0;
  wait_cycles(2000);
  $display("MEASURE prp_misaligned_late_list %0d list reads after their CQE address",
           model.late_list_reads);
  host.ar_ready_pct = 100;
  drain();
endtask

// SELECTION
function automatic bit is_order_test(input string name);
  return name inside {"shutdown_sqe_read_out", "fw_xfer_offsets", "sgl_reftag_late_segments",
                      "prp_misaligned_late_list"};
endfunction

task automatic run_order_test(input string name);
  case (name)
    "shutdown_sqe_read_out": test_shutdown_sqe_read_out();
    "fw_xfer_offsets": test_fw_xfer_offsets();
    "sgl_reftag_late_segments": test_sgl_reftag_late_segments();
    "prp_misaligned_late_list": test_prp_misaligned_late_list();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
