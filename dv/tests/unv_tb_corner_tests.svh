// CORNER CASES AT THE PORTS

// READ PAUSE ORDER MONITOR
// A resume is owed for tag T once the FTL holds a pause of T whose Read has its CQE and no
// packet of T has started since that Read's FTL completion. Every message offered while a
// resume is owed must be a resume.
bit pause_watch = 1'b0;
bit pause_offering = 1'b0;
bit rd_packet_open = 1'b0;
unv_tb_cmd pause_read_at_slba[bit [63:0]];
unv_tb_cmd pause_read_of_tag[CTX_MAX];
unv_tb_cmd pause_offer_read;
unv_tb_cmd pause_owner[CTX_MAX];
bit pause_held[CTX_MAX];
bit pause_packet_since_cpl[CTX_MAX];
longint unsigned pause_taken_cycle[CTX_MAX];
int unsigned pause_offers = 0;
int unsigned pause_owed_offers = 0;
int unsigned pause_order_faults = 0;

function automatic int pause_owed_tag();
  for (int tag = 0; tag < CTX_MAX; tag++)
    if (pause_held[tag] && pause_owner[tag] != null && pause_owner[tag].done &&
        !pause_packet_since_cpl[tag])
      return tag;
  return -1;
endfunction

always @(posedge clk) begin
  if (!rst_n || !pause_watch) begin
    pause_offering = 1'b0;
    rd_packet_open = 1'b0;
  end else begin
    if (ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_READ)
      pause_read_of_tag[ftl_cmd_tag] = pause_read_at_slba.exists(ftl_cmd_slba) ?
          pause_read_at_slba[ftl_cmd_slba] : null;
    if (ftl_cpl_valid && ftl_cpl_ready) pause_packet_since_cpl[ftl_cpl_tag] = 1'b0;
    if (ftl_rd_tvalid && ftl_rd_tready) begin
      if (!rd_packet_open) pause_packet_since_cpl[ftl_rd_tid] = 1'b1;
      rd_packet_open = !ftl_rd_tlast;
    end

    if (ftl_rd_pause_valid && !pause_offering) begin
      int owed;
      pause_offers++;
      pause_offer_read = pause_read_of_tag[ftl_rd_pause_tag];
      owed = pause_owed_tag();
      if (owed >= 0) begin
        pause_owed_offers++;
        if (ftl_rd_pause_on) begin
          pause_order_faults++;
          tb_fail($sformatf(
              "pause of tag %0d offered while the resume of tag %0d is owed (pause taken in cycle %0d, its Read's CQE in cycle %0d)",
              ftl_rd_pause_tag, owed, pause_taken_cycle[owed], pause_owner[owed].cqe_cycle));
        end
      end
    end
    if (ftl_rd_pause_valid && ftl_rd_pause_ready) begin
      pause_held[ftl_rd_pause_tag] = ftl_rd_pause_on;
      if (ftl_rd_pause_on) begin
        pause_owner[ftl_rd_pause_tag] = pause_offer_read;
        pause_taken_cycle[ftl_rd_pause_tag] = cycle;
      end
    end
    pause_offering = ftl_rd_pause_valid && !ftl_rd_pause_ready;
  end
end

