// CLEAR BOUNDARY TESTS
// Included in tb_top: the ports around a reset's clear, stale firmware posts, grants near the
// landing reserve, the clear walk after rst_n and the handshakes while rst_n is low.

localparam int unsigned CLEAR_LAST = CTRL_CLEAR_CYCLES + 1;  // A + N + 1
localparam int unsigned CLEAR_AFTER = CTRL_CLEAR_CYCLES + 2;  // A + N + 2
localparam bit [31:0] CLEAR_PROBE_DOORBELL = 32'h1000 + 2 * 200 * 4;  // SQ 200, above NUM_IOQ
localparam int unsigned CLEAR_PROBE_TAG = CTX_MAX - 1;

// CLEAR MONITOR
// A is the first cycle after arming with ftl_abort_req and ftl_abort_ack both high. From A + 1
// the monitor checks the FTL and host handshake levels of the table in The clear at the ports.
// The read data ready may rise a few cycles after A + N + 2, once a chunk is held for the next
// packet. With no command open it must then stay high until a beat is taken.
bit clear_armed = 1'b0;
longint unsigned clear_a = 0;
int unsigned clear_host_addresses = 0;
int unsigned clear_ftl_valids = 0;
int unsigned clear_ready_faults = 0;  // FTL completion and read data
int unsigned clear_host_faults = 0;  // host R and B
longint unsigned clear_rd_ready_at = 0;  // offset where read data ready first rose after the clear
bit clear_rd_taken = 1'b0;
longint unsigned clear_flr_done[$];

always @(posedge clk) begin
  if (rst_n && clear_armed && clear_a == 0) begin
    if (ftl_abort_req && ftl_abort_ack) clear_a = cycle;
  end else if (rst_n && clear_armed) begin
    longint unsigned offset;
    offset = cycle - clear_a;
    if ((host_arvalid && host_arready) || (host_awvalid && host_awready)) begin
      clear_host_addresses++;
      if (clear_host_addresses <= 3)
        $display("[%0d] host address at A + %0d, addr %h", cycle, offset,
                 host_arvalid ? host_araddr : host_awaddr);
    end
    if (offset <= CLEAR_AFTER && (ftl_cmd_valid || ftl_wr_tvalid || ftl_rd_pause_valid)) begin
      clear_ftl_valids++;
      if (clear_ftl_valids <= 3)
        $display("[%0d] FTL valid at A + %0d (command %b, write %b, pause %b)", cycle, offset,
                 ftl_cmd_valid, ftl_wr_tvalid, ftl_rd_pause_valid);
    end
    if (offset == 1 && !(ftl_cpl_ready && ftl_rd_tready)) begin
      clear_ready_faults++;
      $display("[%0d] A + 1: FTL completion ready %b, read data ready %b, expected both high",
               cycle, ftl_cpl_ready, ftl_rd_tready);
    end
    if (offset == CLEAR_AFTER && !ftl_cpl_ready) begin
      clear_ready_faults++;
      $display("[%0d] A + N + 2: FTL completion ready low, expected high", cycle);
    end
    if (offset >= CLEAR_AFTER) begin
      if (ftl_rd_tready && clear_rd_ready_at == 0) clear_rd_ready_at = offset;
      if (!ftl_rd_tready && clear_rd_ready_at != 0 && !clear_rd_taken) begin
        clear_ready_faults++;
        if (clear_ready_faults <= 3)
          $display("[%0d] A + %0d: FTL read data ready fell with no beat taken since it rose in A + %0d",
                   cycle, offset, clear_rd_ready_at);
      end
      if (ftl_rd_tvalid && ftl_rd_tready) clear_rd_taken = 1'b1;
    end
    if (offset >= 2 && offset <= CLEAR_LAST && (ftl_cpl_ready || ftl_rd_tready)) begin
      clear_ready_faults++;
      if (clear_ready_faults <= 3)
        $display("[%0d] A + %0d: FTL ready in the clear (completion %b, read data %b)", cycle,
                 offset, ftl_cpl_ready, ftl_rd_tready);
    end
    if (offset >= 2 && offset <= CLEAR_LAST && (host_rready || host_bready)) begin
      clear_host_faults++;
      if (clear_host_faults <= 3)
        $display("[%0d] A + %0d: host ready in the clear (R %b, B %b)", cycle, offset, host_rready,
                 host_bready);
    end
    if (offset == CLEAR_AFTER && !(host_rready && host_bready)) begin
      clear_host_faults++;
      $display("[%0d] A + N + 2: host R ready %b, B ready %b, expected both high", cycle,
               host_rready, host_bready);
    end
    if (ep_flr_done) clear_flr_done.push_back(cycle);
  end
end

task automatic clear_arm();
  clear_a = 0;
  clear_host_addresses = 0;
  clear_ftl_valids = 0;
  clear_ready_faults = 0;
  clear_host_faults = 0;
  clear_rd_ready_at = 0;
  clear_rd_taken = 1'b0;
  clear_flr_done.delete();
  clear_armed = 1'b1;
endtask

task automatic clear_check_monitor(input string name);
  clear_armed = 1'b0;
  if (clear_host_addresses != 0)
    tb_fail($sformatf("%s: %0d host addresses from A + 1 until the re-enable", name,
                      clear_host_addresses));
  if (clear_ftl_valids != 0)
    tb_fail($sformatf("%s: FTL command, write or pause valid in %0d cycles from A + 1 to A + N + 2",
                      name, clear_ftl_valids));
  if (clear_rd_ready_at == 0)
    tb_fail($sformatf("%s: FTL read data ready never rose after the clear", name));
  else
    $display("MEASURE %s read data ready from A + %0d", name, clear_rd_ready_at);
  if (clear_ready_faults != 0)
    tb_fail($sformatf("%s: %0d cycles with an FTL completion or read data ready against the clear's table",
                      name, clear_ready_faults));
  if (clear_host_faults != 0)
    tb_fail($sformatf("%s: %0d cycles with a host R or B ready against the clear's table", name,
                      clear_host_faults));
endtask

// OFFERS AT A CYCLE
// BAR0 and the firmware slave are claimed first, so that no other access drives them
task automatic clear_claim();
  while (bar0.busy || fw.busy) @(posedge clk);
  bar0.busy = 1'b1;
  fw.busy = 1'b1;
endtask

task automatic clear_release();
  bar0.busy = 1'b0;
  fw.busy = 1'b0;
endtask

