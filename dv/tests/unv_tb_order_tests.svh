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
// are created here, on a controller just enabled.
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
    $display("  %s: FTL command %0d, FTL completion %0d, CQE %0d", writes[i].name(),
             ftl_log_cycle[write_index], write_done, writes[i].done ? writes[i].cqe_cycle : 0);
    if (ftl_log_cycle[write_index] > flush_cycle || write_done > flush_cycle)
      tb_fail($sformatf("%s: %s at the FTL at cycle %0d and completed at %0d, the flush at %0d",
                        name, writes[i].name(), ftl_log_cycle[write_index], write_done, flush_cycle));
    if (!writes[i].done) continue;
    if (writes[i].cqe_cycle > last_cqe) last_cqe = writes[i].cqe_cycle;
    if (writes[i].cqe_cycle > flush_cycle)
      tb_fail($sformatf("%s: %s CQE at cycle %0d, after the flush at %0d", name, writes[i].name(),
                        writes[i].cqe_cycle, flush_cycle));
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

// SELECTION
function automatic bit is_order_test(input string name);
  return name inside {"shutdown_sqe_read_out"};
endfunction

task automatic run_order_test(input string name);
  case (name)
    "shutdown_sqe_read_out": test_shutdown_sqe_read_out();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
