// CONTROL-SIDE TESTS
// Included in tb_top after the other test files: arbitration, resets under full load, fused
// commands, abort and the firmware registers.

localparam int unsigned CTRL_CONTEXTS = 1024;
localparam int unsigned CTRL_CLEAR_CYCLES = CTRL_CONTEXTS + 64;
bit trace_load = 1'b0;
initial trace_load = $test$plusargs("trace_load");

localparam int unsigned CTRL_QUIESCE_CYCLES = 2;  // new host addresses may still be offered

// SQE FETCH LOG
// Every SQE read on the host bus, with its SQ and the number of SQEs it covers
int fetch_log_sq[$];
int unsigned fetch_log_count[$];
longint unsigned fetch_log_cycle[$];
int unsigned fetch_reads_out = 0;
longint unsigned ar_stall_cycles = 0;  // cycles with ARREADY low

always @(posedge clk) begin
  if (rst_n && model != null && host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE &&
      host_arid < ARID_LIST_BASE) begin
    fetch_log_sq.push_back(model.find_sq(host_araddr));
    fetch_log_count.push_back(((host_arlen + 1) << host_arsize) / SQE_BYTES);
    fetch_log_cycle.push_back(cycle);
    fetch_reads_out++;
  end
  if (rst_n && host_rvalid && host_rready && host_rlast && host_rid >= ARID_FETCH_BASE &&
      host_rid < ARID_LIST_BASE && fetch_reads_out != 0)
    fetch_reads_out--;
  if (!rst_n) fetch_reads_out = 0;
  if (!host_arready) ar_stall_cycles++;
end

// A fetch granted before CC.SHN still reads its SQEs. Its read address is offered by the 20th
// cycle after the CC.SHN data beat, one cycle later for every cycle that ARREADY is low.
localparam int unsigned CTRL_SHUTDOWN_FETCH_CYCLES = 20;
longint unsigned fetch_log_stalls[$];

always @(posedge clk)
  if (rst_n && model != null && host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE &&
      host_arid < ARID_LIST_BASE)
    fetch_log_stalls.push_back(ar_stall_cycles);

// ENVIRONMENT RESPONSE TIMES
// The terms of the drain bound as this run's environment gives them: R from a read address
// (first cycle of ARVALID) to its last beat, W from a write address to its response, P from the
// first offered beat of an FTL write packet to its last, and A from the abort request to the
// acknowledge.
longint unsigned worst_read = 0;
longint unsigned worst_write = 0;
longint unsigned worst_packet = 0;
longint unsigned worst_abort = 0;
longint unsigned read_issue_cycle[256];
longint unsigned write_address_cycles[$];
longint unsigned ar_offer_cycle = 0;
longint unsigned aw_offer_cycle = 0;
bit ar_offered = 1'b0;
bit aw_offered = 1'b0;
longint unsigned packet_start = 0;
bit packet_open = 1'b0;
longint unsigned abort_req_cycle = 0;
longint unsigned abort_ack_cycle = 0;
int unsigned abort_requests = 0;
logic abort_req_seen = 1'b0;
logic abort_ack_seen = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    write_address_cycles.delete();
    ar_offered = 1'b0;
    aw_offered = 1'b0;
    packet_open = 1'b0;
    abort_req_seen = 1'b0;
    abort_ack_seen = 1'b0;
  end else begin
    if (host_arvalid && !ar_offered) ar_offer_cycle = cycle;
    ar_offered = host_arvalid && !host_arready;
    if (host_arvalid && host_arready) read_issue_cycle[host_arid] = ar_offer_cycle;
    if (host_rvalid && host_rready && host_rlast && cycle - read_issue_cycle[host_rid] > worst_read)
      worst_read = cycle - read_issue_cycle[host_rid];
    if (host_awvalid && !aw_offered) aw_offer_cycle = cycle;
    aw_offered = host_awvalid && !host_awready;
    if (host_awvalid && host_awready) write_address_cycles.push_back(aw_offer_cycle);
    if (host_bvalid && host_bready && write_address_cycles.size() != 0) begin
      longint unsigned address;
      address = write_address_cycles.pop_front();
      if (cycle - address > worst_write) worst_write = cycle - address;
    end
    if (ftl_wr_tvalid && !packet_open) begin
      packet_open = 1'b1;
      packet_start = cycle;
    end
    if (ftl_wr_tvalid && ftl_wr_tready && ftl_wr_tlast) begin
      packet_open = 1'b0;
      if (cycle - packet_start > worst_packet) worst_packet = cycle - packet_start;
    end
    if (ftl_abort_req && !abort_req_seen) begin
      abort_req_cycle = cycle;
      abort_requests++;
    end
    if (ftl_abort_ack && !abort_ack_seen) begin
      abort_ack_cycle = cycle;
      if (cycle - abort_req_cycle > worst_abort) worst_abort = cycle - abort_req_cycle;
    end
    abort_req_seen = ftl_abort_req;
    abort_ack_seen = ftl_abort_ack;
  end
end

function automatic longint unsigned drain_bound();
  return 16 + worst_read + worst_write + worst_packet + worst_abort + CTRL_CLEAR_CYCLES;
endfunction

// FTL TRANSFERS DURING A CLEAR
// From the abort acknowledge until the test marks the end of the reset, no FTL transfer may
// happen on any port, whatever the FTL offers.
bit clear_watch = 1'b0;
int unsigned clear_transfers = 0;

always @(posedge clk) begin
  if (clear_watch && rst_n && abort_ack_seen === 1'b0 && abort_ack_cycle != 0 &&
      cycle > abort_ack_cycle) begin
    if ((ftl_cmd_valid && ftl_cmd_ready) || (ftl_wr_tvalid && ftl_wr_tready) ||
        (ftl_cpl_valid && ftl_cpl_ready) || (ftl_rd_tvalid && ftl_rd_tready)) begin
      clear_transfers++;
      if (clear_transfers <= 3) $display("[%0d] FTL transfer during the clear", cycle);
    end
  end
end

// STRAY FTL BEATS DURING A CLEAR
// A completion and a read beat for tag 0 are forced onto the FTL ports for the first NUM_CTX
// cycles of a clear, which is shorter than the clear, and neither may be taken.
int unsigned stray_offered = 0;
int unsigned stray_taken = 0;
bit stray_on = 1'b0;

always @(posedge clk) begin
  if (stray_on) begin
    stray_offered++;
    if (ftl_cpl_ready || ftl_rd_tready) begin
      stray_taken++;
      if (stray_taken <= 3) $display("[%0d] a stray FTL beat was taken during the clear", cycle);
    end
  end
end

task automatic offer_stray_beats();
  force ftl_cpl_valid = 1'b1;
  force ftl_cpl_tag = '0;
  force ftl_cpl_status = '0;
  force ftl_rd_tvalid = 1'b1;
  force ftl_rd_tid = '0;
  force ftl_rd_tlast = 1'b1;
  force ftl_rd_tuser = '0;
  @(posedge clk);
  stray_on = 1'b1;
  wait_cycles(CTRL_CONTEXTS);
  stray_on = 1'b0;
  // Withdraw the beats before releasing them: one simulator keeps a released value until the
  // FTL model next assigns it, and the model lowers VALID only after a handshake.
  force ftl_cpl_valid = 1'b0;
  force ftl_rd_tvalid = 1'b0;
  @(posedge clk);
  release ftl_cpl_valid;
  release ftl_cpl_tag;
  release ftl_cpl_status;
  release ftl_rd_tvalid;
  release ftl_rd_tid;
  release ftl_rd_tlast;
  release ftl_rd_tuser;
endtask

// Offers stray beats from the first cycle of the clear. In A + 1, the cycle after the abort
// acknowledge, the ports still take every beat and drop it.
task automatic stray_after_abort(input longint unsigned limit = 200000);
  longint unsigned start;
  start = cycle;
  while (!abort_ack_seen && cycle - start < limit) @(posedge clk);
  if (!abort_ack_seen) return;
  while (cycle < abort_ack_cycle + 2) @(posedge clk);
  offer_stray_beats();
endtask

task automatic check_stray(input string name);
  if (stray_offered == 0) tb_fail($sformatf("%s: no stray FTL beat was offered during the clear", name));
  if (stray_taken != 0)
    tb_fail($sformatf("%s: %0d stray FTL beats taken while the controller was being cleared", name,
                      stray_taken));
  stray_offered = 0;
  stray_taken = 0;
endtask