// Returns at the falling edge before cycle at, or fails when that edge has passed
task automatic clear_wait_edge(input longint unsigned at, input string what);
  if (clk !== 1'b0 || cycle > at) @(negedge clk);
  if (cycle > at) tb_fail($sformatf("%s: cycle %0d had passed before its offer", what, at));
  while (cycle < at) @(negedge clk);
endtask

// A completion and a read beat of a tag with no command, valid in cycle at alone. Only a cycle
// in which every beat is dropped may be given, since the valid is withdrawn after one cycle.
task automatic clear_ftl_beats(input longint unsigned at, output bit cpl_taken, output bit rd_taken);
  clear_wait_edge(at, "FTL beats");
  force ftl_cpl_valid = 1'b1;
  force ftl_cpl_tag = CTX_W'(CLEAR_PROBE_TAG);
  force ftl_cpl_status = '0;
  force ftl_rd_tvalid = 1'b1;
  force ftl_rd_tid = CTX_W'(CLEAR_PROBE_TAG);
  force ftl_rd_tdata = '0;
  force ftl_rd_tuser = '0;
  force ftl_rd_tlast = 1'b1;
  @(posedge clk);
  cpl_taken = ftl_cpl_ready;
  rd_taken = ftl_rd_tready;
  @(negedge clk);
  // lowered before the release, since a released variable keeps its value until the model
  // next assigns it
  force ftl_cpl_valid = 1'b0;
  force ftl_rd_tvalid = 1'b0;
  @(negedge clk);
  release ftl_cpl_valid;
  release ftl_cpl_tag;
  release ftl_cpl_status;
  release ftl_rd_tvalid;
  release ftl_rd_tid;
  release ftl_rd_tdata;
  release ftl_rd_tuser;
  release ftl_rd_tlast;
endtask

// One BAR0 register read, one BAR0 write whose data beat is offered in cycle at and its address
// in the cycle before, one firmware register read and one firmware write, the others offered in
// cycle at; a zero address leaves that offer out
typedef struct {
  longint unsigned bar0_ar;
  longint unsigned bar0_aw;
  longint unsigned bar0_w;
  bit [31:0] bar0_value;
  longint unsigned fw_ar;
  longint unsigned fw_aw;
  longint unsigned fw_w;
  bit [31:0] fw_value;
} clear_offer_t;

task automatic clear_offer(input longint unsigned at, input bit [31:0] bar0_read,
                           input bit [31:0] bar0_write, input bit [31:0] bar0_data,
                           input bit [15:0] fw_read, input bit [15:0] fw_write,
                           input bit [31:0] fw_data, output clear_offer_t seen);
  longint unsigned bar0_ar = 0;
  longint unsigned bar0_aw = 0;
  longint unsigned bar0_w = 0;
  longint unsigned fw_ar = 0;
  longint unsigned fw_aw = 0;
  longint unsigned fw_w = 0;
  bit [31:0] bar0_value = 0;
  bit [31:0] fw_value = 0;
  clear_wait_edge(at - 1, "BAR0 write address");
  fork
    if (bar0_write != 0) bar0.offer_write(bar0_write, bar0_data, bar0_aw, bar0_w);
    begin
      clear_wait_edge(at, "BAR0 and firmware offers");
      fork
        if (bar0_read != 0) bar0.offer_read(bar0_read, bar0_ar, bar0_value);
        if (fw_read != 0) fw.offer_read(fw_read, fw_ar, fw_value);
        if (fw_write != 0) fw.offer_write(fw_write, fw_data, fw_aw, fw_w);
      join
    end
  join
  seen.bar0_ar = bar0_ar;
  seen.bar0_aw = bar0_aw;
  seen.bar0_w = bar0_w;
  seen.bar0_value = bar0_value;
  seen.fw_ar = fw_ar;
  seen.fw_aw = fw_aw;
  seen.fw_w = fw_w;
  seen.fw_value = fw_value;
endtask

// Every offer of clear_offer taken in its own cycle
task automatic clear_check_taken(input string name, input longint unsigned at,
                                 input bit [31:0] bar0_read, input bit [31:0] bar0_write,
                                 input bit [15:0] fw_read, input bit [15:0] fw_write,
                                 input clear_offer_t seen);
  if (bar0_read != 0 && seen.bar0_ar != at)
    tb_fail($sformatf("%s: BAR0 read of %h offered in cycle %0d was taken in %0d", name, bar0_read,
                      at, seen.bar0_ar));
  if (bar0_write != 0 && (seen.bar0_aw != at - 1 || seen.bar0_w != at))
    tb_fail($sformatf("%s: BAR0 write to %h offered in cycles %0d (AW) and %0d (W) was taken in %0d and %0d",
                      name, bar0_write, at - 1, at, seen.bar0_aw, seen.bar0_w));
  if (fw_read != 0 && seen.fw_ar != at)
    tb_fail($sformatf("%s: firmware read of %h offered in cycle %0d was taken in %0d", name, fw_read,
                      at, seen.fw_ar));
  if (fw_write != 0 && (seen.fw_aw != at || seen.fw_w != at))
    tb_fail($sformatf("%s: firmware write to %h offered in cycle %0d was taken in %0d (AW) and %0d (W)",
                      name, fw_write, at, seen.fw_aw, seen.fw_w));
endtask

// FIRMWARE HELPERS
// CPL_RESULT bits: 0 accepted, 1 rejected as stale, 2 busy
task automatic clear_post_result(input string name, input bit stale);
  bit [31:0] value;
  int unsigned polls = 0;
  do fw.read(FW_CPL_RESULT, value); while (value[2] && ++polls < 200);
  if (value[1:0] != (stale ? 2'b10 : 2'b01))
    tb_fail($sformatf("%s: CPL_RESULT reads %h, expected %s", name, value,
                      stale ? "rejected as stale (bit 1)" : "accepted (bit 0)"));
endtask

// XFER_STATUS bits: 0 busy, 1 done, 2 rejected as stale
task automatic clear_transfer_result(input string name);
  bit [31:0] value;
  int unsigned polls = 0;
  do fw.read(FW_XFER_STATUS, value); while (value[0] && ++polls < 200);
  if (value[0] || !value[2])
    tb_fail($sformatf("%s: XFER_STATUS reads %h, expected rejected as stale (bit 2)", name, value));
endtask

// Pops every waiting event, with firmware service off
task automatic clear_pop_events(ref bit [31:0] kinds[$], ref bit [31:0] values[$]);
  bit [31:0] count;
  bit [31:0] kind;
  bit [31:0] value;
  fw.read(FW_EVT_STATUS, count);
  while (count[15:0] != 0) begin
    fw.write(FW_EVT_POP, 32'd1);
    fw.read(FW_EVT_DATA0, kind);
    fw.read(FW_EVT_DATA1, value);
    kinds.push_back(kind);
    values.push_back(value);
    fw.read(FW_EVT_STATUS, count);
  end
endtask

function automatic bit clear_doorbell_event(input bit [31:0] kinds[$], input bit [31:0] values[$],
                                            input bit [31:0] value);
  foreach (kinds[i])
    if (kinds[i][7:0] == EVT_DB_NO_QUEUE && kinds[i][15:8] == 8'd200 && values[i] == value)
      return 1'b1;
  return 1'b0;
endfunction

// A Get Log Page that firmware keeps without answering; returns its handle
task automatic clear_held_log(output unv_tb_cmd cmd, output bit [31:0] handle);
  bit [63:0] prp1;
  bit [63:0] prp2;
  longint unsigned start;
  int unsigned held;
  fw.hold_get_log = 1'b1;
  held = fw.held_handles.size();
  cmd = new_cmd(0);
  model.build_prp(cmd, 4096, 0, 0, prp1, prp2);
  cmd.sqe = unv_tb_model::sqe_admin(ADM_GET_LOG, cmd.cid, 32'hFFFF_FFFF, prp1, prp2,
                                    {16'd1023, 8'd0, 8'h02}, 0);
  submit(cmd);
  start = cycle;
  while (fw.held_handles.size() == held && cycle - start < 20000) @(posedge clk);
  if (fw.held_handles.size() == held) begin
    tb_fail("firmware never received the Get Log Page");
    handle = 0;
  end else handle = fw.held_handles[held];
endtask

function automatic bit [31:0] clear_regen(input bit [31:0] handle, input bit [GEN_W-1:0] generation);
  bit [31:0] result;
  result = handle;
  result[16+:GEN_W] = generation;
  return result;
endfunction

// A write and a read of it, an Identify, then everything drained
task automatic clear_after_enable(input bit [63:0] lba);
  unv_tb_cmd cmd;
  io(cmd, OPC_WRITE, 1, 1, lba, 8);
  wait_done(cmd);
  io(cmd, OPC_READ, 1, 1, lba, 8);
  identify(cmd, 1, 0);
  drain();
endtask

// Commands held at the FTL: two Writes whose completions wait and two Reads whose data waits
task automatic clear_fill_ftl(input bit [63:0] lba);
  unv_tb_cmd cmd;
  longint unsigned start;
  int unsigned open_before;
  open_before = ftl_open;
  ftl.cpl_latency_min = 1_000_000;
  ftl.cpl_latency_max = 1_000_000;
  ftl.read_latency_min = 1_000_000;
  ftl.read_latency_max = 1_000_000;
  for (int i = 0; i < 4; i++) io(cmd, i % 2 == 0 ? OPC_WRITE : OPC_READ, 1, 1, lba + 8 * i, 8);
  start = cycle;
  while (ftl_open < open_before + 4 && cycle - start < 20000) @(posedge clk);
  if (ftl_open < open_before + 4) tb_fail("the four commands never reached the FTL");
  wait_cycles(200);
endtask

// CLEAR BOUNDARIES OF ONE RESET
// Round 0 offers in A + 1 and A + N + 1, round 1 in A + 2 and A + N + 2. Each offer is a BAR0
// read of CSTS with a doorbell write and a firmware read of GEN with a completion post. An FTL
// completion and read beat go in A + 1 of both rounds. In the other cycles the FTL beats would
// be outside the protocol, so the monitor checks the ready levels there instead.
task automatic clear_round(input string kind, input int unsigned round);
  unv_tb_cmd log_cmd;
  bit [31:0] old_handle;
  bit [31:0] new_handle;
  bit [31:0] generation;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] value;
  bit [31:0] kinds[$];
  bit [31:0] values[$];
  bit [31:0] post_handle[2];
  bit [31:0] doorbell_value[2];
  longint unsigned offsets[2];
  longint unsigned at[2];
  clear_offer_t seen[2];
  bit cpl_taken;
  bit rd_taken;
  bit flr;
  string name;
  longint unsigned start;
  longint unsigned planned;

  name = $sformatf("clear_bounds_%s round %0d", kind, round);
  flr = (kind == "flr");
  if (round == 0) offsets = '{1, CLEAR_LAST};
  else offsets = '{2, CLEAR_AFTER};
  doorbell_value = '{32'h51 + 2 * round, 32'h52 + 2 * round};

  clear_held_log(log_cmd, old_handle);
  clear_fill_ftl(64'd1000 + 64'd100 * round);
  fw.service_on = 1'b0;
  clear_claim();
  clear_release();
  fw.read(FW_GEN, generation);
  fw.read(FW_ERR_COUNT, count_before);
  new_handle = clear_regen(old_handle, GEN_W'(generation + 1));
  // new handles from A + 1 to A + N + 1, so only the clear rejects them, and an old one in
  // A + N + 2, where the generation decides
  post_handle[0] = new_handle;
  post_handle[1] = round == 0 ? new_handle : old_handle;
  fw.write(FW_CPL_HANDLE, post_handle[0]);
  fw.write(FW_CPL_DW0, 32'd0);
  fw.write(FW_CPL_DW1, 32'd0);

  // the FTL model acknowledges the abort in a cycle the test chooses
  clear_arm();
  ftl.hold_abort_ack = 1'b1;
  case (kind)
    "cc": bar0.write32(BAR0_CC, cc_value(1'b0));
    "nssr": bar0.write32(BAR0_NSSR, NSSR_MAGIC);
    "flr": ep_flr_req <= 1'b1;
    default: $fatal(1, "unknown reset kind %s", kind);
  endcase
  start = cycle;
  clear_claim();
  while (!ftl_abort_req && cycle - start < 200000) @(negedge clk);
  wait_cycles(3);
  @(negedge clk);
  ftl.hold_abort_ack = 1'b0;
  planned = cycle + 1;
  $display("%s: A is cycle %0d", name, planned);

  for (int point = 0; point < 2; point++) begin
    at[point] = planned + offsets[point];
    if (point == 1) begin
      if (clear_a != planned) begin
        tb_fail($sformatf("%s: abort acknowledged in cycle %0d, the test chose %0d", name, clear_a,
                          planned));
        clear_release();
        return;
      end
      // the handle register is loaded again inside the clear, well before the last cycle
      clear_release();
      while (cycle < clear_a + CTRL_CLEAR_CYCLES - 300) @(posedge clk);
      fw.write(FW_CPL_HANDLE, post_handle[1]);
      fw.write(FW_CPL_DW0, 32'd0);
      fw.write(FW_CPL_DW1, 32'd0);
      clear_claim();
    end
    fork
      clear_offer(at[point], BAR0_CSTS, CLEAR_PROBE_DOORBELL, doorbell_value[point], FW_GEN,
                  FW_CPL_STATUS, 32'd0, seen[point]);
      if (point == 0) clear_ftl_beats(planned + 1, cpl_taken, rd_taken);
    join
    clear_release();
    clear_post_result($sformatf("%s, post at A + %0d", name, offsets[point]), 1'b1);
    clear_claim();
  end
  clear_release();

  // the reset runs to its end
  if (flr) begin
    while (clear_flr_done.size() == 0 && cycle < clear_a + CLEAR_AFTER + 1000) @(posedge clk);
    ep_flr_req <= 1'b0;
  end
  while (cycle < clear_a + CLEAR_AFTER + 200) @(posedge clk);

  // every offer against the table
  if (!cpl_taken || !rd_taken)
    tb_fail($sformatf("%s, A + 1: FTL completion taken %0d and read beat taken %0d, expected both",
                      name, cpl_taken, rd_taken));
  for (int point = 0; point < 2; point++) begin
    string where;
    where = $sformatf("%s, A + %0d", name, offsets[point]);
    clear_check_taken(where, at[point], BAR0_CSTS, CLEAR_PROBE_DOORBELL, FW_GEN, FW_CPL_STATUS,
                      seen[point]);
    if (seen[point].fw_value[GEN_W-1:0] != GEN_W'(generation + 1))
      tb_fail($sformatf("%s: GEN reads %0d, expected %0d, one more than before the reset", where,
                        seen[point].fw_value[GEN_W-1:0], GEN_W'(generation + 1)));
    // a register read returns the value of the cycle after its address is taken
    if (!flr && seen[point].bar0_value[CSTS_RDY] != (offsets[point] + 1 < CLEAR_AFTER))
      tb_fail($sformatf("%s: CSTS reads %h, RDY expected %0d", where, seen[point].bar0_value,
                        offsets[point] + 1 < CLEAR_AFTER));
    if (flr && offsets[point] == CLEAR_AFTER && seen[point].bar0_value[CSTS_RDY])
      tb_fail($sformatf("%s: CSTS reads %h after the function-level reset", where,
                        seen[point].bar0_value));
  end
  if (seen[0].fw_value != seen[1].fw_value)
    tb_fail($sformatf("%s: GEN reads %0d, then %0d in the same reset", name, seen[0].fw_value,
                      seen[1].fw_value));

  // doorbells of SQ 200: dropped without an event from A to A + N + 1, an event after it
  clear_pop_events(kinds, values);
  for (int point = 0; point < 2; point++) begin
    bit raised;
    raised = clear_doorbell_event(kinds, values, doorbell_value[point]);
    if (raised != (offsets[point] == CLEAR_AFTER))
      tb_fail($sformatf("%s: the doorbell write at A + %0d %s EVT_DB_NO_QUEUE", name, offsets[point],
                        raised ? "raised" : "did not raise"));
  end

  fw.read(FW_ERR_COUNT, count_after);
  if (count_after[15:0] - count_before[15:0] != 2)
    tb_fail($sformatf("%s: ERR_COUNT stale field went from %0d to %0d, expected 2 more", name,
                      count_before[15:0], count_after[15:0]));
  if (flr && (clear_flr_done.size() != 1 || clear_flr_done[0] != clear_a + CLEAR_AFTER))
    tb_fail($sformatf("%s: ep_flr_done high in %0d cycles, first %0d, expected A + N + 2 = %0d alone",
                      name, clear_flr_done.size(),
                      clear_flr_done.size() != 0 ? clear_flr_done[0] : 0, clear_a + CLEAR_AFTER));
  if (!flr && clear_flr_done.size() != 0)
    tb_fail($sformatf("%s: ep_flr_done pulsed without a function-level reset", name));
  bar0.read32(BAR0_CC, value);
  if (value != (kind == "cc" ? cc_value(1'b0) : 32'd0))
    tb_fail($sformatf("%s: CC reads %h after the reset", name, value));
  clear_check_monitor(name);

  // the host starts again, and the next commands complete
  host_forgets();
  fw.hold_get_log = 1'b0;
  fw.service_on = 1'b1;
  ep_msix_en <= 1'b0;
  bring_up(1, 32);
  clear_after_enable(64'd5000 + 64'd100 * round);
endtask

task automatic test_clear_bounds(input string kind);
  bring_up(1, 32);
  for (int unsigned round = 0; round < 2; round++) clear_round(kind, round);
endtask

// SHUTDOWN STEPS
// The same offers around the CC.SHN write, SHST 01b, the flush, its completion and the cycle
// after it, each expected to be taken as in normal operation.
typedef struct {
  bit cpl_offered;
  bit cpl_taken;
  bit rd_offered;
  bit rd_taken;
} clear_ftl_seen_t;

// Lets the FTL model offer one completion, one read beat or both in cycle at
task automatic clear_ftl_let(input longint unsigned at, input bit cpl, input bit rd,
                             input bit flush, output clear_ftl_seen_t seen);
  clear_wait_edge(at - 1, "FTL model offers");
  if (cpl) ftl.hold_cpl = 1'b0;
  if (rd) ftl.hold_rd = 1'b0;
  if (flush) ftl.hold_flush = 1'b0;
  @(negedge clk);
  ftl.hold_cpl = 1'b1;
  ftl.hold_rd = 1'b1;
  @(posedge clk);
  seen.cpl_offered = ftl_cpl_valid;
  seen.cpl_taken = ftl_cpl_valid && ftl_cpl_ready;
  seen.rd_offered = ftl_rd_tvalid;
  seen.rd_taken = ftl_rd_tvalid && ftl_rd_tready;
endtask

task automatic clear_check_ftl(input string name, input bit cpl, input bit rd,
                               input clear_ftl_seen_t seen);
  if (cpl && !seen.cpl_offered) tb_fail($sformatf("%s: the FTL model offered no completion", name));
  else if (cpl && !seen.cpl_taken) tb_fail($sformatf("%s: the FTL completion was not taken", name));
  if (rd && !seen.rd_offered) tb_fail($sformatf("%s: the FTL model offered no read beat", name));
  else if (rd && !seen.rd_taken) tb_fail($sformatf("%s: the FTL read beat was not taken", name));
endtask

task automatic test_clear_bounds_shutdown();
  unv_tb_cmd logs[2];
  unv_tb_cmd cmd;
  bit [31:0] handles[2];
  bit [31:0] stale_handle;
  bit [31:0] generation;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] csts;
  bit [31:0] kinds[$];
  bit [31:0] values[$];
  bit [14:0] log_status;
  string names[5];
  longint unsigned at[5];
  clear_offer_t seen[5];
  clear_ftl_seen_t ftl_seen[5];
  int unsigned flushes_before;
  int flush_index;
  longint unsigned start;

  names = '{"the CC.SHN write", "SHST 01b", "the cycle after the flush", "the flush completion",
            "the cycle after SHST 10b"};
  bring_up(1, 32);
  log_status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  for (int i = 0; i < 2; i++) begin
    clear_held_log(logs[i], handles[i]);
    logs[i].status = log_status;
  end

  // two Writes wait for their completions and two Reads for their data
  ftl.hold_cpl = 1'b1;
  ftl.hold_rd = 1'b1;
  ftl.hold_flush = 1'b1;
  for (int i = 0; i < 4; i++) io(cmd, i % 2 == 0 ? OPC_WRITE : OPC_READ, 1, 1, 64'd3000 + 8 * i, 8);
  start = cycle;
  while (!(ftl_open >= 4 && ftl.cpl_tags.size() >= 2) && cycle - start < 20000) @(posedge clk);
  if (ftl_open < 4 || ftl.cpl_tags.size() < 2) tb_fail("shutdown: the FTL never held the four commands");
  wait_cycles(100);

  fw.service_on = 1'b0;
  reap_hold[0] = 1'b1;
  reap_hold[1] = 1'b1;
  clear_claim();
  clear_release();
  fw.read(FW_GEN, generation);
  fw.read(FW_ERR_COUNT, count_before);
  stale_handle = clear_regen(handles[0], GEN_W'(generation - 1));
  fw.write(FW_CPL_HANDLE, handles[0]);
  fw.write(FW_CPL_DW0, 32'd0);
  fw.write(FW_CPL_DW1, 32'd0);
  flushes_before = ftl_open_at_flush.size();
  clear_claim();

  // the CC.SHN write, then 40 cycles later with SHST 01b
  at[0] = cycle + 4;
  at[1] = at[0] + 40;
  for (int step = 0; step < 2; step++) begin
    if (step == 1) begin
      clear_release();
      fw.write(FW_CPL_HANDLE, handles[1]);
      clear_claim();
    end
    fork
      clear_offer(at[step], BAR0_CSTS, step == 0 ? BAR0_CC : CLEAR_PROBE_DOORBELL,
                  step == 0 ? cc_value(1'b1, 2'b01) : 32'h60 + step, FW_GEN, FW_CPL_STATUS,
                  32'(log_status), seen[step]);
      clear_ftl_let(at[step], 1'b1, 1'b1, 1'b0, ftl_seen[step]);
    join
    clear_release();
    clear_post_result($sformatf("shutdown, post at %s", names[step]), 1'b0);
    clear_claim();
  end
  clear_release();
  fw.write(FW_CPL_HANDLE, stale_handle);

  // everything else finishes, and the flush waits for its completion
  ftl.hold_cpl = 1'b0;
  ftl.hold_rd = 1'b0;
  reap_hold[0] = 1'b0;
  reap_hold[1] = 1'b0;
  start = cycle;
  flush_index = -1;
  while (flush_index < 0 && cycle - start < 100000) begin
    @(negedge clk);
    for (int i = 0; i < ftl_log_nsid.size(); i++)
      if (ftl_log_nsid[i] == 32'hFFFF_FFFF && ftl_log_cycle[i] > at[1]) flush_index = i;
  end
  if (flush_index < 0) begin
    tb_fail("shutdown: no FTL flush");
    return;
  end
  reap_hold[0] = 1'b1;
  reap_hold[1] = 1'b1;
  ftl.hold_cpl = 1'b1;
  ftl.hold_rd = 1'b1;
  // the flush step is its first cycle, or the first one after BAR0 and firmware are free
  clear_claim();
  at[2] = ftl_log_cycle[flush_index] + 1;
  if (at[2] < cycle + 2) at[2] = cycle + 2;
  $display("shutdown: flush issued in cycle %0d, offered in cycle %0d", ftl_log_cycle[flush_index],
           at[2]);
  at[3] = at[2] + 60;
  at[4] = at[3] + 1;
  clear_offer(at[2], BAR0_CSTS, CLEAR_PROBE_DOORBELL, 32'h62, FW_GEN, FW_CPL_STATUS, 32'd0, seen[2]);
  fork
    clear_offer(at[3], BAR0_CSTS, 0, 0, FW_GEN, 0, 0, seen[3]);
    clear_ftl_let(at[3], 1'b1, 1'b0, 1'b1, ftl_seen[3]);
    clear_offer(at[4], 0, CLEAR_PROBE_DOORBELL, 32'h64, 0, FW_CPL_STATUS, 32'd0, seen[4]);
  join
  clear_release();
  ftl.hold_cpl = 1'b0;
  ftl.hold_rd = 1'b0;
  reap_hold[0] = 1'b0;
  reap_hold[1] = 1'b0;

  // every offer taken in its cycle
  clear_check_taken(names[0], at[0], BAR0_CSTS, BAR0_CC, FW_GEN, FW_CPL_STATUS, seen[0]);
  clear_check_taken(names[1], at[1], BAR0_CSTS, CLEAR_PROBE_DOORBELL, FW_GEN, FW_CPL_STATUS, seen[1]);
  clear_check_taken(names[2], at[2], BAR0_CSTS, CLEAR_PROBE_DOORBELL, FW_GEN, FW_CPL_STATUS, seen[2]);
  clear_check_taken(names[3], at[3], BAR0_CSTS, 0, FW_GEN, 0, seen[3]);
  clear_check_taken(names[4], at[4], 0, CLEAR_PROBE_DOORBELL, 0, FW_CPL_STATUS, seen[4]);
  for (int step = 0; step < 2; step++)
    clear_check_ftl($sformatf("shutdown, %s", names[step]), 1'b1, 1'b1, ftl_seen[step]);
  clear_check_ftl("shutdown, the flush completion", 1'b1, 1'b0, ftl_seen[3]);
  for (int step = 0; step < 4; step++)
    if (seen[step].fw_value != generation)
      tb_fail($sformatf("shutdown, %s: GEN reads %0d, expected %0d", names[step], seen[step].fw_value,
                        generation));
  if (!seen[0].bar0_value[CSTS_RDY])
    tb_fail($sformatf("shutdown, %s: CSTS reads %h, RDY expected 1", names[0], seen[0].bar0_value));
  for (int step = 1; step < 3; step++)
    if (seen[step].bar0_value[CSTS_SHST_LSB+:2] != 2'b01)
      tb_fail($sformatf("shutdown, %s: CSTS reads %h, SHST expected 01b", names[step],
                        seen[step].bar0_value));
  clear_post_result("shutdown, stale post after the flush", 1'b1);
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_SHST_LSB+:2] != 2'b10)
    tb_fail($sformatf("shutdown: CSTS reads %h after the flush completed, SHST expected 10b", csts));
  check_shutdown_flush(flushes_before);
  clear_pop_events(kinds, values);
  foreach (at[step])
    if (step != 0 && step != 3 && !clear_doorbell_event(kinds, values, 32'h60 + step))
      tb_fail($sformatf("shutdown, %s: the doorbell of SQ 200 raised no EVT_DB_NO_QUEUE", names[step]));
  fw.read(FW_ERR_COUNT, count_after);
  if (count_after[15:0] - count_before[15:0] != 2)
    tb_fail($sformatf("shutdown: ERR_COUNT stale field went from %0d to %0d, expected 2 more",
                      count_before[15:0], count_after[15:0]));
  foreach (logs[i]) wait_done(logs[i]);
  drain();

  // the host disables the controller and starts again
  fw.service_on = 1'b1;
  fw.hold_get_log = 1'b0;
  bar0.write32(BAR0_CC, cc_value(1'b0));
  wait_ready(1'b0, 200000);
  host_forgets();
  ep_msix_en <= 1'b0;
  bring_up(1, 32);
  clear_after_enable(64'd6000);
endtask

// DR-19: FIRMWARE POSTS HELD THROUGH A CLEAR
// Firmware holds an AER and a Get Log Page over CC.EN cleared. It posts a transfer and a
// completion with their old handles during the clear, and one of them again in A + N + 2.
task automatic test_clear_stale_post();
  unv_tb_cmd aer;
  unv_tb_cmd log_cmd;
  bit [31:0] aer_handle;
  bit [31:0] log_handle;
  bit [31:0] count_before;
  bit [31:0] count_after;
  clear_offer_t seen;
  longint unsigned start;
  string name;

  bring_up(1, 16);
  for (int round = 0; round < 2; round++) begin
    name = $sformatf("clear_stale_post round %0d", round);
    async_event_request(aer);
    clear_held_log(log_cmd, log_handle);
    start = cycle;
    while (fw.aer_handles.size() == 0 && cycle - start < 20000) @(posedge clk);
    if (fw.aer_handles.size() == 0) begin
      tb_fail($sformatf("%s: firmware never received the AER", name));
      return;
    end
    aer_handle = fw.aer_handles[0];
    fw.service_on = 1'b0;
    clear_claim();
    clear_release();
    fw.forget();
    fw.read(FW_ERR_COUNT, count_before);

    clear_arm();
    bar0.write32(BAR0_CC, cc_value(1'b0));
    start = cycle;
    while (clear_a == 0 && cycle - start < 200000) @(posedge clk);
    if (clear_a == 0) begin
      tb_fail($sformatf("%s: no abort acknowledge", name));
      return;
    end

    // a transfer and a completion inside the clear
    while (cycle < clear_a + 100) @(posedge clk);
    fw.write(FW_XFER_HANDLE, log_handle);
    fw.write(FW_XFER_TOTAL, 32'd4096);
    fw.write(FW_XFER_OFFSET, 32'd0);
    fw.write(FW_XFER_LEN, 32'd4096);
    fw.write(FW_XFER_CTRL, 32'd0);
    if (cycle >= clear_a + CLEAR_LAST) tb_fail($sformatf("%s: the transfer post came after the clear", name));
    clear_transfer_result($sformatf("%s, transfer in the clear", name));
    fw.complete(aer_handle, 32'd0, 32'd0, '0);
    if (cycle >= clear_a + CLEAR_LAST) tb_fail($sformatf("%s: the completion post came after the clear", name));
    clear_post_result($sformatf("%s, completion in the clear", name), 1'b1);

    // the same again in A + N + 2: the transfer in round 0, the completion in round 1
    while (cycle < clear_a + CTRL_CLEAR_CYCLES - 200) @(posedge clk);
    if (round == 0) begin
      fw.write(FW_XFER_HANDLE, log_handle);
      fw.write(FW_XFER_TOTAL, 32'd4096);
      fw.write(FW_XFER_OFFSET, 32'd0);
      fw.write(FW_XFER_LEN, 32'd4096);
    end else begin
      fw.write(FW_CPL_HANDLE, aer_handle);
      fw.write(FW_CPL_DW0, 32'd0);
      fw.write(FW_CPL_DW1, 32'd0);
    end
    clear_claim();
    clear_offer(clear_a + CLEAR_AFTER, 0, 0, 0, 0, round == 0 ? FW_XFER_CTRL : FW_CPL_STATUS, 32'd0,
                seen);
    clear_release();
    clear_check_taken($sformatf("%s, post at A + N + 2", name), clear_a + CLEAR_AFTER, 0, 0, 0,
                      round == 0 ? FW_XFER_CTRL : FW_CPL_STATUS, seen);
    if (round == 0) clear_transfer_result($sformatf("%s, transfer at A + N + 2", name));
    else clear_post_result($sformatf("%s, completion at A + N + 2", name), 1'b1);

    wait_cycles(500);
    fw.read(FW_ERR_COUNT, count_after);
    if (count_after[15:0] - count_before[15:0] != 3)
      tb_fail($sformatf("%s: ERR_COUNT stale field went from %0d to %0d, expected 3 more", name,
                        count_before[15:0], count_after[15:0]));
    wait_ready(1'b0, 20000);
    clear_check_monitor(name);

    // one new admin command, completed once on the reused contexts
    retire(aer);
    retire(log_cmd);
    host_forgets();
    fw.hold_get_log = 1'b0;
    fw.service_on = 1'b1;
    enable_controller();
    setup_msix(2);
    create_io_cq(1, 16, 1);
    create_io_sq(1, 16, 1);
    clear_after_enable(64'd7000 + 64'd100 * round);
    wait_cycles(3000);
  end
endtask

// DR-20: GRANTS AGAINST A COUNT SEEN LATE
// Four weighted SQs fill the contexts outside the reserve while the FTL holds every completion,
// so that landing space stays taken. Two of them are then rung together and an urgent SQ right
// after. The urgent fetch must meet the urgent bound with k = 0, the weighted commands may hold
// no context of the reserve, and no SQE read may exceed one burst, the max read request size or
// a 4 KiB boundary.
longint unsigned clear_fetch_addr[$];
int unsigned clear_fetch_bytes[$];

always @(posedge clk)
  if (rst_n && host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE &&
      host_arid < ARID_LIST_BASE) begin
    clear_fetch_addr.push_back(host_araddr);
    clear_fetch_bytes.push_back((host_arlen + 1) << host_arsize);
  end

task automatic clear_flushes(input int unsigned sqid, input int unsigned count);
  unv_tb_cmd cmd;
  for (int unsigned i = 0; i < count; i++) begin
    cmd = new_cmd(sqid);
    cmd.sqe = unv_tb_model::sqe_io(OPC_FLUSH, cmd.cid, 1, 0, 0, 0, 0);
    model.predict_io(cmd);
    submit(cmd, 1'b0);
  end
endtask

task automatic test_clear_late_count();
  int unsigned classes[$];
  int unsigned delays[3];
  int unsigned max_sqes;
  int unsigned weighted_share;
  longint unsigned doorbell;
  longint unsigned bound;
  int found;
  int from;

  // one fetch may then read a whole burst of 64 SQEs
  ep_max_read_req <= 3'd5;
  classes = '{0, 1, 1, 2, 3};
  bring_up_wrr(5, 256, classes, {8'd3, 8'd1, 8'd0, 8'd6});
  max_sqes = 2 << 5;
  weighted_share = CTRL_CONTEXTS - CTRL_CONTEXTS / 16 - CTRL_CONTEXTS / 64;
  delays = '{0, 40, 2000};

  for (int trial = 0; trial < 3; trial++) begin
    unv_tb_cmd cmd;
    ftl.hold_cpl = 1'b1;
    for (int unsigned qid = 4; qid <= 5; qid++) begin
      clear_flushes(qid, 250);
      ring_sq(qid);
    end
    wait_cycles(4000);
    clear_flushes(2, 250);
    clear_flushes(3, 250);
    cmd = new_cmd(1);
    cmd.sqe = unv_tb_model::sqe_io(OPC_FLUSH, cmd.cid, 1, 0, 0, 0, 0);
    model.predict_io(cmd);
    submit(cmd, 1'b0);
    from = fetch_log_cycle.size();
    ring_sq(2);
    ring_sq(3);
    wait_cycles(delays[trial]);
    ring_sq(1);
    doorbell = bar0.last_write_cycle;
    found = -1;
    while (found < 0 && cycle - doorbell < 20000) begin
      @(posedge clk);
      for (int i = from; i < fetch_log_cycle.size() && found < 0; i++)
        if (fetch_log_sq[i] == 1 && fetch_log_cycle[i] > doorbell) found = i;
    end
    bound = 40;
    if (found < 0) tb_fail($sformatf("clear_late_count trial %0d: urgent SQ never fetched", trial));
    else begin
      $display("MEASURE clear_late_count_urgent_%0d %0d bound %0d, %0d commands open at the FTL",
               trial, fetch_log_cycle[found] - doorbell, bound, ftl_open);
      if (fetch_log_cycle[found] - doorbell > bound)
        tb_fail($sformatf("clear_late_count trial %0d: urgent fetch %0d cycles after its doorbell, bound %0d",
                          trial, fetch_log_cycle[found] - doorbell, bound));
    end
    // every Flush stays open at the FTL, so the weighted ones show the contexts they were given
    wait_cycles(3000);
    $display("clear_late_count trial %0d: %0d weighted commands open, share %0d", trial,
             ftl_open - 1, weighted_share);
    if (ftl_open - 1 > weighted_share)
      tb_fail($sformatf("clear_late_count trial %0d: %0d weighted commands hold contexts, above the %0d outside the reserve",
                        trial, ftl_open - 1, weighted_share));
    if (trial == 2 && ftl_open - 1 < weighted_share)
      tb_fail($sformatf("clear_late_count: the weighted SQs took %0d contexts, not the whole share of %0d",
                        ftl_open - 1, weighted_share));
    ftl.hold_cpl = 1'b0;
    drain(1000000);
  end

  foreach (clear_fetch_addr[i]) begin
    int unsigned sqes;
    sqes = clear_fetch_bytes[i] / SQE_BYTES;
    if (sqes > 64 || sqes > max_sqes || clear_fetch_addr[i] % 4096 + clear_fetch_bytes[i] > 4096)
      tb_fail($sformatf("SQE read at %h of %0d bytes exceeds a burst, the read request size or a 4 KiB page",
                        clear_fetch_addr[i], clear_fetch_bytes[i]));
  end
  $display("clear_late_count: %0d SQE reads checked", clear_fetch_addr.size());
  if (clear_fetch_addr.size() == 0) tb_fail("clear_late_count: no SQE read seen");
  ep_max_read_req <= 3'd2;
endtask

// DR-21: THE CLEAR WALK AFTER RST_N
// CC.EN is written during the walk. As soon as CSTS.RDY is seen, two admin commands are rung
// with two doorbells back to back.
task automatic test_clear_walk_start();
  unv_tb_cmd cmds[2];
  unv_tb_cmd cmd;
  bit [63:0] asq;
  bit [63:0] acq;
  bit [63:0] prp1;
  bit [63:0] prp2;
  longint unsigned walk_end;
  longint unsigned ready;

  walk_end = reset_end_cycle + CTRL_CLEAR_CYCLES;
  asq = model.alloc_pages(1, 1'b0);
  acq = model.alloc_pages(1, 1'b0);
  model.create_sq(0, asq, 16, 0, 0);
  model.create_cq(0, acq, 16, 0, 1'b1);
  bar0.write32(BAR0_AQA, {4'd0, 12'd15, 4'd0, 12'd15});
  bar0.write64(BAR0_ASQ, asq);
  bar0.write64(BAR0_ACQ, acq);
  bar0.write32(BAR0_CC, cc_value(1'b1));
  if (cycle > walk_end) tb_fail("clear_walk_start: CC.EN was written after the walk");

  // Identify controller and Get Features Number of Queues, placed but not rung
  cmds[0] = new_cmd(0);
  model.build_prp(cmds[0], 4096, 0, 0, prp1, prp2);
  cmds[0].to_host = 1'b1;
  for (int unsigned i = 0; i < 4096; i++) cmds[0].data.push_back(unv_tb_model::identify_byte(1, 0, i));
  model.poison(cmds[0]);
  cmds[0].sqe = unv_tb_model::sqe_admin(ADM_IDENTIFY, cmds[0].cid, 0, prp1, prp2, 1, 0);
  submit(cmds[0], 1'b0);
  cmds[1] = new_cmd(0);
  cmds[1].sqe = unv_tb_model::sqe_admin(ADM_GET_FEAT, cmds[1].cid, 0, 0, 0, 8'h07, 0);
  cmds[1].dw0 = model.queue_reply();
  cmds[1].check_dw0 = 1'b1;
  submit(cmds[1], 1'b0);

  poll_ready(1'b1, 20000, ready);
  $display("MEASURE clear_walk_ready %0d cycles after the walk ended", ready - walk_end);
  if (ready <= walk_end) tb_fail($sformatf("CSTS.RDY read 1 in cycle %0d, inside the walk ending %0d",
                                           ready, walk_end));
  // firmware is set up beside the doorbells, so that they are not held back
  fork
    begin
      model.published(0, 1);
      bar0.sq_doorbell(0, 1);
      ring_sq(0);
    end
    begin
      fw.write(FW_IRQ_ENABLE, (1 << FW_IRQ_MBOX) | (1 << FW_IRQ_EVENT));
      fw.service_on = 1'b1;
    end
  join
  wait_done(cmds[0], 20000);
  wait_done(cmds[1], 20000);
  // MSI-X is still off, so these two CQEs raise INTx, which the model does not count
  model.irq_pending[0] = 0;

  setup_firmware();
  setup_msix(2);
  create_io_cq(1, 16, 1);
  create_io_sq(1, 16, 1);
  io(cmd, OPC_WRITE, 1, 1, 64'd40, 8);
  wait_done(cmd);
  io(cmd, OPC_READ, 1, 1, 64'd40, 8);
  drain();
endtask

// DR-22: HANDSHAKES WHILE RST_N IS LOW
// rst_n falls in mid-traffic while every input valid and ready is driven high, and the monitor
// in tb_top holds every handshake output low. The test fails unless the handshake outputs were
// busy in the cycle before and the monitor saw the reset cycles.
logic [GATED_HANDSHAKES-1:0] clear_before_reset = '0;

task automatic test_clear_rst_valids();
  longint unsigned low_before;
  int unsigned busy_before;
  bring_up(2, 32);
  set_backpressure(70);
  fork
    begin
      fork
        traffic(1, 200, 8, 0);
        traffic(2, 200, 8, 10000);
      join
    end
    wait_cycles(3000);
  join_any
  disable fork;

  @(negedge clk);
  clear_before_reset = gated_handshakes;
  low_before = reset_low_cycles;
  rst_n <= 1'b0;
  force bar0_awvalid = 1'b1;
  force bar0_wvalid = 1'b1;
  force bar0_arvalid = 1'b1;
  force bar0_bready = 1'b1;
  force bar0_rready = 1'b1;
  force host_awready = 1'b1;
  force host_wready = 1'b1;
  force host_arready = 1'b1;
  force host_rvalid = 1'b1;
  force host_bvalid = 1'b1;
  force ftl_cmd_ready = 1'b1;
  force ftl_cpl_valid = 1'b1;
  force ftl_wr_tready = 1'b1;
  force ftl_rd_tvalid = 1'b1;
  force ftl_rd_pause_ready = 1'b1;
  force fw_awvalid = 1'b1;
  force fw_wvalid = 1'b1;
  force fw_arvalid = 1'b1;
  force fw_bready = 1'b1;
  force fw_rready = 1'b1;
  repeat (8) @(negedge clk);
  bar0.abandon();
  fw.abandon();
  fw.forget();
  fw.service_on = 1'b0;
  release bar0_awvalid;
  release bar0_wvalid;
  release bar0_arvalid;
  release bar0_bready;
  release bar0_rready;
  release host_awready;
  release host_wready;
  release host_arready;
  release host_rvalid;
  release host_bvalid;
  release ftl_cmd_ready;
  release ftl_cpl_valid;
  release ftl_wr_tready;
  release ftl_rd_tvalid;
  release ftl_rd_pause_ready;
  release fw_awvalid;
  release fw_wvalid;
  release fw_arvalid;
  release fw_bready;
  release fw_rready;
  repeat (4) @(negedge clk);

  busy_before = $countones(clear_before_reset);
  $display("%0d handshake outputs high in the cycle before rst_n fell, %0d cycles with rst_n low",
           busy_before, reset_low_cycles - low_before);
  if (busy_before == 0) tb_fail("clear_rst_valids: no handshake output was high before the reset");
  if (reset_low_cycles - low_before < 8)
    tb_fail($sformatf("clear_rst_valids: the monitor saw %0d cycles of rst_n low, expected 8 or more",
                      reset_low_cycles - low_before));

  foreach (model.media_writers[i]) if (!model.media_writers[i].done) forget_media(model.media_writers[i]);
  model.reset();
  set_backpressure(100, 1'b0);
  rst_n <= 1'b1;
  @(posedge clk);
  fw.service_on = 1'b1;
  ep_msix_en <= 1'b0;
  bring_up(1, 32);
  traffic(1, 20, 8, 64'd20000);
  drain();
endtask

// FIRMWARE POSTS AT THE EDGE OF A CLEAR
// One post a trial, both AXI4-Lite channels offered together in A - 3 to A + 5 of its own CC.EN
// clear. A post taken up to A is dropped by the clear and leaves the result register at its
// reset value. One taken from A + 1 is rejected as stale, counted once and raised once.
localparam int CLEAR_EDGE_FIRST = -3;
localparam int CLEAR_EDGE_LAST = 5;
localparam int unsigned CLEAR_EDGE_LEAD = 10;  // cycles from ftl_abort_req seen to A
localparam int unsigned CLEAR_EDGE_BYTES = 512;
localparam bit [7:0] CLEAR_EDGE_OPCODE = 8'hC2;  // vendor admin, controller to host

// A vendor admin command that firmware pops and keeps; returns its handle
task automatic clear_edge_held(input string name, output unv_tb_cmd cmd, output bit [31:0] handle);
  bit [63:0] prp1;
  bit [63:0] prp2;
  bit [31:0] dword;
  bit arrived;
  cmd = new_cmd(0);
  model.build_prp(cmd, CLEAR_EDGE_BYTES, 0, 0, prp1, prp2);
  cmd.sqe = unv_tb_model::sqe_admin(CLEAR_EDGE_OPCODE, cmd.cid, 0, prp1, prp2,
                                    CLEAR_EDGE_BYTES / 4 - 1, 0);
  submit(cmd);
  fw.pop_mailbox(20000, arrived, handle);
  if (!arrived) begin
    tb_fail($sformatf("%s: the vendor command never reached the mailbox", name));
    return;
  end
  fw.read(FW_MBOX_SQE, dword);
  if (!handle[31] || dword != cmd.sqe[31:0])
    tb_fail($sformatf("%s: mailbox handle %h and SQE dword 0 %h, expected a valid handle and %h",
                      name, handle, dword, cmd.sqe[31:0]));
endtask

// Reads a result register with the bus claimed, again while it reads busy when told to
task automatic clear_edge_result(input bit [15:0] register, input bit poll_busy,
                                 output bit [31:0] value);
  longint unsigned ar_cycle;
  int unsigned polls = 0;
  bit busy;
  do begin
    fw.offer_read(register, ar_cycle, value);
    busy = register == FW_CPL_RESULT ? value[2] : value[0];
  end while (poll_busy && busy && ++polls < 200);
endtask

// CPL_RESULT reads 010b once rejected. XFER_STATUS must read bit 2 set and bit 0 clear, and
// bit 1 and the status field are left unchecked because the rejection gives them no value.
function automatic bit clear_edge_match(input bit transfer, input bit stale, input bit [31:0] value);
  if (!stale) return value == 32'd0;
  if (transfer) return value[2] && !value[0];
  return value[2:0] == 3'b010;
endfunction

task automatic clear_edge_trial(input bit transfer, input int offset);
  unv_tb_cmd cmd;
  bit [31:0] handle;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] early;
  bit [31:0] late;
  bit [31:0] other;
  bit [31:0] kinds[$];
  bit [31:0] values[$];
  bit [15:0] post_register;
  bit [15:0] result_register;
  bit [15:0] other_register;
  longint unsigned a;
  longint unsigned at;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned taken;
  longint unsigned start;
  int unsigned stale_events;
  bit stale;
  string expected;
  string post_name;
  string result_name;
  string other_name;
  string name;

  // names as strings, since Verilator pads a choice between two literals to the longer one
  post_name = "CPL_STATUS";
  result_name = "CPL_RESULT";
  other_name = "XFER_STATUS";
  if (transfer) begin
    post_name = "XFER_CTRL";
    result_name = "XFER_STATUS";
    other_name = "CPL_RESULT";
  end
  name = $sformatf("clear_post_edge, %s at A%s", post_name,
                   offset == 0 ? "" : $sformatf(" %s %0d", offset < 0 ? "-" : "+",
                                                offset < 0 ? -offset : offset));
  stale = offset >= 1;
  post_register = transfer ? FW_XFER_CTRL : FW_CPL_STATUS;
  result_register = transfer ? FW_XFER_STATUS : FW_CPL_RESULT;
  other_register = transfer ? FW_CPL_RESULT : FW_XFER_STATUS;
  if (!stale) expected = "00000000 (reset value)";
  else if (transfer) expected = "bit 2 set, bit 0 clear (rejected as stale)";
  else expected = "00000002 (rejected as stale)";

  // firmware keeps the command and loads the post
  fw.service_on = 1'b0;
  clear_claim();
  clear_release();
  clear_pop_events(kinds, values);
  kinds.delete();
  values.delete();
  clear_edge_held(name, cmd, handle);
  if (transfer) begin
    fw.write(FW_XFER_HANDLE, handle);
    fw.write(FW_XFER_TOTAL, CLEAR_EDGE_BYTES);
    fw.write(FW_XFER_OFFSET, 32'd0);
    fw.write(FW_XFER_LEN, CLEAR_EDGE_BYTES);
  end else begin
    fw.write(FW_CPL_HANDLE, handle);
    fw.write(FW_CPL_DW0, 32'd0);
    fw.write(FW_CPL_DW1, 32'd0);
  end
  fw.read(FW_ERR_COUNT, count_before);

  // CC.EN cleared, and the abort acknowledged in a cycle chosen here
  clear_arm();
  ftl.hold_abort_ack = 1'b1;
  bar0.write32(BAR0_CC, cc_value(1'b0));
  request_watch_from = bar0.last_write_cycle + 3;
  late_reads = 0;
  late_writes = 0;
  clear_claim();
  start = cycle;
  while (!ftl_abort_req && cycle - start < 200000) @(negedge clk);
  if (!ftl_abort_req) begin
    tb_fail($sformatf("%s: ftl_abort_req never rose", name));
    ftl.hold_abort_ack = 1'b0;
    clear_release();
    return;
  end
  a = cycle + CLEAR_EDGE_LEAD;
  // sign-extended first, because an int added to an unsigned longint is zero-extended
  at = a + longint'(offset);
  fork
    begin
      clear_wait_edge(a - 1, $sformatf("%s, abort acknowledge", name));
      ftl.hold_abort_ack = 1'b0;
    end
    begin
      clear_wait_edge(at, name);
      fw.offer_write(post_register, 32'd0, aw_cycle, w_cycle);
    end
  join
  taken = aw_cycle > w_cycle ? aw_cycle : w_cycle;

  // the result from A + 4 on
  if (cycle < a + 4) clear_wait_edge(a + 4, $sformatf("%s, early read", name));
  clear_edge_result(result_register, stale, early);
  clear_release();

  // the result again after the clear, with the count and the events
  while (cycle < a + CLEAR_AFTER + 16) @(posedge clk);
  wait_ready(1'b0, 20000);
  request_watch_from = 64'hFFFF_FFFF_FFFF_FFFF;
  fw.read(result_register, late);
  fw.read(other_register, other);
  fw.read(FW_ERR_COUNT, count_after);
  clear_pop_events(kinds, values);
  stale_events = 0;
  foreach (kinds[i]) if (kinds[i][7:0] == EVT_STALE) stale_events++;
  $display("%s: A in %0d (planned %0d), AW in A %s %0d, W in A %s %0d, result %h then %h, ERR_COUNT stale %0d to %0d, %0d EVT_STALE",
           name, clear_a, a, aw_cycle < a ? "-" : "+", aw_cycle < a ? a - aw_cycle : aw_cycle - a,
           w_cycle < a ? "-" : "+", w_cycle < a ? a - w_cycle : w_cycle - a, early, late,
           count_before[15:0], count_after[15:0], stale_events);

  // every check against the rule
  if (clear_a != a)
    tb_fail($sformatf("%s: abort acknowledged in cycle %0d, expected the chosen cycle %0d", name,
                      clear_a, a));
  if (taken != at)
    tb_fail($sformatf("%s: post offered in cycle %0d, expected taken there, seen AW in %0d and W in %0d",
                      name, at, aw_cycle, w_cycle));
  if (!clear_edge_match(transfer, stale, early))
    tb_fail($sformatf("%s: %s at A + 4 or later expected %s, seen %h", name,
                      result_name, expected, early));
  if (!clear_edge_match(transfer, stale, late))
    tb_fail($sformatf("%s: %s after the clear expected %s, seen %h", name,
                      result_name, expected, late));
  if (other != 0)
    tb_fail($sformatf("%s: %s after the clear expected 00000000 (reset value), seen %h", name,
                      other_name, other));
  if (count_after[15:0] - count_before[15:0] != 16'(stale))
    tb_fail($sformatf("%s: ERR_COUNT stale field expected to step by %0d, seen %0d to %0d", name,
                      stale, count_before[15:0], count_after[15:0]));
  if (stale_events != stale)
    tb_fail($sformatf("%s: expected %0d EVT_STALE, seen %0d", name, stale, stale_events));
  if (late_reads != 0 || late_writes != 0)
    tb_fail($sformatf("%s: expected no new host address from the fourth cycle after the CC write, seen %0d reads and %0d writes",
                      name, late_reads, late_writes));
  clear_check_monitor(name);

  // the host enables the controller again
  retire(cmd);
  host_forgets();
  fw.service_on = 1'b1;
  ep_msix_en <= 1'b0;
  bring_up(0);
endtask

task automatic test_clear_post_edge();
  unv_tb_cmd cmd;
  bring_up(0);
  for (int kind = 0; kind < 2; kind++)
    for (int offset = CLEAR_EDGE_FIRST; offset <= CLEAR_EDGE_LAST; offset++)
      clear_edge_trial(kind == 1, offset);
  identify(cmd, 1, 0);
  drain();
endtask

// SELECTION
function automatic bit is_clear_test(input string name);
  return name inside {"clear_bounds_cc", "clear_bounds_flr", "clear_bounds_nssr",
                      "clear_bounds_shutdown", "clear_stale_post", "clear_late_count",
                      "clear_walk_start", "clear_rst_valids", "clear_post_edge"};
endfunction

task automatic run_clear_test(input string name);
  case (name)
    "clear_bounds_cc": test_clear_bounds("cc");
    "clear_bounds_flr": test_clear_bounds("flr");
    "clear_bounds_nssr": test_clear_bounds("nssr");
    "clear_bounds_shutdown": test_clear_bounds_shutdown();
    "clear_stale_post": test_clear_stale_post();
    "clear_late_count": test_clear_late_count();
    "clear_walk_start": test_clear_walk_start();
    "clear_rst_valids": test_clear_rst_valids();
    "clear_post_edge": test_clear_post_edge();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