// RESUMES AHEAD OF PAUSES
// Two to six Reads of one to three units in flight, host write addresses taken 5 to 15 % of
// cycles, so units wait for their writes, and an FTL that takes each pause 300 to 2,500
// cycles after its offer, so a Read often completes while its pause still waits at the port
task automatic test_pause_resume_first();
  unv_tb_cmd reads[$];
  unv_tb_cmd cmd;
  bit [63:0] lba;
  int unsigned in_flight;
  int unsigned issued;
  bring_up(1, 64);
  ftl.pause_take_min = 300;
  ftl.pause_take_max = 2500;
  ftl.out_of_order = 1'b1;
  pause_watch = 1'b1;

  lba = 64'd1000;
  issued = 0;
  while (issued < 80) begin
    in_flight = $urandom_range(2, 6);
    host.aw_ready_pct = $urandom_range(5, 15);
    for (int unsigned batch = 0; batch < 8; batch++) begin
      while (reads.size() >= in_flight) begin
        @(posedge clk);
        foreach (reads[i])
          if (reads[i].done) begin
            reads.delete(i);
            break;
          end
      end
      io(cmd, OPC_READ, 1, 1, lba, 8 * $urandom_range(1, 3));
      pause_read_at_slba[lba] = cmd;
      reads.push_back(cmd);
      lba += 64;
      issued++;
    end
  end
  drain();
  // an owed resume may still wait behind a pause that the FTL takes up to 2,500 cycles late
  begin
    longint unsigned start;
    start = cycle;
    while (pause_owed_tag() >= 0 && cycle - start < 5000) @(posedge clk);
  end
  pause_watch = 1'b0;

  for (int tag = 0; tag < CTX_MAX; tag++)
    if (pause_held[tag])
      tb_fail($sformatf("tag %0d is still paused at the FTL after every Read completed", tag));
  $display("MEASURE pause_messages %0d offered, %0d pauses and %0d resumes taken, %0d offered while a resume was owed",
           pause_offers, ftl.pauses, ftl.resumes, pause_owed_offers);
  if (pause_owed_offers == 0)
    tb_fail("no message was offered while a resume was owed, so the order was never tried");
  host.aw_ready_pct = 100;
  traffic(1, 8, 4, 64'd20000);
  drain();
endtask

// HOST WRITE ERROR ADDRESS
// The first data write of a one-block Read at C15_497E_7000h answers SLVERR
task automatic test_err_addr_high();
  localparam bit [63:0] ERROR_ADDR = 64'h0000_0C15_497E_7000;
  unv_tb_cmd cmd;
  unv_tb_range range;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] address_low;
  bit [31:0] address_high;
  bring_up(1, 16);
  traffic(1, 4, 4);
  drain();
  fw.read(FW_ERR_COUNT, count_before);

  cmd = new_cmd(1);
  range = new(ERROR_ADDR, 512);
  cmd.ranges.push_back(range);
  model.poison(cmd);
  cmd.sqe = unv_tb_model::sqe_io(OPC_READ, cmd.cid, 1, ERROR_ADDR, 64'd0, 64'd300, 16'd0);
  model.predict_io(cmd);
  // 256 B payloads, so only the write at the buffer's start fails
  host.write_error_first.push_back(ERROR_ADDR);
  host.write_error_last.push_back(ERROR_ADDR + 255);
  submit(cmd);
  wait_done(cmd);
  wait_cycles(200);

  fw.read(FW_ERR_COUNT, count_after);
  fw.read(FW_ERR_ADDR_LO, address_low);
  fw.read(FW_ERR_ADDR_HI, address_high);
  $display("ERR_COUNT %h to %h, ERR_ADDR_LO %h, ERR_ADDR_HI %h", count_before, count_after,
           address_low, address_high);
  if (16'(count_after[31:16] - count_before[31:16]) != 16'd1)
    tb_fail($sformatf("ERR_COUNT counted %0d host write errors, one was answered",
                      16'(count_after[31:16] - count_before[31:16])));
  if (address_low != ERROR_ADDR[31:0])
    tb_fail($sformatf("ERR_ADDR_LO reads %h, expected %h", address_low, ERROR_ADDR[31:0]));
  if (address_high != ERROR_ADDR[63:32])
    tb_fail($sformatf("ERR_ADDR_HI reads %h, expected %h", address_high, ERROR_ADDR[63:32]));

  host.write_error_first.delete();
  host.write_error_last.delete();
  traffic(1, 8, 4, 64'd2000);
  drain();
endtask

// FIRMWARE REGISTER RESET VALUES
// Every register of the firmware table but the window, which is the firmware chunk's RAM
function automatic bit [31:0] corner_reset_value(input bit [15:0] offset);
  int unsigned chunks;
  chunks = TB_BUF_CHUNKS - 1;
  case (offset)
    FW_VERSION: return FW_VERSION_VALUE;
    FW_BUILD: return {16'(TB_CONTEXTS), 8'(MAX_QUEUES - 1), 5'd0, WRR_EN, PI_EN, SGL_EN};
    FW_BUF_QUOTA: return {16'd0, 8'(chunks - chunks / 2), 8'(chunks / 2)};
    FW_FEAT_NQ: return {16'(MAX_QUEUES - 2), 16'(MAX_QUEUES - 2)};
    FW_LBAF: return 32'h0009_0000;
    FW_LBAF + 4: return 32'h0009_0008;
    FW_LBAF + 8: return 32'h000C_0000;
    FW_LBAF + 12: return 32'h000C_0008;
    default: return 32'd0;
  endcase
endfunction

task automatic corner_check_resets(input string when);
  bit [15:0] offsets[$];
  int unsigned wrong;
  offsets = '{FW_VERSION, FW_IRQ_STATUS, FW_IRQ_ENABLE, FW_CTRL, FW_CC_MIRROR, FW_CSTS_MIRROR,
              FW_GEN, FW_MBOX_STATUS, FW_MBOX_POP, FW_MBOX_HANDLE, FW_MBOX_SQID};
  for (int word = 0; word < 16; word++) offsets.push_back(FW_MBOX_SQE + 4 * word);
  for (bit [15:0] offset = FW_CPL_HANDLE; offset <= FW_CPL_RESULT; offset += 4)
    offsets.push_back(offset);
  for (bit [15:0] offset = FW_XFER_HANDLE; offset <= FW_XFER_TOTAL; offset += 4)
    offsets.push_back(offset);
  for (bit [15:0] offset = FW_QCFG_QID; offset <= FW_QCFG_STATUS; offset += 4)
    offsets.push_back(offset);
  for (bit [15:0] offset = FW_EVT_STATUS; offset <= FW_EVT_DATA1; offset += 4)
    offsets.push_back(offset);
  offsets.push_back(FW_FEAT_ARB);
  offsets.push_back(FW_FEAT_MDTS);
  offsets.push_back(FW_FEAT_COAL);
  for (int word = 0; word < 5; word++) offsets.push_back(FW_FEAT_CD + 4 * word);
  for (bit [15:0] offset = FW_BUF_QUOTA; offset <= FW_FEAT_AEC; offset += 4)
    offsets.push_back(offset);
  for (bit [15:0] offset = FW_ERRLOG_STATUS; offset <= FW_AEN_DW0; offset += 4)
    offsets.push_back(offset);
  for (int word = 0; word < 4; word++) offsets.push_back(FW_LBAF + 4 * word);
  for (int word = 0; word < NS_MAX * 4; word++) offsets.push_back(FW_NS_TABLE + 4 * word);

  wrong = 0;
  foreach (offsets[i]) begin
    bit [31:0] value;
    fw.read(offsets[i], value);
    if (fw.read_data !== corner_reset_value(offsets[i])) begin
      wrong++;
      tb_fail($sformatf("firmware register %03hh reads %h %s, expected %h", offsets[i],
                        fw.read_data, when, corner_reset_value(offsets[i])));
    end
  end
  $display("[%0d] %0d firmware registers read %s, %0d wrong", cycle, offsets.size(), when, wrong);
endtask

task automatic test_fw_reset_all();
  corner_check_resets("right after rst_n");
  while (cycle < reset_end_cycle + TB_CONTEXTS + 100) @(posedge clk);
  corner_check_resets("after the clear that follows rst_n");
  bring_up(1, 16);
  traffic(1, 8, 4);
  drain();
endtask

// DRAINS WITH HOST DATA LANDING
// NSSR and CC.EN drains taken with host reads and writes out and the FTL read stream busy, so
// read data still lands after the last host response. The gap from the last host response
// to the abort request is printed for each drain.
longint unsigned last_host_response = 0;

always @(posedge clk)
  if (rst_n && ((host_rvalid && host_rready) || (host_bvalid && host_bready)))
    last_host_response = cycle;

task automatic corner_load(input int unsigned pairs);
  host.read_latency_min = 100;
  host.read_latency_max = 600;
  host.reorder = 1'b1;
  host.interleave = 1'b1;
  host.write_latency = 40;
  ftl.read_latency_min = 1;
  ftl.read_latency_max = 40;
  ftl.cpl_latency_min = 1;
  ftl.cpl_latency_max = 200;
  ftl.out_of_order = 1'b1;
  for (int unsigned qid = 1; qid <= pairs; qid++) begin
    automatic int unsigned queue = qid;
    fork
      every_size_traffic(queue, 40, 64'd4096 * queue, 8);
    join_none
  end
endtask

task automatic test_drain_read_landing();
  string kinds[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned worst_gap;
  int unsigned aborts_before;
  kinds = '{"nssr", "cc", "nssr", "cc", "cc", "nssr"};
  worst_gap = 0;
  bring_up(4, 64);

  foreach (kinds[round]) begin
    longint unsigned wait_start;
    corner_load(4);
    wait_start = cycle;
    while (!(host.reads.size() >= 12 && host.responses.size() + host.writes.size() != 0) &&
           cycle - wait_start < 50000)
      @(posedge clk);
    wait_cycles($urandom_range(0, 200));
    $display("[%0d] %s drain with %0d host reads and %0d host writes out", cycle, kinds[round],
             host.reads.size(), host.responses.size() + host.writes.size());
    aborts_before = abort_requests;
    if (kinds[round] == "nssr") bar0.write32(BAR0_NSSR, NSSR_MAGIC);
    else bar0.write32(BAR0_CC, cc_value(1'b0));
    start = bar0.last_write_cycle;
    watch_drain(start);
    poll_ready(1'b0, 200000, finish);
    disable fork;
    if (abort_req_cycle > start) begin
      $display("MEASURE %s_abort_after_last_response %0d (drain started %0d cycles before the last response)",
               kinds[round], abort_req_cycle - last_host_response, last_host_response - start);
      if (abort_req_cycle - last_host_response > worst_gap)
        worst_gap = abort_req_cycle - last_host_response;
    end
    check_drain($sformatf("%s_%0d", kinds[round], round), start, finish, aborts_before);
    host_forgets();
    host.write_latency = 2;
    if (kinds[round] == "nssr") begin
      ep_msix_en <= 1'b0;
      check_feature_resets("NSSR");
      bring_up(4, 64);
    end else begin
      enable_controller();
      setup_msix(5);
      for (int unsigned qid = 1; qid <= 4; qid++) begin
        create_io_cq(qid, 64, qid);
        create_io_sq(qid, 64, qid);
      end
    end
  end
  $display("MEASURE drain_abort_after_last_response_worst %0d", worst_gap);
  traffic(1, 12, 8, 64'd90000);
  drain();
endtask

// FUNCTION-LEVEL RESET IN A CC.EN CLEAR
// The clear restarts, so CSTS.RDY falls within the drain bound and one more clear
task automatic test_reset_flr_in_cc_clear();
  bit [31:0] generation;
  bit [31:0] value;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  longint unsigned start;
  longint unsigned flr_start;
  longint unsigned finish;
  int unsigned aborts_before;
  int unsigned pulses;
  int unsigned delay;

  bring_up(4, 64);
  bar0.read32(BAR0_AQA, aqa);
  bar0.read64(BAR0_ASQ, asq);
  bar0.read64(BAR0_ACQ, acq);
  // a light load, so that the drain itself is short and the restarted clear decides the time
  host.read_latency_min = 20;
  host.read_latency_max = 60;
  ftl.out_of_order = 1'b1;
  for (int unsigned qid = 1; qid <= 4; qid++) begin
    automatic int unsigned queue = qid;
    fork
      traffic(queue, 8, 8, 64'd4096 * queue);
    join_none
  end
  start = cycle;
  while (host.reads.size() < 2 && cycle - start < 20000) @(posedge clk);
  fw.read(FW_GEN, generation);
  aborts_before = abort_requests;
  pulses = flr_done_pulses;
  delay = $urandom_range(500, 1000);

  bar0.write32(BAR0_CC, cc_value(1'b0));
  start = bar0.last_write_cycle;
  watch_drain(start);
  while (!abort_ack_seen && cycle - start < 200000) @(posedge clk);
  if (!abort_ack_seen) tb_fail("the CC.EN drain never reached the abort acknowledge");
  wait_cycles(delay);
  ep_flr_req <= 1'b1;
  @(posedge clk);
  flr_start = cycle;
  $display("[%0d] FLR %0d cycles into the clear, %0d cycles after the CC.EN write", cycle,
           cycle - abort_ack_cycle, cycle - start);
  poll_ready(1'b0, 200000, finish);
  while (flr_done_pulses == pulses && cycle - flr_start < 200000) @(posedge clk);
  ep_flr_req <= 1'b0;
  disable fork;
  if (flr_done_pulses != pulses + 1)
    tb_fail($sformatf("ep_flr_done pulsed %0d times, expected once", flr_done_pulses - pulses));
  $display("MEASURE flr_in_cc_clear_rdy %0d bound %0d, flr_done %0d after ep_flr_req bound %0d",
           finish - start, drain_bound() + CTRL_CLEAR_CYCLES, flr_done_cycle - flr_start,
           drain_bound());
  if (flr_done_cycle - flr_start > drain_bound())
    tb_fail($sformatf("ep_flr_done came %0d cycles after ep_flr_req, past the drain bound %0d",
                      flr_done_cycle - flr_start, drain_bound()));
  check_drain("flr_in_cc_clear", start, finish, aborts_before, 1);
  if (abort_requests != aborts_before + 1)
    tb_fail($sformatf("%0d FTL abort handshakes, expected one", abort_requests - aborts_before));

  // the clear restarted, so the generation advanced twice, and the reset ended as an FLR
  fw.read(FW_GEN, value);
  if (value[GEN_W-1:0] != GEN_W'(generation[GEN_W-1:0] + 2))
    tb_fail($sformatf("GEN reads %0d after the restarted clear, expected %0d", value[GEN_W-1:0],
                      GEN_W'(generation[GEN_W-1:0] + 2)));
  bar0.read32(BAR0_CC, value);
  if (value != 0) tb_fail($sformatf("CC reads %h after the FLR, expected 0", value));
  bar0.read32(BAR0_CSTS, value);
  if (value[CSTS_RDY]) tb_fail($sformatf("CSTS reads %h after the FLR", value));
  check_admin_registers("flr_in_cc_clear", 1'b0, aqa, asq, acq);
  host_forgets();
  ep_msix_en <= 1'b0;
  check_feature_resets("an FLR in a CC.EN clear");
  traffic_after_reset(1'b1);
endtask

// WAIT-LIST LEAVES
// Eight SQs on one CQ send Writes, Write Zeroes and fused pairs on two overlapping ranges,
// and half the Compares carry data that never matches, so a pair's Write often leaves the
// list with 0/09h in the cycle another parked command is issued. The outcomes depend on the
// order the SQs are served in, so each pair's statuses and the lock rules are checked at the
// ports instead of against a predicted media image.
function automatic bit [7:0] corner_pattern(input bit [63:0] lba, input int unsigned offset);
  return 8'(lba * 29 + offset * 7 + 3);
endfunction

unv_tb_cmd corner_compares[$];
unv_tb_cmd corner_pair_writes[$];
bit corner_matching[$];

task automatic corner_wait_command(output unv_tb_cmd cmd, input int unsigned sqid,
                                   input bit [7:0] opcode, input bit [1:0] fuse,
                                   input bit [63:0] slba, input int unsigned blocks,
                                   input bit matching);
  bit [63:0] prp1;
  bit [63:0] prp2;
  int unsigned index;
  cmd = new_cmd(sqid);
  prp1 = '0;
  prp2 = '0;
  if (opcode != OPC_WRITE_ZEROES) begin
    model.build_prp(cmd, blocks * 512, 0, 0, prp1, prp2);
    index = 0;
    foreach (cmd.ranges[i])
      for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
        bit [7:0] value;
        value = corner_pattern(slba + index / 512, index % 512);
        model.host.write8(cmd.ranges[i].addr + offset, matching ? value : ~value);
        index++;
      end
  end
  cmd.sqe = unv_tb_model::sqe_io(opcode, cmd.cid, 1, prp1, prp2, slba, 16'(blocks - 1));
  cmd.sqe[9:8] = fuse;
  model.predict_io(cmd);
  if (fuse != 2'b00) cmd.status_mask = '0;
  submit(cmd, 1'b0);
endtask

task automatic corner_wait_stream(input int unsigned sqid, input int unsigned count);
  unv_tb_cmd cmd;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned kind;
    bit [63:0] slba;
    int unsigned blocks;
    kind = $urandom_range(0, 9);
    slba = $urandom_range(0, 1) ? 64'd8 : 64'd0;
    blocks = $urandom_range(1, 10);
    if (kind < 4) corner_wait_command(cmd, sqid, OPC_WRITE, 2'b00, slba, blocks, 1'b1);
    else if (kind < 6) corner_wait_command(cmd, sqid, OPC_WRITE_ZEROES, 2'b00, slba, blocks, 1'b1);
    else begin
      bit matching;
      // both halves go into the SQ before its doorbell
      while (model.sq[sqid].used() + 2 >= model.sq[sqid].entries) @(posedge clk);
      matching = $urandom_range(0, 1);
      corner_wait_command(cmd, sqid, OPC_COMPARE, 2'b01, slba, blocks, matching);
      corner_compares.push_back(cmd);
      corner_matching.push_back(matching);
      corner_wait_command(cmd, sqid, OPC_WRITE, 2'b10, slba, blocks, 1'b1);
      corner_pair_writes.push_back(cmd);
    end
    ring_sq(sqid);
    wait_cycles($urandom_range(0, 40));
  end
endtask

// FTL completions with their cycles, to pair them with the commands of the FTL log
int unsigned corner_cpl_tag[$];
longint unsigned corner_cpl_cycle[$];
bit [14:0] corner_cpl_status[$];

always @(posedge clk)
  if (rst_n && ftl_cpl_valid && ftl_cpl_ready) begin
    corner_cpl_tag.push_back(ftl_cpl_tag);
    corner_cpl_cycle.push_back(cycle);
    corner_cpl_status.push_back(ftl_cpl_status);
  end

function automatic int corner_completion_index(input int unsigned index);
  foreach (corner_cpl_tag[i])
    if (corner_cpl_tag[i] == ftl_log_tag[index] && corner_cpl_cycle[i] > ftl_log_cycle[index])
      return i;
  return -1;
endfunction

function automatic longint unsigned corner_completion(input int unsigned index);
  int found;
  found = corner_completion_index(index);
  return found < 0 ? 64'hFFFF_FFFF_FFFF_FFFF : corner_cpl_cycle[found];
endfunction

function automatic bit corner_overlap(input int unsigned first, input int unsigned second);
  return ftl_log_nsid[first] == ftl_log_nsid[second] &&
      ftl_log_slba[first] <= ftl_log_slba[second] + ftl_log_nlb[second] &&
      ftl_log_slba[second] <= ftl_log_slba[first] + ftl_log_nlb[first];
endfunction

// Each Compare is issued with no earlier overlapping write open at the FTL, and nothing else
// that overlaps it is issued until its pair's Write has completed at the FTL (or, when the
// Compare fails, until the Compare's own completion)
task automatic corner_check_locks(input int unsigned from);
  int unsigned faults;
  faults = 0;
  for (int unsigned index = from; index < ftl_log_tag.size(); index++) begin
    longint unsigned issue;
    longint unsigned held_until;
    int pair_write;
    if (ftl_log_opc[index] != FTL_COMPARE) continue;
    issue = ftl_log_cycle[index];
    for (int unsigned earlier = from; earlier < index; earlier++)
      if (ftl_log_opc[earlier] inside {FTL_WRITE, FTL_WZEROES} && corner_overlap(earlier, index) &&
          corner_completion(earlier) > issue && ++faults <= 4)
        tb_fail($sformatf("Compare at LBA %0d issued in cycle %0d while an overlapping write issued in cycle %0d is open",
                          ftl_log_slba[index], issue, ftl_log_cycle[earlier]));
    held_until = corner_completion(index);
    pair_write = -1;
    for (int unsigned later = index + 1; later < ftl_log_tag.size(); later++) begin
      if (ftl_log_cycle[later] > held_until) break;
      if (ftl_log_opc[later] inside {FTL_WRITE, FTL_WZEROES, FTL_COMPARE} &&
          corner_overlap(later, index) && ++faults <= 4)
        tb_fail($sformatf("command at LBA %0d issued in cycle %0d while the Compare issued in cycle %0d waits for its completion",
                          ftl_log_slba[later], ftl_log_cycle[later], issue));
    end
    // after a successful Compare the first overlapping command issued is the pair's Write
    if (corner_completion_index(index) >= 0 && corner_cpl_status[corner_completion_index(index)] == 0)
      for (int unsigned later = index + 1; later < ftl_log_tag.size(); later++)
        if (ftl_log_cycle[later] > held_until && corner_overlap(later, index) &&
            ftl_log_opc[later] inside {FTL_WRITE, FTL_WZEROES, FTL_COMPARE}) begin
          if (ftl_log_opc[later] == FTL_WRITE && ftl_log_slba[later] == ftl_log_slba[index] &&
              ftl_log_nlb[later] == ftl_log_nlb[index])
            pair_write = later;
          else if (++faults <= 4)
            tb_fail($sformatf("command at LBA %0d issued in cycle %0d ahead of the Write of the pair whose Compare was issued in cycle %0d",
                              ftl_log_slba[later], ftl_log_cycle[later], issue));
          break;
        end
    if (pair_write >= 0) begin
      longint unsigned write_done;
      write_done = corner_completion(pair_write);
      for (int unsigned later = pair_write + 1; later < ftl_log_tag.size(); later++) begin
        if (ftl_log_cycle[later] > write_done) break;
        if (ftl_log_opc[later] inside {FTL_WRITE, FTL_WZEROES, FTL_COMPARE} &&
            corner_overlap(later, index) && ++faults <= 4)
          tb_fail($sformatf("command at LBA %0d issued in cycle %0d before the Write issued in cycle %0d of a held pair completed",
                            ftl_log_slba[later], ftl_log_cycle[later], ftl_log_cycle[pair_write]));
      end
    end
  end
  if (faults > 4) tb_fail($sformatf("%0d lock order faults in all", faults));
endtask

task automatic test_wait_fail_and_issue();
  unv_tb_cmd cmd;
  int unsigned log_from;
  int unsigned failed_pairs;
  int unsigned lone_pairs;
  bit [14:0] compare_fail;
  bit [14:0] write_missed;
  bit [14:0] pair_missed;
  setup_firmware();
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 256, 1);
  for (int unsigned qid = 1; qid <= 8; qid++) create_io_sq(qid, 32, 1);

  // blocks 0 to 17 start with the pattern that matching Compares carry
  corner_wait_command(cmd, 1, OPC_WRITE, 2'b00, 64'd0, 18, 1'b1);
  ring_sq(1);
  drain();
  check_media = 1'b0;

  // Completions are ready 50 to 400 cycles late and leave in groups of four, so outcomes
  // reach the wait list in neighbouring cycles
  ftl.cpl_latency_min = 50;
  ftl.cpl_latency_max = 400;
  ftl.cpl_batch = 4;
  ftl.out_of_order = 1'b1;
  log_from = ftl_log_tag.size();
  for (int unsigned qid = 1; qid <= 8; qid++) begin
    automatic int unsigned queue = qid;
    fork
      corner_wait_stream(queue, 60);
    join_none
  end
  wait fork;
  drain();

  compare_fail = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
  write_missed = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  pair_missed = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  failed_pairs = 0;
  lone_pairs = 0;
  foreach (corner_compares[i]) begin
    unv_tb_cmd compare;
    unv_tb_cmd write;
    compare = corner_compares[i];
    write = corner_pair_writes[i];
    if (compare.cqe_status == 0) begin
      if (!corner_matching[i])
        tb_fail($sformatf("%s: Compare with data that never matches completed with success",
                          compare.name()));
      if (write.cqe_status != 0)
        tb_fail($sformatf("%s: Write of a matching pair completed with %s", write.name(),
                          status_text(write.cqe_status)));
    end else if (compare.cqe_status == compare_fail) begin
      failed_pairs++;
      if (write.cqe_status != write_missed)
        tb_fail($sformatf("%s: Write of a failed pair completed with %s, expected %s",
                          write.name(), status_text(write.cqe_status), status_text(write_missed)));
    end else if (compare.cqe_status == pair_missed) begin
      // every pairing entry was busy, so both halves end alone
      lone_pairs++;
      if (write.cqe_status != pair_missed)
        tb_fail($sformatf("%s: Write of a pair refused for want of a pairing entry completed with %s",
                          write.name(), status_text(write.cqe_status)));
    end else
      tb_fail($sformatf("%s: Compare completed with %s", compare.name(),
                        status_text(compare.cqe_status)));
  end
  $display("MEASURE wait_pairs %0d, %0d failed their Compare, %0d found no pairing entry",
           corner_compares.size(), failed_pairs, lone_pairs);
  corner_check_locks(log_from);
endtask

// FIRMWARE COMPLETION IN A RESET'S QUIESCE
// An admin command held by firmware is completed 1 to 8 cycles after the BAR0 data beat that
// clears CC.EN, one round for each distance. The completion is dropped with its context, so
// no CQE and no MSI-X message follow, and CPL_RESULT reads its reset value after the reset.
task automatic corner_post_round(input int unsigned distance);
  unv_tb_cmd cmd;
  bit [63:0] prp1;
  bit [63:0] prp2;
  bit [31:0] handle;
  bit [31:0] value;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned posted;
  longint unsigned cc_aw;
  longint unsigned cc_w;
  longint unsigned post_aw;
  longint unsigned post_w;
  int unsigned messages_before;
  int unsigned aborts_before;
  string name;
  name = $sformatf("fw_post_in_quiesce_%0d", distance);

  traffic(1, 4, 4, 64'd4000 + 64 * distance);
  drain();
  bar0.read32(BAR0_AQA, aqa);
  bar0.read64(BAR0_ASQ, asq);
  bar0.read64(BAR0_ACQ, acq);

  // a Get Log Page that firmware keeps
  fw.hold_get_log = 1'b1;
  cmd = new_cmd(0);
  model.build_prp(cmd, 4096, 0, 0, prp1, prp2);
  cmd.sqe = unv_tb_model::sqe_admin(ADM_GET_LOG, cmd.cid, 0, prp1, prp2, {16'd1023, 16'h0002}, 0);
  submit(cmd);
  start = cycle;
  while (fw.held_handles.size() == 0 && cycle - start < 20000) @(posedge clk);
  if (fw.held_handles.size() == 0) begin
    tb_fail($sformatf("%s: firmware never received the Get Log Page", name));
    return;
  end
  handle = fw.held_handles[0];
  fw.service_on = 1'b0;
  while (fw.busy) @(posedge clk);
  fw.write(FW_CPL_HANDLE, handle);
  fw.write(FW_CPL_DW0, 32'd0);
  fw.write(FW_CPL_DW1, 32'd0);
  wait_cycles(20);

  messages_before = msix_aw_cycles.size();
  aborts_before = abort_requests;
  fork
    bar0.offer_write(BAR0_CC, cc_value(1'b0), cc_aw, cc_w);
    begin
      do @(bar0.sampled); while (!bar0.w_taken);
      clear_wait_edge(bar0.sample_cycle + distance, "CPL_STATUS");
      fw.offer_write(FW_CPL_STATUS, 32'd0, post_aw, post_w);
    end
  join
  start = bar0.last_write_cycle;
  posted = post_aw > post_w ? post_aw : post_w;
  watch_drain(start);
  poll_ready(1'b0, 200000, finish);
  $display("%s: CC.EN data beat in cycle %0d, CPL_STATUS post %0d, abort acknowledge %0d", name,
           start, posted, abort_ack_cycle);
  if (posted != start + distance)
    tb_fail($sformatf("%s: CPL_STATUS post counted in cycle %0d, not %0d", name, posted,
                      start + distance));
  if (abort_ack_cycle == 0 || posted + 2 >= abort_ack_cycle)
    tb_fail($sformatf("%s: the post in cycle %0d was not inside the quiesce (abort acknowledge %0d)",
                      name, posted, abort_ack_cycle));
  check_drain(name, start, finish, aborts_before);
  if (cmd.done) tb_fail($sformatf("%s: CQE written for a completion posted in the quiesce", name));
  if (msix_aw_cycles.size() != messages_before)
    tb_fail($sformatf("%s: %0d MSI-X messages after the CC.EN write, the first in cycle %0d", name,
                      msix_aw_cycles.size() - messages_before, msix_aw_cycles[messages_before]));
  fw.read(FW_CPL_RESULT, value);
  if (value != 0) tb_fail($sformatf("%s: CPL_RESULT reads %h after the reset, expected 0", name, value));
  check_admin_registers(name, 1'b1, aqa, asq, acq);

  retire(cmd);
  host_forgets();
  fw.hold_get_log = 1'b0;
  fw.service_on = 1'b1;
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
endtask

task automatic test_fw_post_in_quiesce();
  int unsigned distances[$];
  distances = '{6, 1, 2, 3, 4, 5, 7, 8};
  bring_up(1, 16);
  foreach (distances[i]) corner_post_round(distances[i]);
  traffic(1, 8, 4, 64'd3000);
  drain();
endtask

function automatic bit is_corner_test(input string name);
  return name inside {"pause_resume_first", "err_addr_high", "fw_reset_all", "drain_read_landing",
                      "reset_flr_in_cc_clear", "wait_fail_and_issue", "fw_post_in_quiesce"};
endfunction

task automatic run_corner_test(input string name);
  case (name)
    "pause_resume_first": test_pause_resume_first();
    "err_addr_high": test_err_addr_high();
    "fw_reset_all": test_fw_reset_all();
    "drain_read_landing": test_drain_read_landing();
    "reset_flr_in_cc_clear": test_reset_flr_in_cc_clear();
    "wait_fail_and_issue": test_wait_fail_and_issue();
    "fw_post_in_quiesce": test_fw_post_in_quiesce();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
