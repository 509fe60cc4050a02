// EVENT RECORD AND READ PACKET LENGTH

// Host write responses seen on the bus, for the event tests
int unsigned event_b_errors = 0;
int unsigned event_b_held = 0;  // cycles a B response waited for BREADY

always @(posedge clk) begin
  if (rst_n && host_bvalid && host_bready && host_bresp[1]) event_b_errors++;
  if (rst_n && host_bvalid && !host_bready) event_b_held++;
end

// Address of the last host write answered with an error, from the bus. One write ID, so every
// B response answers the oldest write.
bit [HADDR_W-1:0] event_write_addr[$];
bit [HADDR_W-1:0] event_error_addr = '0;

always @(posedge clk) begin
  if (!rst_n) begin
    event_write_addr.delete();
  end else begin
    if (host_awvalid && host_awready) event_write_addr.push_back(host_awaddr);
    if (host_bvalid && host_bready && event_write_addr.size() != 0) begin
      if (host_bresp[1]) event_error_addr = event_write_addr[0];
      void'(event_write_addr.pop_front());
    end
  end
end

// Every host write error is counted, and an event that does not fit in the FIFO is counted
// as dropped: more errors than unv_dma's four places and the FIFO's 16 entries
task automatic test_event_overflow();
  unv_tb_cmd cmds[$];
  unv_tb_cmd cmd;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] status;
  bit [31:0] error_addr_low;
  bit [63:0] error_first;
  bit [63:0] error_last;
  int unsigned errors;
  int unsigned kept;
  bring_up(1, 64);
  traffic(1, 8, 4, 64'd100);
  drain();

  // firmware stops reading events once the FIFO is empty
  wait_cycles(2000);
  fw.service_on = 1'b0;
  wait_cycles(500);
  fw.read(FW_EVT_STATUS, status);
  if (status != 0) tb_fail($sformatf("EVT_STATUS reads %h before the errors, expected 0", status));
  fw.read(FW_ERR_COUNT, count_before);

  // four 16 KiB reads into host buffers that answer every write with SLVERR
  errors = event_b_errors;
  error_first = '1;
  error_last = '0;
  for (int index = 0; index < 4; index++) begin
    io(cmd, OPC_READ, 1, 1, 64'd5000 + 64 * index, 32, 0, 0, 1'b0);
    foreach (cmd.ranges[i]) begin
      host.write_error_first.push_back(cmd.ranges[i].addr);
      host.write_error_last.push_back(cmd.ranges[i].addr + cmd.ranges[i].length - 1);
      if (cmd.ranges[i].addr < error_first) error_first = cmd.ranges[i].addr;
      if (cmd.ranges[i].addr + cmd.ranges[i].length - 1 > error_last)
        error_last = cmd.ranges[i].addr + cmd.ranges[i].length - 1;
    end
    // the data reached the host model, so the read still checks
    cmds.push_back(cmd);
  end
  ring_sq(1);
  foreach (cmds[i]) wait_done(cmds[i]);
  wait_cycles(200);
  errors = event_b_errors - errors;
  $display("[%0d] %0d host write errors, B held back for %0d cycles", cycle, errors, event_b_held);
  if (errors <= 16) tb_fail($sformatf("only %0d host write errors, too few to overflow", errors));

  // every error counted, 16 kept and the rest counted as dropped
  fw.read(FW_ERR_COUNT, count_after);
  if (16'(count_after[31:16] - count_before[31:16]) != 16'(errors))
    tb_fail($sformatf("ERR_COUNT counted %0d host write errors, %0d were answered",
                      16'(count_after[31:16] - count_before[31:16]), errors));
  fw.read(FW_ERR_ADDR_LO, error_addr_low);
  if (error_addr_low < error_first[31:0] || error_addr_low > error_last[31:0])
    tb_fail($sformatf("ERR_ADDR_LO reads %h, outside the failing buffers", error_addr_low));
  fw.read(FW_EVT_STATUS, status);
  kept = errors < 16 ? errors : 16;
  if (status[15:0] != kept || !status[31] || status[30:16] != errors - kept)
    tb_fail($sformatf("EVT_STATUS reads %h, expected %0d events, %0d dropped and overflow",
                      status, kept, errors - kept));

  // the kept events are the first errors, with their addresses
  for (int index = 0; index < kept; index++) begin
    bit [31:0] kind;
    bit [31:0] value;
    fw.write(FW_EVT_POP, 32'd1);
    fw.read(FW_EVT_DATA0, kind);
    fw.read(FW_EVT_DATA1, value);
    if (!kind[31] || kind[7:0] != EVT_HWRITE_ERR)
      tb_fail($sformatf("event %0d: DATA0 %h, expected a valid EVT_HWRITE_ERR", index, kind));
    else if (value < error_first[31:0] || value > error_last[31:0])
      tb_fail($sformatf("event %0d: address %h outside the failing buffers", index, value));
  end
  fw.read(FW_EVT_STATUS, status);
  if (status[15:0] != 0 || !status[31])
    tb_fail($sformatf("EVT_STATUS reads %h after the pops, expected no events and overflow", status));

  // writing 1 to bit 31 clears the flag and the count
  fw.write(FW_EVT_STATUS, 32'h8000_0000);
  fw.read(FW_EVT_STATUS, status);
  if (status != 0) tb_fail($sformatf("EVT_STATUS reads %h after the clear, expected 0", status));

  host.write_error_first.delete();
  host.write_error_last.delete();
  fw.service_on = 1'b1;
  traffic(1, 16, 8, 64'd6000);
  drain();
endtask

// A read packet of the wrong length ends its command with Internal Error, the error log holds
// the packet's first LBA, and the reads after it are not disturbed. beats is negative for a
// short packet and positive for a long one.
task automatic test_ftl_packet_length(input int beats);
  unv_tb_cmd bad;
  unv_tb_cmd next;
  unv_tb_cmd cmd;
  bit [31:0] status;
  bit [31:0] status_loc;
  bit [31:0] lba_low;
  bit [31:0] lba_high;
  bit [31:0] id;
  bring_up(1, 64);

  // the second of three units of a 24-block read is cut or extended, and a read of another
  // tag follows it on the stream
  ftl.cut_lba = 64'd3008;
  ftl.cut_beats = beats;
  io(bad, OPC_READ, 1, 1, 64'd3000, 24, 0, 0, 1'b0);
  model.controller_error(bad, SCT_GENERIC, SC_INTERNAL_ERROR);
  io(next, OPC_READ, 1, 1, 64'd4000, 16, 0, 0, 1'b0);
  ring_sq(1);
  wait_done(bad);
  wait_done(next);
  if (ftl.cut_packets != 1)
    tb_fail($sformatf("the FTL model changed %0d packets, expected 1", ftl.cut_packets));
  ftl.cut_beats = 0;

  // one error log entry, at the wrong packet's first block
  fw.read(FW_ERRLOG_STATUS, status);
  if (status[4:0] != 1) tb_fail($sformatf("ERRLOG_STATUS reads %h, expected one entry", status));
  fw.write(FW_ERRLOG_POP, 32'd1);
  wait_cycles(20);
  fw.read(FW_ERRLOG_ID, id);
  fw.read(FW_ERRLOG_STATUS_LOC, status_loc);
  fw.read(FW_ERRLOG_LBA_LO, lba_low);
  fw.read(FW_ERRLOG_LBA_HI, lba_high);
  if (id != {1'b1, 7'd0, 8'(bad.sqid), bad.cid})
    tb_fail($sformatf("error log entry: ID %h, expected SQ %0d CID %h", id, bad.sqid, bad.cid));
  if (status_loc != {16'hFFFF, 1'b0, bad.status})
    tb_fail($sformatf("error log entry: status and location %h, expected %h", status_loc,
                      {16'hFFFF, 1'b0, bad.status}));
  if ({lba_high, lba_low} != 64'd3008)
    tb_fail($sformatf("error log entry: LBA %0d, expected 3008", {lba_high, lba_low}));

  // the stream carries on
  io(cmd, OPC_READ, 1, 1, 64'd3000, 24);
  wait_done(cmd);
  traffic(1, 16, 8, 64'd5000);
  drain();
endtask

// A host write error far above 4 GiB: ERR_ADDR_LO and ERR_ADDR_HI hold the whole address of
// the last one
task automatic test_error_address();
  unv_tb_cmd cmd;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] low;
  bit [31:0] high;
  bring_up(1, 64);
  fw.read(FW_ERR_ADDR_LO, low);
  fw.read(FW_ERR_ADDR_HI, high);
  if ({high, low} != 0) tb_fail($sformatf("ERR_ADDR reads %h_%h before any error", high, low));
  fw.read(FW_ERR_COUNT, count_before);

  model.next_page = 64'h0000_0C15_497E_7000;
  io(cmd, OPC_READ, 1, 1, 64'd7000, 8, 0, 0, 1'b0);
  foreach (cmd.ranges[i]) begin
    host.write_error_first.push_back(cmd.ranges[i].addr);
    host.write_error_last.push_back(cmd.ranges[i].addr + cmd.ranges[i].length - 1);
  end
  ring_sq(1);
  wait_done(cmd);
  wait_cycles(200);

  fw.read(FW_ERR_COUNT, count_after);
  if (count_after[31:16] == count_before[31:16]) tb_fail("no host write error was counted");
  fw.read(FW_ERR_ADDR_LO, low);
  fw.read(FW_ERR_ADDR_HI, high);
  $display("[%0d] ERR_ADDR %h_%h, last error on the bus at %h", cycle, high, low,
           event_error_addr);
  if ({high, low} != event_error_addr || high != 32'h0000_0C15)
    tb_fail($sformatf("ERR_ADDR reads %h_%h, the last host write error was at %h", high, low,
                      event_error_addr));

  host.write_error_first.delete();
  host.write_error_last.delete();
  traffic(1, 8, 4, 64'd8000);
  drain();
endtask

function automatic bit is_event_test(input string name);
  return name inside {"event_overflow", "ftl_short_packet", "ftl_long_packet", "error_address"};
endfunction

task automatic run_event_test(input string name);
  $display("test %s, seed %0d", name, seed);
  case (name)
    "event_overflow": test_event_overflow();
    "error_address": test_error_address();
    "ftl_short_packet": test_ftl_packet_length(-37);
    "ftl_long_packet": test_ftl_packet_length(21);
    default: tb_fail($sformatf("unknown event test %s", name));
  endcase
endtask