// LOAD
// Reads and writes from one block to 128 KiB on both namespaces, with PRP offsets. Most are
// small so that contexts fill as well as the buffer.
task automatic every_size_traffic(input int unsigned sqid, input int unsigned count,
                                  input bit [63:0] lba_base, input int unsigned small_first = 0);
  unv_tb_cmd cmd;
  bit [63:0] lba_512;
  bit [63:0] lba_4k;
  lba_512 = lba_base;
  lba_4k = lba_base / 8;
  for (int unsigned i = 0; i < small_first; i++) begin
    int unsigned blocks;
    blocks = $urandom_range(1, 8);
    io(cmd, $urandom_range(0, 1) ? OPC_WRITE : OPC_READ, sqid, 1, lba_512, blocks,
       4 * $urandom_range(0, 1023), 0, 1'b1);
    lba_512 += blocks;
  end
  for (int unsigned i = 0; i < count; i++) begin
    bit write;
    int unsigned size_class;
    int unsigned blocks;
    write = $urandom_range(0, 1);
    size_class = $urandom_range(0, 19);
    if (size_class >= 17) begin
      blocks = $urandom_range(1, 32);
      io(cmd, write ? OPC_WRITE : OPC_READ, sqid, 2, lba_4k, blocks, 0,
         8 * $urandom_range(0, 511), 1'b1);
      lba_4k += blocks;
    end else begin
      if (size_class < 12) blocks = $urandom_range(1, 8);
      else if (size_class < 16) blocks = $urandom_range(9, 64);
      else blocks = $urandom_range(65, 256);
      io(cmd, write ? OPC_WRITE : OPC_READ, sqid, 1, lba_512, blocks, 4 * $urandom_range(0, 1023),
         8 * $urandom_range(0, 511), 1'b1);
      lba_512 += blocks;
    end
  end
endtask

// Starts every_size_traffic on each queue and returns once the load is in flight
task automatic start_full_load(input int unsigned pairs, input int unsigned per_queue);
  longint unsigned start;
  host.read_latency_min = 200;
  host.read_latency_max = 900;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  host.r_valid_pct = 90;
  host.ar_ready_pct = 90;
  host.b_valid_pct = 80;
  ftl.cpl_latency_min = 5000;
  ftl.cpl_latency_max = 20000;
  ftl.read_latency_min = 20;
  ftl.read_latency_max = 800;
  ftl.wr_ready_pct = 80;
  ftl.out_of_order = 1'b1;
  for (int unsigned qid = 1; qid <= pairs; qid++) begin
    automatic int unsigned queue = qid;
    fork
      every_size_traffic(queue, per_queue, 64'd2048 * queue, 24);
    join_none
  end
  start = cycle;
  while (!(ftl_open >= 96 && host.reads.size() >= 32 && (packet_open || ftl_rd_tvalid)) &&
         cycle - start < 100000) begin
    @(posedge clk);
    if (trace_load && cycle % 2000 == 0)
      $display("[%0d] load: %0d outstanding, %0d open at the FTL, %0d host reads out, %0d fetched", cycle,
               model.outstanding.num(), ftl_open, host.reads.size(), fetch_log_cycle.size());
  end
  $display("reset with %0d commands outstanding, %0d open at the FTL, %0d host reads out",
           model.outstanding.num(), ftl_open, host.reads.size());
  if (ftl_open < 64 || host.reads.size() < 16)
    tb_fail("the load never reached 64 open FTL commands and 16 host reads together");
endtask

// The host forgets its queues after a reset, and writes cut short leave their blocks undefined
task automatic host_forgets();
  foreach (model.media_writers[i])
    if (!model.media_writers[i].done) forget_media(model.media_writers[i]);
  model.reset();
  fw.forget();
  set_backpressure(100, 1'b0);
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 1;
  ftl.read_latency_min = 1;
  ftl.read_latency_max = 1;
endtask

// Traffic after a reset, checked against the model
task automatic traffic_after_reset(input bit setup_again);
  if (setup_again) begin
    ep_msix_en <= 1'b0;
    fw.service_on = 1'b1;
    bring_up(2, 32);
  end else begin
    enable_controller();
    setup_msix(3);
    for (int unsigned qid = 1; qid <= 2; qid++) begin
      create_io_cq(qid, 32, qid);
      create_io_sq(qid, 32, qid);
    end
  end
  fork
    every_size_traffic(1, 12, 64'd200000);
    every_size_traffic(2, 12, 64'd300000);
  join
  drain();
endtask

// DRAIN CHECKS
task automatic watch_drain(input longint unsigned drain_start);
  request_watch_from = drain_start + CTRL_QUIESCE_CYCLES;
  late_reads = 0;
  late_writes = 0;
  clear_transfers = 0;
  abort_ack_cycle = 0;
  clear_watch = 1'b1;
endtask

task automatic check_drain(input string name, input longint unsigned drain_start,
                           input longint unsigned drain_end, input int unsigned aborts_before,
                           input int unsigned restarted_clears = 0);
  longint unsigned bound;
  bound = drain_bound() + restarted_clears * CTRL_CLEAR_CYCLES;
  request_watch_from = 64'hFFFF_FFFF_FFFF_FFFF;
  clear_watch = 1'b0;
  $display("MEASURE %s_drain %0d bound %0d (R %0d, W %0d, P %0d, A %0d)", name,
           drain_end - drain_start, bound, worst_read, worst_write, worst_packet, worst_abort);
  if (late_reads != 0 || late_writes != 0)
    tb_fail($sformatf("%s: %0d host reads and %0d host writes requested after the drain started",
                      name, late_reads, late_writes));
  if (abort_requests == aborts_before)
    tb_fail($sformatf("%s: the drain ran no FTL abort handshake", name));
  if (drain_end - drain_start > bound)
    tb_fail($sformatf("%s: the reset ended %0d cycles after it started, past the drain bound %0d",
                      name, drain_end - drain_start, bound));
  if (clear_transfers != 0)
    tb_fail($sformatf("%s: %0d FTL transfers between the abort acknowledge and the end of the reset",
                      name, clear_transfers));
endtask

// Admin queue registers after a reset, either as written or cleared
task automatic check_admin_registers(input string name, input bit kept, input bit [31:0] aqa,
                                     input bit [63:0] asq, input bit [63:0] acq);
  bit [31:0] value;
  bit [63:0] wide;
  bar0.read32(BAR0_AQA, value);
  if (value != (kept ? aqa : 32'd0))
    tb_fail($sformatf("%s: AQA reads %h, expected %h", name, value, kept ? aqa : 32'd0));
  bar0.read64(BAR0_ASQ, wide);
  if (wide != (kept ? asq : 64'd0))
    tb_fail($sformatf("%s: ASQ reads %h, expected %h", name, wide, kept ? asq : 64'd0));
  bar0.read64(BAR0_ACQ, wide);
  if (wide != (kept ? acq : 64'd0))
    tb_fail($sformatf("%s: ACQ reads %h, expected %h", name, wide, kept ? acq : 64'd0));
endtask

// Polls CSTS back to back and returns the cycle of the first read that shows RDY at value
task automatic poll_ready(input bit value, input int unsigned limit, output longint unsigned seen);
  bit [31:0] csts;
  longint unsigned start;
  start = cycle;
  seen = 0;
  do begin
    bar0.read32(BAR0_CSTS, csts);
    if (cycle - start > limit) begin
      tb_fail($sformatf("CSTS.RDY did not become %0d in %0d cycles (CSTS %h)", value, limit, csts));
      return;
    end
  end while (csts[CSTS_RDY] != value);
  seen = cycle;
endtask

// A BAR0 read and a firmware read in the first cycle after a reset ends
task automatic first_cycle_accesses(input string name, input bit [31:0] expected_cc);
  bit [31:0] cc;
  bit [31:0] version;
  fork
    bar0.read32_now(BAR0_CC, cc);
    fw.read(FW_VERSION, version);
  join
  if (cc != expected_cc)
    tb_fail($sformatf("%s: CC read in the first cycle after the reset gives %h, expected %h", name,
                      cc, expected_cc));
  if (version != FW_VERSION_VALUE)
    tb_fail($sformatf("%s: VERSION read in the first cycle after the reset gives %h", name, version));
endtask

// RESETS UNDER FULL LOAD
// kind: cc, shn_normal, shn_abrupt, nssr, flr, rst
task automatic test_reset_load(input string kind);
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  bit [31:0] value;
  bit [31:0] generation;
  longint unsigned start;
  longint unsigned finish;
  int unsigned aborts_before;

  bring_up(16, 64);
  bar0.read32(BAR0_AQA, aqa);
  bar0.read64(BAR0_ASQ, asq);
  bar0.read64(BAR0_ACQ, acq);
  start_full_load(16, 24);
  fw.read(FW_GEN, generation);
  aborts_before = abort_requests;

  case (kind)
    "cc": begin
      bar0.write32(BAR0_CC, cc_value(1'b0));
      start = bar0.last_write_cycle;
      watch_drain(start);
      fork
        stray_after_abort();
      join_none
      poll_ready(1'b0, 200000, finish);
      check_drain(kind, start, finish, aborts_before);
      first_cycle_accesses(kind, cc_value(1'b0));
      disable fork;
      check_stray(kind);
      check_admin_registers(kind, 1'b1, aqa, asq, acq);
      host_forgets();
      traffic_after_reset(1'b0);
    end

    "shn_normal", "shn_abrupt": begin
      bit [31:0] csts;
      int unsigned fetches_before;
      int unsigned flushes_before;
      int unsigned late_fetches;
      longint unsigned stalls_at_start;
      flushes_before = ftl_open_at_flush.size();
      fetches_before = fetch_log_cycle.size();
      bar0.write32(BAR0_CC, cc_value(1'b1, kind == "shn_normal" ? 2'b01 : 2'b10));
      start = bar0.last_write_cycle;
      // the cycles from the data beat to here count as ARREADY low, which errs towards a pass
      stalls_at_start = ar_stall_cycles - (cycle - start);
      bar0.read32(BAR0_CSTS, csts);
      if (csts[CSTS_SHST_LSB+:2] == 2'b00)
        tb_fail($sformatf("%s: CSTS.SHST reads 00b right after the CC.SHN write", kind));
      // the submitters stop, and every command fetched before the shutdown must complete
      disable fork;
      wait_shutdown_done(csts);
      late_fetches = 0;
      for (int i = fetches_before; i < fetch_log_cycle.size(); i++)
        if (fetch_log_cycle[i] > start + CTRL_SHUTDOWN_FETCH_CYCLES +
                                     (fetch_log_stalls[i] - stalls_at_start)) begin
          late_fetches++;
          if (late_fetches <= 3)
            $display("[%0d] SQE fetch of SQ %0d, %0d SQEs, %0d cycles after the CC.SHN write",
                     fetch_log_cycle[i], fetch_log_sq[i], fetch_log_count[i],
                     fetch_log_cycle[i] - start);
        end
      if (late_fetches != 0)
        tb_fail($sformatf("%s: %0d SQE fetches issued after the shutdown started", kind, late_fetches));
      check_shutdown_flush(flushes_before);
      foreach (model.outstanding[index]) begin
        unv_tb_cmd cmd;
        cmd = model.outstanding[index];
        if (model.sq[cmd.sqid].slot_state[cmd.slot] == 2)
          tb_fail($sformatf("%s: %s was fetched but has no CQE after the shutdown", kind, cmd.name()));
      end
      $display("MEASURE %s_to_shst_complete %0d", kind, cycle - start);
      check_admin_registers(kind, 1'b1, aqa, asq, acq);
      // the host then disables the controller and starts again
      bar0.write32(BAR0_CC, cc_value(1'b0));
      wait_ready(1'b0, 200000);
      host_forgets();
      traffic_after_reset(1'b0);
    end

    "nssr": begin
      bar0.write32(BAR0_NSSR, NSSR_MAGIC);
      start = bar0.last_write_cycle;
      watch_drain(start);
      fork
        stray_after_abort();
      join_none
      poll_ready(1'b0, 200000, finish);
      fw.read(FW_GEN, value);
      if (value[GEN_W-1:0] == generation[GEN_W-1:0])
        tb_fail("nssr: the reset generation did not advance");
      check_drain(kind, start, finish, aborts_before);
      first_cycle_accesses(kind, 32'd0);
      disable fork;
      check_stray(kind);
      bar0.read32(BAR0_CSTS, value);
      if (value[CSTS_RDY] || !value[CSTS_NSSRO])
        tb_fail($sformatf("nssr: CSTS reads %h, expected RDY clear and NSSRO set", value));
      check_admin_registers(kind, 1'b0, aqa, asq, acq);
      host_forgets();
      ep_msix_en <= 1'b0;
      check_feature_resets("NSSR under load");
      traffic_after_reset(1'b1);
    end

    "flr": begin
      int unsigned pulses;
      pulses = flr_done_pulses;
      ep_flr_req <= 1'b1;
      @(posedge clk);
      start = cycle;
      watch_drain(start);
      fork
        stray_after_abort();
      join_none
      while (flr_done_pulses == pulses && cycle - start < 200000) @(posedge clk);
      ep_flr_req <= 1'b0;
      finish = flr_done_cycle;
      if (flr_done_pulses == pulses) tb_fail("flr: ep_flr_done never pulsed");
      first_cycle_accesses(kind, 32'd0);
      check_drain(kind, start, finish, aborts_before);
      disable fork;
      check_stray(kind);
      check_admin_registers(kind, 1'b0, aqa, asq, acq);
      host_forgets();
      ep_msix_en <= 1'b0;
      check_feature_resets("a function-level reset under load");
      traffic_after_reset(1'b1);
    end

    "rst": begin
      bit [31:0] vs;
      bit [31:0] version;
      bit [31:0] csts;
      rst_n <= 1'b0;
      @(posedge clk);
      disable fork;
      bar0.abandon();
      fw.abandon();
      fw.service_on = 1'b0;
      wait_cycles(4);
      if (host_arvalid || host_awvalid || ftl_cmd_valid || ftl_wr_tvalid)
        tb_fail("rst: a host request or FTL transfer is offered while rst_n is low");
      host_forgets();
      rst_n <= 1'b1;
      fork
        offer_stray_beats();
      join_none
      fork
        bar0.read32_now(BAR0_VS, vs);
        fw.read(FW_VERSION, version);
      join
      wait fork;
      check_stray(kind);
      bar0.read32(BAR0_CSTS, csts);
      if (vs != NVME_VS_2_0) tb_fail($sformatf("rst: VS right after the reset reads %h", vs));
      if (version != FW_VERSION_VALUE)
        tb_fail($sformatf("rst: VERSION right after the reset reads %h", version));
      if (csts != 0) tb_fail($sformatf("rst: CSTS right after the reset reads %h", csts));
      check_admin_registers(kind, 1'b0, aqa, asq, acq);
      check_feature_resets("rst_n under load");
      traffic_after_reset(1'b1);
    end

    default: $fatal(1, "unknown reset kind %s", kind);
  endcase
endtask

// ENABLE WITH AN ARBITRATION METHOD
task automatic enable_with_ams(input bit [2:0] ams, input int unsigned entries = 16);
  bit [63:0] asq;
  bit [63:0] acq;
  bit [31:0] cc;
  wait_ready(1'b0);
  while (cycle < reset_end_cycle + enable_wait) @(posedge clk);
  asq = model.alloc_pages((entries * SQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
  acq = model.alloc_pages((entries * CQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
  model.create_sq(0, asq, entries, 0, 0);
  model.create_cq(0, acq, entries, 0, 1'b1);
  bar0.write32(BAR0_AQA, {4'd0, 12'(entries - 1), 4'd0, 12'(entries - 1)});
  bar0.write64(BAR0_ASQ, asq);
  bar0.write64(BAR0_ACQ, acq);
  cc = cc_value(1'b0) | (32'(ams) << CC_AMS_LSB);
  bar0.write32(BAR0_CC, cc);
  bar0.write32(BAR0_CC, cc | (1 << CC_EN));
  wait_ready(1'b1);
endtask

// Weighted round robin, then I/O pairs with qid as vector and the priority class_of gives
// (0 urgent, 1 high, 2 medium, 3 low)
task automatic bring_up_wrr(input int unsigned pairs, input int unsigned entries,
                            input int unsigned classes[$], input bit [31:0] arbitration);
  unv_tb_cmd cmd;
  setup_firmware();
  enable_with_ams(3'b001);
  setup_msix(pairs + 1);
  features(cmd, 1'b1, 8'h01, arbitration);
  for (int unsigned qid = 1; qid <= pairs; qid++) begin
    create_io_cq(qid, entries, qid);
    create_io_sq(qid, entries, qid, classes[(qid - 1) % classes.size()]);
  end
endtask

// CC.EN CLEARED WITH 1,000 COMMANDS AND 128 HOST READS IN FLIGHT
// Fifteen weighted SQs fill the contexts outside the admin and urgent reserve, and two urgent
// SQs fill the urgent share, while the FTL holds every completion.
task automatic test_cc_disable_1000();
  unv_tb_cmd cmd;
  unv_tb_cmd writes[$];
  int unsigned classes[$];
  int unsigned pairs;
  int unsigned per_queue;
  int unsigned fetched;
  int unsigned in_flight;
  int unsigned completed_before;
  int unsigned fetches_before;
  int unsigned reads_out;
  int unsigned peak_in_flight;
  int unsigned aborts_before;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  longint unsigned start;
  longint unsigned finish;
  bit [63:0] lba;

  pairs = 17;
  per_queue = 63;
  classes = '{1, 2, 3, 1, 2, 3, 1, 2, 3, 1, 2, 3, 1, 2, 3, 0, 0};
  bring_up_wrr(pairs, 64, classes, 32'h0000_0003);
  bar0.read32(BAR0_AQA, aqa);
  bar0.read64(BAR0_ASQ, asq);
  bar0.read64(BAR0_ACQ, acq);

  // blocks to read back after the re-enable
  for (int i = 0; i < 4; i++) begin
    io(cmd, OPC_WRITE, 1, 1, 64'd60000 + 8 * i, 8);
    writes.push_back(cmd);
  end
  drain();

  // 16 write chunks of eight 512 B reads each fill the 128 data read tags
  // SQE reads return quickly and data reads slowly, so the write data is still landing when
  // the last commands are fetched
  fw.write(FW_BUF_QUOTA, {16'd0, 8'd15, 8'd16});
  host.read_latency_min = 40;
  host.read_latency_max = 200;
  host.slow_read_cycles = 4000;
  host.slow_read_first.push_back(model.next_page);
  host.slow_read_last.push_back(64'hFFFF_FFFF_FFFF_FFFF);
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.cpl_latency_min = 400000;
  ftl.cpl_latency_max = 400000;
  ftl.read_latency_min = 50;
  ftl.read_latency_max = 2000;
  ftl.out_of_order = 1'b1;

  completed_before = model.completed;
  fetches_before = fetch_log_cycle.size();
  lba = 0;
  for (int unsigned i = 0; i < per_queue; i++)
    for (int unsigned qid = 1; qid <= pairs; qid++) begin
      bit write;
      int unsigned blocks;
      write = (i % 2 == 0);
      blocks = write ? 8 : 1;
      io(cmd, write ? OPC_WRITE : OPC_READ, qid, 1, lba, blocks, 0, 0, 1'b0);
      lba += blocks;
      if (classes[qid - 1] != 0 && (i % 8 == 7 || i + 1 == per_queue)) ring_sq(qid);
    end

  // Weighted grants stop at the reserve, so the urgent SQs are rung once the weighted
  // commands have taken every context outside it.
  start = cycle;
  peak_in_flight = 0;
  for (int phase = 0; phase < 2; phase++) begin
    do begin
      @(posedge clk);
      fetched = 0;
      for (int i = fetches_before; i < fetch_log_cycle.size(); i++)
        if (fetch_log_sq[i] > 0) fetched += fetch_log_count[i];
      in_flight = fetched - (model.completed - completed_before);
      reads_out = host.reads.size();
      if (in_flight > peak_in_flight) peak_in_flight = in_flight;
      if (trace_load && cycle % 2000 == 0)
        $display("[%0d] fetched %0d in flight %0d host reads %0d", cycle, fetched, in_flight, reads_out);
    end while (!(phase == 0 ? in_flight >= CTRL_CONTEXTS - CTRL_CONTEXTS / 16 - CTRL_CONTEXTS / 64 - 8 :
                 in_flight >= 1000 && reads_out >= 128) && cycle - start < 300000);
    if (phase == 0)
      for (int unsigned qid = 1; qid <= pairs; qid++) if (classes[qid - 1] == 0) ring_sq(qid);
  end
  $display("CC.EN cleared with %0d commands in flight (peak %0d) and %0d host reads out",
           in_flight, peak_in_flight, reads_out);
  if (in_flight < 1000 || reads_out < 128)
    tb_fail($sformatf("the load reached %0d commands and %0d host reads in flight, not 1,000 and 128",
                      in_flight, reads_out));

  aborts_before = abort_requests;
  bar0.write32(BAR0_CC, cc_value(1'b0) | (32'd1 << CC_AMS_LSB));
  start = bar0.last_write_cycle;
  watch_drain(start);
  poll_ready(1'b0, 200000, finish);
  check_drain("cc_disable_1000", start, finish, aborts_before);
  first_cycle_accesses("cc_disable_1000", cc_value(1'b0) | (32'd1 << CC_AMS_LSB));
  check_admin_registers("cc_disable_1000", 1'b1, aqa, asq, acq);

  // re-enable, then read back blocks of completed writes on reused contexts
  host_forgets();
  host.slow_read_cycles = 0;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 64, 1);
  create_io_sq(1, 64, 1);
  foreach (writes[i]) if (writes[i].done) io(cmd, OPC_READ, 1, 1, writes[i].slba, writes[i].blocks);
  traffic(1, 24, 8, 64'd70000);
  drain();
endtask

// RESETS THAT MEET
// kind: flr_in_nssr, flr_in_nssr_clear, rst_in_cc, rst_in_cc_clear, cc_reenable
task automatic test_reset_meet(input string kind);
  bit [31:0] generation;
  bit [31:0] value;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  longint unsigned start;
  longint unsigned finish;
  int unsigned aborts_before;
  int unsigned delay;

  bring_up(16, 64);
  bar0.read32(BAR0_AQA, aqa);
  bar0.read64(BAR0_ASQ, asq);
  bar0.read64(BAR0_ACQ, acq);
  start_full_load(16, 24);
  fw.read(FW_GEN, generation);
  aborts_before = abort_requests;
  delay = $urandom_range(20, 400);

  case (kind)
    "flr_in_nssr", "flr_in_nssr_clear": begin
      int unsigned pulses;
      pulses = flr_done_pulses;
      bar0.write32(BAR0_NSSR, NSSR_MAGIC);
      start = bar0.last_write_cycle;
      watch_drain(start);
      // the FLR arrives while the NSSR drains, or during its clear, which then restarts
      if (kind == "flr_in_nssr_clear") begin
        while (!abort_ack_seen && cycle - start < 200000) @(posedge clk);
        wait_cycles(delay);
      end else wait_cycles(delay);
      ep_flr_req <= 1'b1;
      while (flr_done_pulses == pulses && cycle - start < 200000) @(posedge clk);
      ep_flr_req <= 1'b0;
      finish = flr_done_cycle;
      if (flr_done_pulses == pulses) tb_fail($sformatf("%s: ep_flr_done never pulsed", kind));
      first_cycle_accesses(kind, 32'd0);
      // one sequence that ends as a function-level reset; a restarted clear adds one clear
      check_drain(kind, start, finish, aborts_before, kind == "flr_in_nssr_clear");
      if (abort_requests != aborts_before + 1)
        tb_fail($sformatf("%s: %0d FTL abort handshakes, expected one", kind,
                          abort_requests - aborts_before));
      disable fork;
      fw.read(FW_GEN, value);
      if (value[GEN_W-1:0] == generation[GEN_W-1:0])
        tb_fail($sformatf("%s: the reset generation did not advance", kind));
      bar0.read32(BAR0_CSTS, value);
      if (value[CSTS_RDY] || !value[CSTS_NSSRO])
        tb_fail($sformatf("%s: CSTS reads %h, expected RDY clear and NSSRO set", kind, value));
      check_admin_registers(kind, 1'b0, aqa, asq, acq);
      host_forgets();
      ep_msix_en <= 1'b0;
      check_feature_resets("an FLR during NSSR");
      traffic_after_reset(1'b1);
    end

    "rst_in_cc", "rst_in_cc_clear": begin
      bit [31:0] vs;
      bit [31:0] version;
      bar0.write32(BAR0_CC, cc_value(1'b0));
      start = bar0.last_write_cycle;
      watch_drain(start);
      // rst_n during the drain or the clear of the CC.EN reset
      if (kind == "rst_in_cc_clear") begin
        while (!abort_ack_seen && cycle - start < 200000) @(posedge clk);
        if (!abort_ack_seen) tb_fail("rst_in_cc_clear: the drain never reached the abort acknowledge");
      end
      wait_cycles(delay);
      rst_n <= 1'b0;
      @(posedge clk);
      disable fork;
      request_watch_from = 64'hFFFF_FFFF_FFFF_FFFF;
      clear_watch = 1'b0;
      bar0.abandon();
      fw.abandon();
      fw.service_on = 1'b0;
      wait_cycles(4);
      if (late_reads != 0 || late_writes != 0)
        tb_fail($sformatf("%s: %0d host reads and %0d host writes requested after the drain started",
                          kind, late_reads, late_writes));
      host_forgets();
      rst_n <= 1'b1;
      fork
        bar0.read32_now(BAR0_VS, vs);
        fw.read(FW_VERSION, version);
      join
      if (vs != NVME_VS_2_0) tb_fail($sformatf("%s: VS right after the reset reads %h", kind, vs));
      if (version != FW_VERSION_VALUE)
        tb_fail($sformatf("%s: VERSION right after the reset reads %h", kind, version));
      check_admin_registers(kind, 1'b0, aqa, asq, acq);
      traffic_after_reset(1'b1);
    end

    "cc_reenable": begin
      int unsigned events_seen;
      bar0.write32(BAR0_CC, cc_value(1'b0));
      start = bar0.last_write_cycle;
      watch_drain(start);
      wait_cycles(delay);
      bar0.write32(BAR0_CC, cc_value(1'b1));
      // the reset runs to its end, A + N + 2 by the abort handshake, then the controller
      // enables again with the kept admin queues
      while ((abort_ack_cycle == 0 || cycle < abort_ack_cycle + CTRL_CLEAR_CYCLES + 2) &&
             cycle - start < 200000)
        @(posedge clk);
      finish = cycle;
      fw.read(FW_GEN, value);
      if (value[GEN_W-1:0] == generation[GEN_W-1:0])
        tb_fail("cc_reenable: the reset generation did not advance");
      check_drain(kind, start, finish, aborts_before);
      disable fork;
      host_forgets();
      model.create_sq(0, asq, aqa[11:0] + 1, 0, 0);
      model.create_cq(0, acq, aqa[27:16] + 1, 0, 1'b1);
      wait_ready(1'b1, 50000);
      bar0.read32(BAR0_CC, value);
      if (value != cc_value(1'b1)) tb_fail($sformatf("cc_reenable: CC reads %h", value));
      check_admin_registers(kind, 1'b1, aqa, asq, acq);
      setup_msix(3);
      for (int unsigned qid = 1; qid <= 2; qid++) begin
        create_io_cq(qid, 32, qid);
        create_io_sq(qid, 32, qid);
      end
      fork
        every_size_traffic(1, 12, 64'd200000);
        every_size_traffic(2, 12, 64'd300000);
      join
      drain();
    end

    default: $fatal(1, "unknown reset kind %s", kind);
  endcase
endtask

// WEIGHTED ROUND ROBIN
// Two SQs in each of high, medium and low stay backlogged with Flush commands. Over a window of
// whole rounds each class gets its weight in grants, one SQE fetch read a grant.

// Stops the top-up loop forked by the tests below. It is kept in the module rather than in the
// test task, because Verilator hands a forked process its own copy of a task's local that the
// process only reads, so a stop written by the parent after the fork is never seen there.
bit top_up_stop = 1'b0;

task automatic top_up(input int unsigned qid, input int unsigned keep);
  unv_tb_cmd cmd;
  int unsigned placed;
  placed = 0;
  while (model.sq[qid].used() < keep && !model.sq[qid].full()) begin
    cmd = new_cmd(qid);
    cmd.sqe = unv_tb_model::sqe_io(OPC_FLUSH, cmd.cid, 1, 0, 0, 0, 0);
    model.predict_io(cmd);
    submit(cmd, 1'b0);
    placed++;
  end
  if (placed != 0) ring_sq(qid);
endtask

task automatic test_wrr_class_shares();
  int unsigned classes[$];
  int unsigned weight[4];
  int unsigned grants[4];
  int unsigned sqes[4];
  int unsigned round;
  int unsigned rounds;
  int unsigned first;
  int unsigned burst;
  int class_of[MAX_QUEUES];

  // HPW 5, MPW 2, LPW 0 and a burst of 4
  weight = '{0, 6, 3, 1};
  burst = 4;
  classes = '{1, 2, 3};
  bring_up_wrr(6, 64, classes, {8'd5, 8'd2, 8'd0, 8'd2});
  for (int q = 0; q < MAX_QUEUES; q++) class_of[q] = -1;
  for (int unsigned qid = 1; qid <= 6; qid++) class_of[qid] = classes[(qid - 1) % 3];

  // slow SQE reads pace the controller, so the SQs stay backlogged
  host.read_latency_min = 1000;
  host.read_latency_max = 1000;
  top_up_stop = 1'b0;
  fork
    while (!top_up_stop) begin
      for (int unsigned qid = 1; qid <= 6; qid++) top_up(qid, 56);
      wait_cycles(16);
    end
  join_none
  wait_cycles(6000);

  round = 0;
  foreach (weight[c]) round += weight[c];
  rounds = 40;
  first = fetch_log_cycle.size();
  wait (fetch_log_cycle.size() >= first + rounds * round);
  top_up_stop = 1'b1;
  wait fork;

  foreach (grants[c]) begin
    grants[c] = 0;
    sqes[c] = 0;
  end
  for (int i = first; i < first + rounds * round; i++) begin
    if (fetch_log_sq[i] <= 0 || class_of[fetch_log_sq[i]] < 0) begin
      tb_fail($sformatf("SQE fetch of SQ %0d in the window", fetch_log_sq[i]));
      continue;
    end
    grants[class_of[fetch_log_sq[i]]]++;
    sqes[class_of[fetch_log_sq[i]]] += fetch_log_count[i];
  end
  if (trace_load)
    for (int unsigned qid = 1; qid <= 6; qid++) begin
      int unsigned count = 0;
      for (int i = first; i < first + rounds * round; i++) if (fetch_log_sq[i] == qid) count++;
      $display("SQ %0d: %0d grants in the window, %0d published, head %0d, %0d fetched, %0d open",
               qid, count, model.sq[qid].used(), model.sq[qid].head, fetched_slots(qid),
               urgent_open(qid) - (qid > 1 ? urgent_open(qid - 1) : 0));
    end
  for (int c = 1; c <= 3; c++) begin
    $display("MEASURE wrr_class%0d_grants %0d expected %0d (%0d SQEs, burst %0d)", c, grants[c],
             rounds * weight[c], sqes[c], burst);
    if (grants[c] + 1 < rounds * weight[c] || grants[c] > rounds * weight[c] + 1)
      tb_fail($sformatf("class %0d got %0d grants in %0d rounds, expected %0d within one burst", c,
                        grants[c], rounds, rounds * weight[c]));
    if (sqes[c] + burst < grants[c] * burst)
      tb_fail($sformatf("class %0d fetched %0d SQEs in %0d grants while backlogged, expected %0d",
                        c, sqes[c], grants[c], grants[c] * burst));
  end
  host.read_latency_min = 2;
  host.read_latency_max = 2;
  drain();
endtask

// URGENT BOUND
// Every I/O SQ 64 deep with Flush commands held long at the FTL, so that contexts and landing
// space run out for weighted grants. At random points k other urgent SQs are made non-empty
// and then the measured urgent SQ is rung. Its fetch read address must follow the doorbell's
// BAR0 data beat within T = 40 + k * (R + 2 * 128 + 16) cycles.
function automatic int unsigned urgent_open(input int unsigned last_sq);
  int unsigned count = 0;
  foreach (model.outstanding[index])
    if (model.outstanding[index].sqid >= 1 && model.outstanding[index].sqid <= last_sq) count++;
  return count;
endfunction

task automatic test_urgent_bound_under_load(input int unsigned others);
  int unsigned classes[$];
  int unsigned trials;
  longint unsigned worst;
  longint unsigned bound;
  int unsigned worst_ahead;
  int unsigned least_open;
  int unsigned least_fetching;
  int unsigned measured;

  trials = 16;
  void'($value$plusargs("trials=%d", trials));
  // SQ 1 is measured, SQs 2 to others + 1 are the other urgent SQs
  classes.delete();
  for (int unsigned qid = 1; qid <= 128; qid++)
    classes.push_back(qid <= others + 1 ? 0 : 1 + (qid % 3));
  bring_up_wrr(128, 64, classes, {8'd3, 8'd1, 8'd0, 8'd3});
  measured = 1;

  host.read_latency_min = 300;
  host.read_latency_max = 600;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  ftl.cpl_latency_min = 8000;
  ftl.cpl_latency_max = 12000;
  ftl.out_of_order = 1'b1;
  reap_pct = 3;
  top_up_stop = 1'b0;
  fork
    while (!top_up_stop) begin
      for (int unsigned qid = others + 2; qid <= 128; qid++) top_up(qid, 40);
      wait_cycles(64);
    end
  join_none
  wait_cycles(20000);

  worst = 0;
  worst_ahead = 0;
  least_open = CTRL_CONTEXTS;
  least_fetching = FTAG_NUM;
  for (int unsigned trial = 0; trial < trials; trial++) begin
    unv_tb_cmd cmd;
    longint unsigned doorbell;
    longint unsigned fetch;
    int unsigned from;
    int unsigned ahead;
    int found;
    wait_cycles($urandom_range(200, 3000));
    for (int unsigned qid = 2; qid <= others + 1; qid++) top_up(qid, 16);
    from = fetch_log_cycle.size();
    for (int unsigned i = 0; i < $urandom_range(1, 8); i++) begin
      cmd = new_cmd(measured);
      cmd.sqe = unv_tb_model::sqe_io(OPC_FLUSH, cmd.cid, 1, 0, 0, 0, 0);
      model.predict_io(cmd);
      submit(cmd, 1'b0);
    end
    if (ftl_open < least_open) least_open = ftl_open;
    if (fetch_reads_out < least_fetching) least_fetching = fetch_reads_out;
    ring_sq(measured);
    doorbell = bar0.last_write_cycle;
    found = -1;
    while (found < 0 && cycle - doorbell < 100000) begin
      @(posedge clk);
      for (int i = from; i < fetch_log_cycle.size() && found < 0; i++)
        if (fetch_log_sq[i] == measured) found = i;
    end
    if (found < 0) begin
      tb_fail($sformatf("urgent SQ %0d not fetched 100000 cycles after its doorbell", measured));
      break;
    end
    fetch = fetch_log_cycle[found];
    // A fetch read within the idle doorbell-to-fetch target of 20 cycles may have been granted
    // before the arbiter saw the doorbell, so only later ones count as going ahead of it.
    ahead = 0;
    for (int i = from; i < found; i++)
      if (fetch_log_sq[i] >= 2 && fetch_log_sq[i] <= others + 1 &&
          fetch_log_cycle[i] > doorbell + 20) begin
        ahead++;
        if (trace_load)
          $display("[%0d] trial %0d: SQ %0d fetched %0d cycles after the doorbell", fetch_log_cycle[i],
                   trial, fetch_log_sq[i], fetch_log_cycle[i] - doorbell);
      end
    if (fetch - doorbell > worst) worst = fetch - doorbell;
    if (ahead > worst_ahead) worst_ahead = ahead;
    bound = 40 + others * (worst_read + 2 * 128 + 16);
    if (fetch - doorbell > bound)
      tb_fail($sformatf("urgent fetch %0d cycles after its doorbell, bound %0d (k %0d, R %0d)",
                        fetch - doorbell, bound, others, worst_read));
    if (ahead > others)
      tb_fail($sformatf("%0d fetches of other urgent SQs went ahead of the urgent SQ, expected at most %0d",
                        ahead, others));
    // the urgent commands complete before the next trial, which keeps them under NUM_CTX / 16
    while (urgent_open(others + 1) != 0 && cycle - doorbell < 100000) wait_cycles(64);
    if (urgent_open(others + 1) != 0) tb_fail("urgent commands still open 100000 cycles after the doorbell");
  end
  bound = 40 + others * (worst_read + 2 * 128 + 16);
  $display("MEASURE urgent_fetch_k%0d worst %0d bound %0d (R %0d), at most %0d other urgent fetches ahead",
           others, worst, bound, worst_read, worst_ahead);
  $display("at every doorbell at least %0d commands were open at the FTL and %0d SQE reads out",
           least_open, least_fetching);
  if (least_open < CTRL_CONTEXTS / 2)
    tb_fail($sformatf("only %0d commands open at the FTL at a doorbell, no context pressure", least_open));
  top_up_stop = 1'b1;
  wait fork;
  reap_pct = 100;
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 10;
  drain(2000000);
endtask

// FTL COMPLETIONS
// Tag and cycle of every completion the controller takes
int unsigned ftl_cpl_log_tag[$];
longint unsigned ftl_cpl_log_cycle[$];

always @(posedge clk)
  if (rst_n && ftl_cpl_valid && ftl_cpl_ready) begin
    ftl_cpl_log_tag.push_back(ftl_cpl_tag);
    ftl_cpl_log_cycle.push_back(cycle);
  end

// Cycle of the first FTL completion of tag after a cycle, or all ones
function automatic longint unsigned ftl_completion_after(input int unsigned tag,
                                                         input longint unsigned after);
  foreach (ftl_cpl_log_tag[i])
    if (ftl_cpl_log_tag[i] == tag && ftl_cpl_log_cycle[i] > after) return ftl_cpl_log_cycle[i];
  return 64'hFFFF_FFFF_FFFF_FFFF;
endfunction

// Index of the FTL command of an SLBA and opcode issued after a cycle, or -1
function automatic int ftl_command_after(input bit [63:0] slba, input unv_ftl_op_e opcode,
                                         input longint unsigned after);
  for (int i = 0; i < ftl_log_tag.size(); i++)
    if (ftl_log_slba[i] == slba && ftl_log_opc[i] == opcode && ftl_log_cycle[i] > after) return i;
  return -1;
endfunction

// FUSED COMMANDS
// The SQE of one half, with its host buffer. A Compare buffer holds the media the model
// expects now, with one byte flipped when it must not match.
task automatic fused_half(output unv_tb_cmd cmd, input int unsigned sqid, input bit [7:0] opcode,
                          input bit [1:0] fuse, input int unsigned nsid, input bit [63:0] slba,
                          input int unsigned blocks, input bit differ = 1'b0);
  bit [63:0] prp1;
  bit [63:0] prp2;
  int unsigned index;
  int unsigned size;
  cmd = new_cmd(sqid);
  size = model.ns[nsid].block_bytes();
  model.build_prp(cmd, blocks * size, 4 * $urandom_range(0, 1023), 0, prp1, prp2);
  index = 0;
  foreach (cmd.ranges[i])
    for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
      model.host.write8(cmd.ranges[i].addr + offset,
                        opcode == OPC_COMPARE ?
                            model.expected_media.read8(nsid, slba + index / size, index % size) :
                            8'($urandom));
      index++;
    end
  if (differ) model.host.write8(cmd.ranges[0].addr + 5, ~model.host.read8(cmd.ranges[0].addr + 5));
  cmd.sqe = unv_tb_model::sqe_io(opcode, cmd.cid, nsid, prp1, prp2, slba, 16'(blocks - 1));
  cmd.sqe[9:8] = fuse;
  cmd.nsid = nsid;
  cmd.slba = slba;
  cmd.blocks = blocks;
  cmd.to_host = 1'b0;
  cmd.status = '0;
  cmd.dw0 = '0;
  cmd.dw1 = '0;
endtask

// The media effect of a write that has completed with success
function automatic void write_landed(input unv_tb_cmd cmd);
  int unsigned index = 0;
  int unsigned size;
  size = model.ns[cmd.nsid].block_bytes();
  foreach (cmd.ranges[i])
    for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
      model.expected_media.write8(cmd.nsid, cmd.slba + index / size, index % size,
                                  model.host.read8(cmd.ranges[i].addr + offset));
      index++;
    end
endfunction

// Two pairs on two SQs whose ranges overlap: exactly one Compare matches
task automatic test_fused_two_pairs();
  unv_tb_cmd cmd;
  unv_tb_cmd compare[2];
  unv_tb_cmd write[2];
  bring_up(2, 16);
  ftl.cpl_latency_min = 50;
  ftl.cpl_latency_max = 800;
  ftl.out_of_order = 1'b1;
  for (int unsigned round = 0; round < 8; round++) begin
    bit [63:0] base;
    int winner;
    longint unsigned start;
    base = 64'd1000 + 64'd64 * round;
    io(cmd, OPC_WRITE, 1, 1, base, 16);
    wait_done(cmd);
    start = cycle;
    for (int unsigned pair = 0; pair < 2; pair++) begin
      fused_half(compare[pair], 1 + pair, OPC_COMPARE, 2'b01, 1, base + 4 * pair, 8);
      fused_half(write[pair], 1 + pair, OPC_WRITE, 2'b10, 1, base + 4 * pair, 8);
      compare[pair].status_mask = '0;
      write[pair].status_mask = '0;
      submit(compare[pair], 1'b0);
      submit(write[pair], 1'b0);
    end
    fork
      ring_sq(1);
      ring_sq(2);
    join
    for (int unsigned pair = 0; pair < 2; pair++) begin
      wait_done(compare[pair]);
      wait_done(write[pair]);
    end

    // the CQEs' statuses are kept in the host image of each CQ
    winner = -1;
    for (int unsigned pair = 0; pair < 2; pair++) begin
      bit [14:0] compare_status;
      bit [14:0] write_status;
      compare_status = cqe_status(compare[pair]);
      write_status = cqe_status(write[pair]);
      if (compare_status == 0 && write_status == 0) begin
        if (winner >= 0) tb_fail($sformatf("round %0d: both overlapping fused Compares matched", round));
        winner = pair;
      end else if (compare_status != status_of(SCT_MEDIA, SC_COMPARE_FAIL) ||
                   write_status != status_of(SCT_GENERIC, SC_FUSED_FAILED))
        tb_fail($sformatf("round %0d pair %0d: Compare %s and Write %s, expected 2/85h and 0/09h for the pair that lost",
                          round, pair, status_text(compare_status), status_text(write_status)));
    end
    if (winner < 0) begin
      tb_fail($sformatf("round %0d: neither overlapping fused Compare matched", round));
      continue;
    end
    write_landed(write[winner]);

    // the losing Compare is issued only after the winning Write has completed
    begin
      int winner_write;
      int loser_compare;
      winner_write = ftl_command_after(write[winner].slba, FTL_WRITE, start);
      loser_compare = ftl_command_after(compare[1 - winner].slba, FTL_COMPARE, start);
      if (winner_write < 0 || loser_compare < 0)
        tb_fail($sformatf("round %0d: the winning Write or the losing Compare never reached the FTL", round));
      else if (ftl_log_cycle[loser_compare] <
               ftl_completion_after(ftl_log_tag[winner_write], ftl_log_cycle[winner_write]))
        tb_fail($sformatf("round %0d: the losing Compare was issued at %0d, before the winning Write completed",
                          round, ftl_log_cycle[loser_compare]));
      if (ftl_command_after(write[1 - winner].slba, FTL_WRITE, start) >= 0)
        tb_fail($sformatf("round %0d: the Write of the pair that lost reached the FTL", round));
    end
  end
  drain();
endtask

// A completed command's CQE, read back from its CQ in host memory (the newest one of its CID)
function automatic bit [127:0] cqe_bits(input unv_tb_cmd cmd);
  unv_tb_queue queue;
  queue = model.cq[model.sq[cmd.sqid].cqid];
  for (int unsigned back = 1; back <= queue.entries; back++) begin
    bit [127:0] bits;
    int unsigned slot;
    slot = (queue.tail + queue.entries - back) % queue.entries;
    for (int i = 0; i < CQE_BYTES; i++) bits[8*i+:8] = model.host.read8(queue.base + slot * CQE_BYTES + i);
    if (bits[95:80] == cmd.sqid && bits[111:96] == cmd.cid) return bits;
  end
  tb_fail($sformatf("%s: no CQE found in its CQ", cmd.name()));
  return '1;
endfunction

function automatic bit [14:0] cqe_status(input unv_tb_cmd cmd);
  bit [127:0] bits;
  bits = cqe_bits(cmd);
  return bits[127:113];
endfunction

// A pair between plain overlapping writes of the same SQ, before and after it
task automatic test_fused_with_writes();
  unv_tb_cmd earlier;
  unv_tb_cmd later;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  bring_up(2, 16);
  ftl.cpl_latency_min = 500;
  ftl.cpl_latency_max = 1500;
  ftl.out_of_order = 1'b1;
  for (int unsigned round = 0; round < 4; round++) begin
    bit [63:0] base;
    longint unsigned start;
    int index;
    base = 64'd3000 + 64'd64 * round;
    start = cycle;
    // the write earlier goes on the other SQ in odd rounds, and reaches the FTL first
    io(earlier, OPC_WRITE, 1 + round % 2, 1, base + 2, 8);
    if (round % 2 != 0) begin
      while (ftl_command_after(base + 2, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
    end
    fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, base, 8);
    fused_half(write, 1, OPC_WRITE, 2'b10, 1, base, 8);
    submit(compare, 1'b0);
    submit(write, 1'b0);
    write_landed(write);
    io(later, OPC_WRITE, 1, 1, base + 4, 8);
    drain();

    index = ftl_command_after(base, FTL_COMPARE, start);
    if (index < 0) tb_fail($sformatf("round %0d: the fused Compare never reached the FTL", round));
    else begin
      int earlier_index;
      int write_index;
      int later_index;
      earlier_index = ftl_command_after(base + 2, FTL_WRITE, start);
      write_index = ftl_command_after(base, FTL_WRITE, start);
      later_index = ftl_command_after(base + 4, FTL_WRITE, start);
      if (ftl_log_cycle[index] < ftl_completion_after(ftl_log_tag[earlier_index], ftl_log_cycle[earlier_index]))
        tb_fail($sformatf("round %0d: the fused Compare was issued earlier the earlier overlapping write completed",
                          round));
      if (ftl_log_cycle[later_index] < ftl_completion_after(ftl_log_tag[write_index], ftl_log_cycle[write_index]))
        tb_fail($sformatf("round %0d: the later overlapping write was issued earlier the fused Write completed",
                          round));
    end
  end
endtask

// A Compare that does not match, a missing or lone half, FUSE 11b and halves that differ
task automatic test_fused_errors();
  unv_tb_cmd cmd;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  longint unsigned start;
  bring_up(1, 16);
  io(cmd, OPC_WRITE, 1, 1, 64'd5000, 32);
  wait_done(cmd);

  // failed Compare: the Write is not issued
  start = cycle;
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd5000, 8, 1'b1);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd5000, 8);
  compare.status = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
  write.status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  submit(compare, 1'b0);
  submit(write);
  wait_done(write);
  if (ftl_command_after(64'd5000, FTL_WRITE, start) >= 0)
    tb_fail("the Write of a pair whose Compare failed reached the FTL");

  // first half followed by a plain write: the plain write runs on its own
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd5008, 8);
  compare.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  submit(compare, 1'b0);
  io(cmd, OPC_WRITE, 1, 1, 64'd5008, 8);
  wait_done(cmd);

  // second half with no first half
  start = cycle;
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd5016, 8);
  write.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  submit(write);
  wait_done(write);
  if (ftl_command_after(64'd5016, FTL_WRITE, start) >= 0)
    tb_fail("a lone second half reached the FTL");

  // FUSE 11b
  fused_half(cmd, 1, OPC_WRITE, 2'b11, 1, 64'd5016, 8);
  cmd.status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  submit(cmd);
  wait_done(cmd);

  // halves with different SLBAs
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd5016, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd5024, 8);
  compare.status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  write.status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  submit(compare, 1'b0);
  submit(write);
  wait_done(write);

  // a good pair afterwards
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd5000, 16);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd5000, 16);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  drain();
endtask

// More pairs than lock entries, with slow write completions: a Compare is issued only while
// fewer than four other pairs still hold their entry
task automatic fused_slow_completions();
  unv_tb_cmd compare[$];
  unv_tb_cmd write[$];
  longint unsigned start;
  ftl.cpl_latency_min = 2000;
  ftl.cpl_latency_max = 4000;
  ftl.out_of_order = 1'b1;
  start = cycle;
  for (int unsigned pair = 0; pair < 8; pair++) begin
    unv_tb_cmd first;
    unv_tb_cmd second;
    fused_half(first, 1 + pair % 4, OPC_COMPARE, 2'b01, 1, 64'd8000 + 64'd32 * pair, 8);
    fused_half(second, 1 + pair % 4, OPC_WRITE, 2'b10, 1, 64'd8000 + 64'd32 * pair, 8);
    submit(first, 1'b0);
    submit(second, 1'b0);
    write_landed(second);
    compare.push_back(first);
    write.push_back(second);
  end
  for (int unsigned qid = 1; qid <= 4; qid++) ring_sq(qid);
  drain();

  foreach (compare[pair]) begin
    int index;
    int unsigned holding;
    index = ftl_command_after(compare[pair].slba, FTL_COMPARE, start);
    if (index < 0) begin
      tb_fail($sformatf("pair %0d: its Compare never reached the FTL", pair));
      continue;
    end
    holding = 0;
    foreach (write[other]) begin
      int first_index;
      int write_index;
      if (other == pair) continue;
      first_index = ftl_command_after(compare[other].slba, FTL_COMPARE, start);
      write_index = ftl_command_after(write[other].slba, FTL_WRITE, start);
      if (first_index >= 0 && ftl_log_cycle[first_index] < ftl_log_cycle[index] &&
          (write_index < 0 || ftl_completion_after(ftl_log_tag[write_index],
                                                   ftl_log_cycle[write_index]) > ftl_log_cycle[index]))
        holding++;
    end
    if (holding >= 4)
      tb_fail($sformatf("pair %0d: Compare issued while %0d other pairs held lock entries", pair, holding));
  end
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 1;
  ftl.out_of_order = 1'b0;
endtask

// Cycle at which the FTL took a command, or all ones
function automatic longint unsigned ftl_issue_cycle(input bit [63:0] slba, input unv_ftl_op_e opcode,
                                                    input longint unsigned after);
  int index;
  index = ftl_command_after(slba, opcode, after);
  return index < 0 ? 64'hFFFF_FFFF_FFFF_FFFF : ftl_log_cycle[index];
endfunction

localparam int unsigned LOCK_ENTRIES = 4;
localparam int unsigned LOCK_HOLD_CYCLES = 3000;
localparam int unsigned LOCK_SLACK = 64;  // issue pipeline after the last thing a Compare waits for
localparam int unsigned LOCK_BUCKETS = 16;
localparam int unsigned LOCK_REGION_BLOCKS = 32;

// Lock buckets of a range: region LBA / 32 is in bucket region mod 16
function automatic bit [LOCK_BUCKETS-1:0] lock_buckets(input bit [63:0] slba, input int unsigned nlb);
  bit [LOCK_BUCKETS-1:0] buckets = '0;
  for (bit [63:0] region = slba / LOCK_REGION_BLOCKS;
       region <= (slba + nlb) / LOCK_REGION_BLOCKS && region < slba / LOCK_REGION_BLOCKS + LOCK_BUCKETS;
       region++)
    buckets[region % LOCK_BUCKETS] = 1'b1;
  return buckets;
endfunction

// Four pairs on their own ranges and SQs, then on SQ 5 a clear write, a fifth pair, a write
// over pair 0's range and another clear write. The FTL holds every Write completion at first,
// and the test counts the pairs whose Compare reached the FTL while the fifth waits. A full
// table needs four. Then the FTL lets go, and the order and the wait of every Compare and
// plain write are checked against the issue rules. A Compare waits for the Writes issued
// before it in its lock buckets, which here are the ones that overlap it. fused_lock_order runs the same case
// without failing on the count, so that the order checks are not hidden behind its failure.
task automatic fused_table_full(input bit need_full);
  bit [63:0] base;
  unv_tb_cmd compare[LOCK_ENTRIES + 1];
  unv_tb_cmd write[LOCK_ENTRIES + 1];
  unv_tb_cmd clear_before;
  unv_tb_cmd overlapping;
  unv_tb_cmd clear_after;
  longint unsigned start;
  longint unsigned previous_write;
  longint unsigned overlapping_issue;
  int unsigned most_issued;
  base = 64'd12000;
  start = cycle;
  ftl.hold_writes = 1'b1;

  for (int unsigned pair = 0; pair < LOCK_ENTRIES; pair++) begin
    fused_half(compare[pair], 1 + pair, OPC_COMPARE, 2'b01, 1, base + 64'd32 * pair, 8);
    fused_half(write[pair], 1 + pair, OPC_WRITE, 2'b10, 1, base + 64'd32 * pair, 8);
    submit(compare[pair], 1'b0);
    submit(write[pair]);
    write_landed(write[pair]);
  end
  wait_cycles(1000);

  io(clear_before, OPC_WRITE, 5, 1, base + 64'd200, 8, 0, 0, 1'b0);
  fused_half(compare[LOCK_ENTRIES], 5, OPC_COMPARE, 2'b01, 1, base + 64'd160, 8);
  fused_half(write[LOCK_ENTRIES], 5, OPC_WRITE, 2'b10, 1, base + 64'd160, 8);
  submit(compare[LOCK_ENTRIES], 1'b0);
  submit(write[LOCK_ENTRIES], 1'b0);
  write_landed(write[LOCK_ENTRIES]);
  io(overlapping, OPC_WRITE, 5, 1, base + 64'd4, 8, 0, 0, 1'b0);
  io(clear_after, OPC_WRITE, 5, 1, base + 64'd240, 8, 0, 0, 1'b0);
  ring_sq(5);
  wait_cycles(300);

  // pairs whose Compare reached the FTL while the fifth waits
  most_issued = 0;
  repeat (LOCK_HOLD_CYCLES) begin
    int unsigned issued;
    @(posedge clk);
    if (ftl_command_after(compare[LOCK_ENTRIES].slba, FTL_COMPARE, start) >= 0) break;
    issued = 0;
    for (int unsigned pair = 0; pair < LOCK_ENTRIES; pair++)
      if (ftl_command_after(compare[pair].slba, FTL_COMPARE, start) >= 0 && !write[pair].done)
        issued++;
    if (issued > most_issued) most_issued = issued;
  end
  $display("MEASURE fused_lock_full pairs with their Compare at the FTL while the fifth waited: %0d of %0d",
           most_issued, LOCK_ENTRIES);
  if (need_full && most_issued < LOCK_ENTRIES)
    tb_fail($sformatf("lock table never full: at most %0d of %0d pairs had their Compare at the FTL while the fifth pair waited",
                      most_issued, LOCK_ENTRIES));
  if (ftl_command_after(overlapping.slba, FTL_WRITE, start) >= 0)
    tb_fail("a write over a held range was issued while the pair's Write was still at the FTL");

  ftl.hold_writes = 1'b0;
  for (int unsigned pair = 0; pair <= LOCK_ENTRIES; pair++) begin
    wait_done(compare[pair]);
    wait_done(write[pair]);
  end
  wait_done(clear_before);
  wait_done(overlapping);
  wait_done(clear_after);

  // every Compare waits for the Writes issued before it in its buckets, and the fifth for a
  // free entry, and no longer
  previous_write = 0;
  for (int unsigned pair = 0; pair <= LOCK_ENTRIES; pair++) begin
    int index;
    longint unsigned issue;
    longint unsigned waited_for;
    index = ftl_command_after(compare[pair].slba, FTL_COMPARE, start);
    if (index < 0) begin
      tb_fail($sformatf("pair %0d: its Compare never reached the FTL", pair));
      continue;
    end
    issue = ftl_log_cycle[index];
    waited_for = 0;
    // the fifth pair also waits for an entry, freed after the first of the four Writes completes
    if (pair == LOCK_ENTRIES) begin
      longint unsigned first_free;
      first_free = 64'hFFFF_FFFF_FFFF_FFFF;
      for (int unsigned held = 0; held < LOCK_ENTRIES; held++) begin
        int write_index;
        longint unsigned done_at;
        write_index = ftl_command_after(write[held].slba, FTL_WRITE, start);
        if (write_index < 0) continue;
        done_at = ftl_completion_after(ftl_log_tag[write_index], ftl_log_cycle[write_index]);
        if (done_at < first_free) first_free = done_at;
      end
      if (first_free > waited_for) waited_for = first_free;
    end
    for (int i = 0; i < index; i++)
      if (ftl_log_cycle[i] > start && ftl_log_opc[i] == FTL_WRITE
          && (lock_buckets(ftl_log_slba[i], ftl_log_nlb[i])
              & lock_buckets(ftl_log_slba[index], ftl_log_nlb[index])) != '0) begin
        longint unsigned done_at;
        done_at = ftl_completion_after(ftl_log_tag[i], ftl_log_cycle[i]);
        if (done_at > issue)
          tb_fail($sformatf("pair %0d: Compare issued at %0d before the write of LBA %0d issued at %0d completed",
                            pair, issue, ftl_log_slba[i], ftl_log_cycle[i]));
        else if (done_at > waited_for) waited_for = done_at;
      end
    if (waited_for != 0)
      $display("MEASURE fused_lock_full pair %0d Compare issued %0d cycles after the last thing it waited for",
               pair, issue - waited_for);
    if (waited_for != 0 && issue > waited_for + LOCK_SLACK)
      tb_fail($sformatf("pair %0d: Compare issued %0d cycles after the last thing it waited for",
                        pair, issue - waited_for));
    previous_write = ftl_issue_cycle(write[pair].slba, FTL_WRITE, start);
    if (previous_write < ftl_completion_after(ftl_log_tag[index], issue))
      tb_fail($sformatf("pair %0d: Write issued before its Compare completed", pair));
  end

  // the fifth pair and the overlapping write park, the write over a free range goes on past
  // both, and the overlapping one waits for pair 0's Write
  overlapping_issue = ftl_issue_cycle(overlapping.slba, FTL_WRITE, start);
  if (ftl_issue_cycle(clear_after.slba, FTL_WRITE, start)
      > ftl_issue_cycle(compare[LOCK_ENTRIES].slba, FTL_COMPARE, start))
    tb_fail("the write on a free range waited behind the parked fifth pair");
  if (overlapping_issue < ftl_completion_after(ftl_log_tag[ftl_command_after(write[0].slba, FTL_WRITE, start)],
                                               ftl_issue_cycle(write[0].slba, FTL_WRITE, start)))
    tb_fail("the write over pair 0's range was issued before that pair's Write completed");
  if (ftl_issue_cycle(clear_after.slba, FTL_WRITE, start) > overlapping_issue)
    tb_fail("the write on a free range waited behind the parked overlapping write");
  drain();
endtask

task automatic test_fused_lock_full(input bit need_full);
  bring_up(6, 64);
  fused_slow_completions();
  fused_table_full(need_full);
endtask

// CC.EN cleared while pairs wait and hold entries; afterwards the lock table is empty
task automatic test_fused_reset();
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd cmd;
  bit [31:0] csts;
  longint unsigned start;
  bring_up(2, 16);
  ftl.cpl_latency_min = 30000;
  ftl.cpl_latency_max = 30000;
  start = cycle;
  for (int unsigned pair = 0; pair < 6; pair++) begin
    fused_half(compare, 1 + pair % 2, OPC_COMPARE, 2'b01, 1, 64'd9000 + 64'd16 * (pair / 2), 8);
    fused_half(write, 1 + pair % 2, OPC_WRITE, 2'b10, 1, 64'd9000 + 64'd16 * (pair / 2), 8);
    submit(compare, 1'b0);
    submit(write);
  end
  while (ftl_command_after(64'd9000, FTL_COMPARE, start) < 0 && cycle - start < 20000) @(posedge clk);
  wait_cycles(2000);
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 100000);
  host_forgets();
  enable_controller();
  setup_msix(3);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  // the same ranges run at once, so no entry survived the reset
  for (int unsigned range = 0; range < 3; range++) begin
    forget_range(1, 64'd9000 + 64'd16 * range, 8);
    io(cmd, OPC_WRITE, 1, 1, 64'd9000 + 64'd16 * range, 8);
    wait_done(cmd);
    fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd9000 + 64'd16 * range, 8);
    fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd9000 + 64'd16 * range, 8);
    submit(compare, 1'b0);
    submit(write);
    write_landed(write);
    wait_done(write, 20000);
  end
  drain();
endtask

function automatic void forget_range(input int unsigned nsid, input bit [63:0] slba,
                                     input int unsigned blocks);
  int unsigned size;
  size = model.ns[nsid].block_bytes();
  for (int unsigned block = 0; block < blocks; block++)
    for (int unsigned offset = 0; offset < size; offset++)
      model.expected_media.bytes.delete(unv_tb_media::key(nsid, slba + block, offset));
endfunction

// ABORT
task automatic abort_command(output unv_tb_cmd cmd, input int unsigned sqid, input bit [15:0] cid,
                             input bit [31:0] expected_dw0,
                             input bit [14:0] expected_status = '0);
  cmd = new_cmd(0);
  cmd.sqe = unv_tb_model::sqe_admin(ADM_ABORT, cmd.cid, 0, 0, 0, {cid, 16'(sqid)}, 0);
  cmd.dw0 = expected_dw0;
  cmd.check_dw0 = 1'b1;
  cmd.status = expected_status;
  submit(cmd);
endtask

// Abort of a command still in the SQ, one waiting for FTL issue, one already issued, and a
// completed one whose CID is then reused
task automatic test_abort_cases();
  unv_tb_cmd cmd;
  unv_tb_cmd target;
  unv_tb_cmd blocker;
  unv_tb_cmd abort;
  longint unsigned start;
  bit [15:0] cid;
  bring_up(2, 16);

  // still in the SQ: its CQ is full, so it is not fetched until the host reaps
  reap_hold[2] = 1'b1;
  for (int i = 0; i < 15; i++) io(cmd, OPC_READ, 2, 1, 64'd100 + i, 1);
  wait_cycles(3000);
  io(target, OPC_WRITE, 2, 1, 64'd200, 8);
  target.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  forget_media(target);
  wait_cycles(200);
  if (fetched_slots(2) == 16) tb_fail("the target was fetched although its CQ was full");
  abort_command(abort, 2, target.cid, 32'd0);
  wait_cycles(2000);
  if (abort.done) tb_fail("the Abort completed while its command was still unfetched");
  reap_hold[2] = 1'b0;
  wait_done(abort);
  wait_done(target);

  // delivered and waiting for FTL issue, behind a command the FTL does not take
  ftl.cmd_ready_pct = 0;
  io(blocker, OPC_WRITE, 1, 1, 64'd300, 8);
  io(target, OPC_WRITE, 1, 1, 64'd310, 8);
  target.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  forget_media(target);
  wait_cycles(2000);
  abort_command(abort, 1, target.cid, 32'd0);
  wait_cycles(500);
  ftl.cmd_ready_pct = 100;
  wait_done(abort);
  wait_done(target);
  wait_done(blocker);

  // already issued to the FTL: it runs, and the Abort reports 1
  ftl.cpl_latency_min = 5000;
  ftl.cpl_latency_max = 5000;
  start = cycle;
  io(target, OPC_WRITE, 1, 1, 64'd400, 8);
  while (ftl_command_after(64'd400, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  abort_command(abort, 1, target.cid, 32'd1);
  wait_done(target);
  wait_done(abort);
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 1;

  // completed, then its CID reused by a command the host submits right after the Abort: the
  // new command is aborted only if it was published before the slot was armed, and the Abort
  // reports what happened
  io(target, OPC_WRITE, 1, 1, 64'd500, 8);
  wait_done(target);
  cid = target.cid;
  abort_command(abort, 1, cid, 32'd0);
  abort.check_dw0 = 1'b0;
  cmd = new_cmd(1);
  cmd.cid = cid;
  begin
    bit [63:0] prp1;
    bit [63:0] prp2;
    model.build_prp(cmd, 4096, 0, 0, prp1, prp2);
    foreach (cmd.ranges[i])
      for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++)
        model.host.write8(cmd.ranges[i].addr + offset, 8'($urandom));
    cmd.sqe = unv_tb_model::sqe_io(OPC_WRITE, cid, 1, prp1, prp2, 64'd500, 16'd7);
  end
  model.predict_io(cmd);
  cmd.status_mask = '0;
  submit(cmd);
  wait_done(abort);
  wait_done(cmd);
  begin
    bit [127:0] abort_cqe;
    bit [127:0] reused_cqe;
    abort_cqe = cqe_bits(abort);
    reused_cqe = cqe_bits(cmd);
    if (reused_cqe[127:113] == status_of(SCT_GENERIC, SC_ABORT_REQUESTED)) begin
      forget_media(cmd);
      if (abort_cqe[31:0] != 32'd0)
        tb_fail($sformatf("the reused CID was aborted and the Abort DW0 is %h, expected 0", abort_cqe[31:0]));
    end else if (reused_cqe[127:113] != 0 || abort_cqe[31:0] != 32'd1)
      tb_fail($sformatf("reused CID: status %s and Abort DW0 %h, expected success and 1 or 0/07h and 0",
                        status_text(reused_cqe[127:113]), abort_cqe[31:0]));
  end
  // with the Abort done first, the reused CID is never matched
  abort_command(abort, 1, cid, 32'd1);
  wait_done(abort);
  io(cmd, OPC_WRITE, 1, 1, 64'd520, 8);

  // admin SQ and a missing SQ
  abort_command(abort, 0, 16'h0001, 32'd1);
  abort_command(abort, 9, 16'h0001, 32'd1);
  io(cmd, OPC_READ, 1, 1, 64'd400, 8);
  drain();
endtask

// Four Aborts wait on an SQ whose CQ is full, and a fifth gets Abort Command Limit Exceeded
task automatic test_abort_slots();
  unv_tb_cmd cmd;
  unv_tb_cmd targets[$];
  unv_tb_cmd aborts[$];
  unv_tb_cmd extra;
  bring_up(2, 16);
  reap_hold[2] = 1'b1;
  for (int i = 0; i < 15; i++) io(cmd, OPC_READ, 2, 1, 64'd100 + i, 1);
  wait_cycles(3000);
  for (int i = 0; i < 6; i++) begin
    io(cmd, OPC_WRITE, 2, 1, 64'd600 + 8 * i, 8);
    targets.push_back(cmd);
  end
  for (int i = 0; i < 4; i++) begin
    abort_command(cmd, 2, targets[i].cid, 32'd0);
    targets[i].status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
    forget_media(targets[i]);
    aborts.push_back(cmd);
  end
  wait_cycles(1000);
  abort_command(extra, 2, targets[4].cid, 32'd0, status_of(SCT_CMD_SPECIFIC, 8'h03));
  extra.check_dw0 = 1'b0;
  wait_done(extra, 5000);
  foreach (aborts[i]) if (aborts[i].done) tb_fail($sformatf("Abort %0d completed before its command was fetched", i));
  reap_hold[2] = 1'b0;
  drain();
endtask

// ERROR LOG
// Errors the hardware completes are recorded in order of completion, and firmware builds the
// Error Information log page from them
task automatic test_error_log();
  unv_tb_cmd cmd;
  unv_tb_cmd errors[$];
  unv_tb_cmd page;
  bit [15:0] locations[$];
  bit [31:0] value;
  bit [31:0] total_before;
  bring_up(1, 32);
  fw.feature_registers = 1'b1;
  fw.read(TB_FW_ERRLOG_TOTAL, total_before);

  // one error of each kind, waiting for each so the log order is known
  io(cmd, OPC_READ, 1, 7, 64'd0, 1);
  cmd.status = status_of(SCT_GENERIC, SC_INVALID_NS);
  errors.push_back(cmd);
  locations.push_back(16'h0004);
  wait_done(cmd);
  io(cmd, OPC_WRITE, 1, 2, 64'h2000 - 2, 4);
  errors.push_back(cmd);
  locations.push_back(16'h0028);
  wait_done(cmd);
  io(cmd, OPC_READ, 1, 1, 64'd100, 512);
  errors.push_back(cmd);
  locations.push_back(16'h0030);
  wait_done(cmd);
  io(cmd, OPC_READ, 1, 1, 64'd100, 1, 3);
  errors.push_back(cmd);
  locations.push_back(16'hFFFF);
  wait_done(cmd);

  fw.read(TB_FW_ERRLOG_TOTAL, value);
  if (value != total_before + errors.size())
    tb_fail($sformatf("ERRLOG_TOTAL reads %0d, expected %0d", value, total_before + errors.size()));
  fw.read(TB_FW_ERRLOG_STATUS, value);
  if (value[4:0] != errors.size())
    tb_fail($sformatf("ERRLOG_STATUS reads %h, expected %0d entries", value, errors.size()));

  // Get Log Page, Error Information, four entries (64 dwords)
  page = new_cmd(0);
  begin
    bit [63:0] prp1;
    bit [63:0] prp2;
    model.build_prp(page, 256, 0, 0, prp1, prp2);
    page.sqe = unv_tb_model::sqe_admin(ADM_GET_LOG, page.cid, 0, prp1, prp2, {16'd63, 16'h0001}, 0);
  end
  page.to_host = 1'b1;
  for (int unsigned index = 0; index < 4; index++) begin
    unv_tb_cmd error;
    bit [511:0] entry;
    error = errors[errors.size() - 1 - index];
    entry = '0;
    entry[63:0] = total_before + errors.size() - index;
    entry[79:64] = error.sqid;
    entry[95:80] = error.cid;
    entry[111:97] = error.status;
    entry[127:112] = locations[errors.size() - 1 - index];
    entry[191:128] = error.slba;
    entry[223:192] = error.nsid;
    for (int i = 0; i < 64; i++) page.data.push_back(entry[8*i+:8]);
  end
  model.poison(page);
  submit(page);
  wait_done(page);
  fw.read(TB_FW_ERRLOG_STATUS, value);
  if (value[4:0] != 0) tb_fail($sformatf("ERRLOG_STATUS reads %h after firmware took every entry", value));

  // 17 more errors overflow the 16 entries
  for (int i = 0; i < 17; i++) begin
    io(cmd, OPC_READ, 1, 9, 64'd0, 1);
    wait_done(cmd);
  end
  fw.read(TB_FW_ERRLOG_STATUS, value);
  if (value[4:0] != 16 || !value[31])
    tb_fail($sformatf("ERRLOG_STATUS reads %h after 17 errors, expected 16 entries and overflow", value));
  fw.read(TB_FW_ERRLOG_TOTAL, value);
  if (value != total_before + errors.size() + 17)
    tb_fail($sformatf("ERRLOG_TOTAL reads %0d, expected %0d", value, total_before + errors.size() + 17));
  drain();
endtask

// ASYNCHRONOUS EVENTS
// Each hardware source sets its AEN_PENDING bit, and an AER held by firmware completes with
// AEN_DW0
task automatic expect_aen(input string source, input int unsigned bit_index, input bit [7:0] info);
  bit [31:0] pending;
  bit [31:0] dw0;
  longint unsigned start;
  start = cycle;
  do begin
    fw.read(TB_FW_AEN_PENDING, pending);
  end while (!pending[bit_index] && cycle - start < 5000);
  if (!pending[bit_index]) begin
    tb_fail($sformatf("%s: AEN_PENDING reads %h, bit %0d never set", source, pending, bit_index));
    return;
  end
  fw.read(TB_FW_AEN_DW0, dw0);
  if (dw0 != {8'h00, 8'h01, info, 8'h00})
    tb_fail($sformatf("%s: AEN_DW0 reads %h, expected %h", source, dw0, {8'h00, 8'h01, info, 8'h00}));
  // the bit holds until firmware clears it, and then the source raises it again
  fw.write(TB_FW_AEN_PENDING, 32'd1 << bit_index);
  fw.read(TB_FW_AEN_PENDING, pending);
  if (pending[bit_index]) tb_fail($sformatf("%s: AEN_PENDING bit %0d did not clear", source, bit_index));
endtask

task automatic test_aen_sources();
  unv_tb_cmd aer;
  unv_tb_cmd cmd;
  bit [31:0] csts;
  bring_up(1, 16);
  fw.service_on = 1'b0;

  // invalid doorbell register
  bar0.write32(32'h1000 + 2 * 77 * 4, 32'd1);
  expect_aen("missing queue doorbell", 0, 8'h00);
  // invalid doorbell values, SQ tail and CQ head
  bar0.write32(32'h1000 + 2 * 1 * 4, 32'd40);
  expect_aen("SQ tail beyond the SQ", 1, 8'h01);
  bar0.write32(32'h1000 + (2 * 1 + 1) * 4, 32'd9);
  expect_aen("CQ head beyond the tail", 1, 8'h01);

  // an AER held by firmware completes with the event the hardware raises
  fw.write(FW_IRQ_ENABLE, (1 << FW_IRQ_MBOX) | (1 << FW_IRQ_EVENT) | (1 << TB_FW_IRQ_AEN));
  fw.feature_registers = 1'b1;
  fw.service_on = 1'b1;
  async_event_request(aer);
  wait_cycles(3000);
  if (aer.done) tb_fail("an AER completed with no event pending");
  aer.dw0 = {8'h00, 8'h01, 8'h00, 8'h00};
  bar0.write32(32'h1000 + 2 * 90 * 4, 32'd1);
  wait_done(aer);
  traffic(1, 8, 4);
  drain();

  // CSTS.CFS rising, here from firmware, is a persistent internal error
  fw.service_on = 1'b0;
  wait_cycles(300);
  fw.write(FW_CTRL, 32'd1);
  bar0.read32(BAR0_CSTS, csts);
  if (!csts[CSTS_CFS]) tb_fail($sformatf("CSTS reads %h after firmware set CFS", csts));
  expect_aen("CSTS.CFS", 2, 8'h03);
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 50000);
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_CFS]) tb_fail($sformatf("CSTS reads %h after the reset, CFS still set", csts));
  host_forgets();
  fw.service_on = 1'b1;
  fw.feature_registers = 1'b0;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  traffic(1, 8, 4);
  drain();
endtask

// FEATURES
task automatic feature_cmd(input bit set, input bit [7:0] fid, input bit [31:0] cdw11,
                           input bit [31:0] expected_dw0,
                           input bit [14:0] expected_status = '0);
  unv_tb_cmd cmd;
  cmd = new_cmd(0);
  cmd.sqe = unv_tb_model::sqe_admin(set ? ADM_SET_FEAT : ADM_GET_FEAT, cmd.cid, 0, 0, 0, fid, cdw11);
  cmd.dw0 = expected_dw0;
  cmd.check_dw0 = 1'b1;
  cmd.status = expected_status;
  submit(cmd);
  wait_done(cmd);
endtask

task automatic expect_register(input string name, input bit [15:0] addr, input bit [31:0] expected);
  bit [31:0] value;
  fw.read(addr, value);
  if (value != expected || fw.read_unknown)
    tb_fail($sformatf("%s reads %h, expected %h", name, fw.read_data, expected));
endtask

task automatic test_features();
  unv_tb_cmd cmd;
  bit error;
  expect_register("FEAT_NQ after rst_n", TB_FW_FEAT_NQ, 32'h007F_007F);
  expect_register("FEAT_AEC after rst_n", TB_FW_FEAT_AEC, 32'h0);
  bring_up(1, 16);
  fw.feature_registers = 1'b1;

  // Number of Queues: three of each, and a fourth SQ cannot be created
  feature_cmd(1'b1, 8'h07, 32'h0002_0002, 32'h0002_0002);
  expect_register("FEAT_NQ", TB_FW_FEAT_NQ, 32'h0002_0002);
  feature_cmd(1'b0, 8'h07, 0, 32'h0002_0002);
  create_io_cq(3, 16, 3);
  create_io_sq(3, 16, 3);
  fw.write(FW_QCFG_QID, 32'd4);
  fw.write(FW_QCFG_BASE_LO, 32'h0);
  fw.write(FW_QCFG_BASE_HI, 32'h2);
  fw.write(FW_QCFG_SIZE, 32'd15);
  fw.write(FW_QCFG_ATTR, 32'd3);
  fw.write(FW_QCFG_CMD, QOP_CREATE_SQ);
  fw.wait_qcfg(error);
  if (!error) tb_fail("QCFG created SQ 4 above FEAT_NQ");
  fw.write(FW_QCFG_QID, 32'd4);
  fw.write(FW_QCFG_CMD, QOP_CREATE_CQ);
  fw.wait_qcfg(error);
  if (!error) tb_fail("QCFG created CQ 4 above FEAT_NQ");

  // Arbitration, Interrupt Coalescing, Interrupt Vector Configuration, Async Event Configuration
  feature_cmd(1'b1, 8'h01, 32'h0705_0302, 32'd0);
  expect_register("FEAT_ARB", FW_FEAT_ARB, 32'h0705_0302);
  feature_cmd(1'b0, 8'h01, 0, 32'h0705_0302);
  feature_cmd(1'b1, 8'h08, 32'h0000_0A07, 32'd0);
  expect_register("FEAT_COAL", FW_FEAT_COAL, 32'h0000_0A07);
  feature_cmd(1'b0, 8'h08, 0, 32'h0000_0A07);
  feature_cmd(1'b1, 8'h09, 32'h0000_0003, 32'd0);
  expect_register("FEAT_CD word 0", FW_FEAT_CD, 32'hFFFF_FFF7);
  feature_cmd(1'b0, 8'h09, 32'h0000_0003, 32'h0000_0003);
  feature_cmd(1'b0, 8'h09, 32'h0000_0002, 32'h0001_0002);
  feature_cmd(1'b1, 8'h09, 32'h0001_0003, 32'd0);
  expect_register("FEAT_CD word 0", FW_FEAT_CD, 32'hFFFF_FFFF);
  feature_cmd(1'b1, 8'h0B, 32'h0000_0F1F, 32'd0);
  expect_register("FEAT_AEC", TB_FW_FEAT_AEC, 32'h0000_0F1F);
  feature_cmd(1'b0, 8'h0B, 0, 32'h0000_0F1F);
  traffic(3, 8, 4);
  drain();

  // CC.EN 1 to 0 keeps them, a function-level reset returns them to their reset values
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 50000);
  expect_register("FEAT_NQ after CC.EN 1 to 0", TB_FW_FEAT_NQ, 32'h0002_0002);
  expect_register("FEAT_AEC after CC.EN 1 to 0", TB_FW_FEAT_AEC, 32'h0000_0F1F);
  expect_register("FEAT_ARB after CC.EN 1 to 0", FW_FEAT_ARB, 32'h0705_0302);
  begin
    int unsigned pulses;
    pulses = flr_done_pulses;
    ep_flr_req <= 1'b1;
    while (flr_done_pulses == pulses) @(posedge clk);
    ep_flr_req <= 1'b0;
  end
  expect_register("FEAT_NQ after FLR", TB_FW_FEAT_NQ, 32'h007F_007F);
  expect_register("FEAT_AEC after FLR", TB_FW_FEAT_AEC, 32'h0);
  expect_register("FEAT_ARB after FLR", FW_FEAT_ARB, 32'h0);
  host_forgets();
  ep_msix_en <= 1'b0;
  fw.feature_registers = 1'b0;
  bring_up(1, 16);
  traffic(1, 8, 4);
  drain();
endtask

// LBA FORMATS FOR 32 NAMESPACES
task automatic test_lba_formats();
  unv_tb_cmd cmd;
  bit [31:0] formats[4];
  formats = '{32'h0009_0000, 32'h0009_0008, 32'h000C_0000, 32'h000C_0008};
  for (int unsigned index = 0; index < 4; index++)
    expect_register($sformatf("LBAF %0d", index), TB_FW_LBAF + 4 * index, formats[index]);
  setup_firmware();
  // every namespace gets a size and one of the formats without metadata or with 8 bytes
  for (int unsigned nsid = 1; nsid <= NS_MAX; nsid++) begin
    bit lba4k;
    bit ms8;
    lba4k = nsid % 2;
    ms8 = (nsid % 4) >= 2 && nsid > 8;
    model.set_ns(nsid, 64'h1000 + nsid, lba4k, ms8);
    fw.set_namespace(nsid);
  end
  // the format word reads back as written, and the fourth dword gives the LBAF index
  for (int unsigned nsid = 1; nsid <= NS_MAX; nsid++) begin
    bit [31:0] value;
    bit [1:0] index;
    index = {model.ns[nsid].lba4k, model.ns[nsid].ms8};
    fw.read(FW_NS_TABLE + 16 * (nsid - 1) + 8, value);
    if (value != model.ns[nsid].format_word())
      tb_fail($sformatf("namespace %0d: format reads %h, expected %h", nsid, value,
                        model.ns[nsid].format_word()));
    fw.read(FW_NS_TABLE + 16 * (nsid - 1) + 12, value);
    if (value != {30'd0, index})
      tb_fail($sformatf("namespace %0d: LBAF index dword reads %h, expected %0d", nsid, value, index));
  end
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 64, 1);
  create_io_sq(1, 64, 1);
  // data on each namespace without metadata, and the last block of each
  for (int unsigned nsid = 1; nsid <= NS_MAX; nsid++)
    if (!model.ns[nsid].ms8) begin
      io(cmd, OPC_WRITE, 1, nsid, 64'h1000 + nsid - 4, 4);
      wait_done(cmd);
      io(cmd, OPC_READ, 1, nsid, 64'h1000 + nsid - 4, 4);
      io(cmd, OPC_READ, 1, nsid, 64'h1000 + nsid - 1, 2);
    end
  drain();
endtask

// TEST SELECTION
function automatic bit is_ctrl_test(input string name);
  return name inside {"reset_load_cc", "reset_load_shn_normal", "reset_load_shn_abrupt",
                      "reset_load_nssr", "reset_load_flr", "reset_load_rst", "cc_disable_1000",
                      "reset_flr_in_nssr", "reset_rst_in_cc", "reset_cc_reenable",
                      "reset_flr_in_nssr_clear", "reset_rst_in_cc_clear", "wrr_class_shares",
                      "urgent_bound_0", "urgent_bound_1", "urgent_bound_3",
                      "fused_two_pairs", "fused_with_writes", "fused_errors", "fused_lock_full",
                      "fused_lock_order", "fused_reset", "abort_cases", "abort_slots", "error_log", "aen_sources",
                      "features", "lba_formats"};
endfunction

task automatic run_ctrl_test(input string name);
  case (name)
    "reset_load_cc": test_reset_load("cc");
    "reset_load_shn_normal": test_reset_load("shn_normal");
    "reset_load_shn_abrupt": test_reset_load("shn_abrupt");
    "reset_load_nssr": test_reset_load("nssr");
    "reset_load_flr": test_reset_load("flr");
    "reset_load_rst": test_reset_load("rst");
    "cc_disable_1000": test_cc_disable_1000();
    "reset_flr_in_nssr": test_reset_meet("flr_in_nssr");
    "reset_rst_in_cc": test_reset_meet("rst_in_cc");
    "reset_cc_reenable": test_reset_meet("cc_reenable");
    "reset_flr_in_nssr_clear": test_reset_meet("flr_in_nssr_clear");
    "reset_rst_in_cc_clear": test_reset_meet("rst_in_cc_clear");
    "wrr_class_shares": test_wrr_class_shares();
    "urgent_bound_0": test_urgent_bound_under_load(0);
    "urgent_bound_1": test_urgent_bound_under_load(1);
    "urgent_bound_3": test_urgent_bound_under_load(3);
    "fused_two_pairs": test_fused_two_pairs();
    "fused_with_writes": test_fused_with_writes();
    "fused_errors": test_fused_errors();
    "fused_lock_full": test_fused_lock_full(1'b1);
    "fused_lock_order": test_fused_lock_full(1'b0);
    "fused_reset": test_fused_reset();
    "abort_cases": test_abort_cases();
    "abort_slots": test_abort_slots();
    "error_log": test_error_log();
    "aen_sources": test_aen_sources();
    "features": test_features();
    "lba_formats": test_lba_formats();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
