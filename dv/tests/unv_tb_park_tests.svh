// Top-level tests of the issue stage's wait list.

localparam int unsigned PARK_WINDOW = 20000;  // cycles the pair is held, and traffic counted
localparam int unsigned PARK_RATE_PCT = 95;  // traffic beside the pair, against the run without it
localparam int unsigned PARK_DEPTH = 8;  // commands outstanding on each traffic SQ

// 4 KiB reads and writes on SQs 2 and 3 with PARK_DEPTH commands outstanding on each, for a
// number of cycles, counting the CQEs in that window. Reads and writes use separate LBAs.
// The commands still outstanding at the end are left in live.
task automatic park_traffic(input longint unsigned cycles, input bit [63:0] base,
                            output int unsigned completed, ref unv_tb_cmd live[$]);
  longint unsigned start;
  int unsigned serial;
  completed = 0;
  serial = 0;
  start = cycle;
  while (cycle - start < cycles) begin
    for (int i = live.size() - 1; i >= 0; i--)
      if (live[i].done) begin
        completed++;
        live.delete(i);
      end
    while (live.size() < 2 * PARK_DEPTH) begin
      unv_tb_cmd cmd;
      bit is_write;
      is_write = serial[1];
      io(cmd, is_write ? OPC_WRITE : OPC_READ, 2 + serial % 2, 1,
         base + (is_write ? 64'd4096 : 64'd0) + 64'd8 * (serial % 256), 8);
      live.push_back(cmd);
      serial++;
    end
    @(posedge clk);
  end
endtask

// A fused pair whose Compare waits for a write that the FTL holds for PARK_WINDOW cycles,
// while other SQs' 4 KiB reads and writes must complete at the rate they had without it
task automatic test_park_hol();
  unv_tb_cmd blocker;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  int unsigned alone;
  int unsigned beside;
  longint unsigned start;
  longint unsigned held_from;
  longint unsigned compare_issue;
  unv_tb_cmd live[$];
  bring_up(3, 64);

  park_traffic(PARK_WINDOW, 64'd200000, alone, live);
  foreach (live[i]) wait_done(live[i]);
  live.delete();

  start = cycle;
  ftl.hold_nsid = 1;
  ftl.hold_first = 64'd1000;
  ftl.hold_last = 64'd1000;
  ftl.hold_range = 1'b1;
  io(blocker, OPC_WRITE, 1, 1, 64'd1000, 8);
  while (ftl_command_after(64'd1000, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, 64'd1000, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, 64'd1000, 8);
  submit(compare, 1'b0);
  submit(write);
  write_landed(write);
  held_from = cycle;

  park_traffic(PARK_WINDOW, 64'd200000, beside, live);
  if (ftl_command_after(64'd1000, FTL_COMPARE, start) >= 0)
    tb_fail("the Compare reached the FTL while the write before it was held");
  $display("MEASURE park_hol pair held %0d cycles; CQEs in %0d cycles on SQs 2 and 3: %0d alone, %0d beside the pair",
           cycle - held_from, PARK_WINDOW, alone, beside);
  if (beside * 100 < alone * PARK_RATE_PCT)
    tb_fail($sformatf("traffic beside the waiting pair completed %0d CQEs against %0d alone (below %0d %%)",
                      beside, alone, PARK_RATE_PCT));

  ftl.hold_range = 1'b0;
  foreach (live[i]) wait_done(live[i]);
  wait_done(blocker);
  wait_done(compare);
  wait_done(write);
  compare_issue = ftl_issue_cycle(64'd1000, FTL_COMPARE, start);
  if (compare_issue < ftl_completion_after(ftl_log_tag[ftl_command_after(64'd1000, FTL_WRITE, start)], start))
    tb_fail("the Compare was issued before the write ahead of it completed");
  drain();
endtask

// DR-13: two fused pairs and a plain write on one range from three SQs, behind a write that
// the FTL holds. Both Compares are built against the held write's data, so exactly one may
// match, and the plain write lands after the winning pair's Write.
task automatic test_park_two_pairs();
  unv_tb_cmd cmd;
  unv_tb_cmd blocker;
  unv_tb_cmd later;
  unv_tb_cmd compare[2];
  unv_tb_cmd write[2];
  bit [63:0] base;
  longint unsigned start;
  int winner;
  bring_up(3, 16);
  base = 64'd5000;
  io(cmd, OPC_WRITE, 3, 1, base, 8);
  wait_done(cmd);

  start = cycle;
  ftl.hold_nsid = 1;
  ftl.hold_first = base;
  ftl.hold_last = base;
  ftl.hold_range = 1'b1;
  io(blocker, OPC_WRITE, 3, 1, base, 8);
  while (ftl_command_after(base, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  for (int unsigned pair = 0; pair < 2; pair++) begin
    fused_half(compare[pair], 1 + pair, OPC_COMPARE, 2'b01, 1, base, 8);
    fused_half(write[pair], 1 + pair, OPC_WRITE, 2'b10, 1, base, 8);
    compare[pair].status_mask = '0;
    write[pair].status_mask = '0;
    submit(compare[pair], 1'b0);
    submit(write[pair], 1'b0);
  end
  fork
    ring_sq(1);
    ring_sq(2);
  join
  wait_cycles(500);
  io(later, OPC_WRITE, 3, 1, base + 2, 2);
  wait_cycles(3000);
  if (ftl_command_after(base, FTL_COMPARE, start) >= 0)
    tb_fail("a Compare reached the FTL while the write before it was held");
  if (ftl_command_after(base + 2, FTL_WRITE, start) >= 0)
    tb_fail("the plain write passed the pairs ahead of it");

  ftl.hold_range = 1'b0;
  wait_done(blocker);
  wait_done(later);
  for (int unsigned pair = 0; pair < 2; pair++) begin
    wait_done(compare[pair]);
    wait_done(write[pair]);
  end

  winner = -1;
  for (int unsigned pair = 0; pair < 2; pair++) begin
    bit [14:0] compare_status;
    bit [14:0] write_status;
    compare_status = cqe_status(compare[pair]);
    write_status = cqe_status(write[pair]);
    if (compare_status == 0 && write_status == 0) begin
      if (winner >= 0) tb_fail("both Compares matched the held write's data");
      winner = pair;
    end else if (compare_status != status_of(SCT_MEDIA, SC_COMPARE_FAIL) ||
                 write_status != status_of(SCT_GENERIC, SC_FUSED_FAILED))
      tb_fail($sformatf("pair %0d: Compare %s and Write %s, expected 2/85h and 0/09h for the pair that lost",
                        pair, status_text(compare_status), status_text(write_status)));
  end
  if (winner < 0) begin
    tb_fail("neither Compare matched the held write's data");
  end else begin
    int winner_write;
    int loser_compare;
    longint unsigned winner_done;
    write_landed(write[winner]);
    write_landed(later);
    winner_write = ftl_command_after(base, FTL_WRITE, ftl_issue_cycle(base, FTL_COMPARE, start));
    loser_compare = ftl_command_after(base, FTL_COMPARE, ftl_issue_cycle(base, FTL_COMPARE, start));
    if (winner_write < 0 || loser_compare < 0) begin
      tb_fail("the winning Write or the losing Compare never reached the FTL");
    end else begin
      winner_done = ftl_completion_after(ftl_log_tag[winner_write], ftl_log_cycle[winner_write]);
      if (ftl_log_cycle[loser_compare] < winner_done)
        tb_fail("the losing Compare was issued before the winning Write completed");
      if (ftl_issue_cycle(base + 2, FTL_WRITE, start) < winner_done)
        tb_fail("the plain write was issued before the winning Write completed");
    end
  end
  drain();
endtask

// DR-18: an Abort of a Write parked on a held range, and of a fused Compare parked while it
// waits for the write before it
task automatic test_park_abort();
  unv_tb_cmd blocker;
  unv_tb_cmd parked;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd abort_write;
  unv_tb_cmd abort_compare;
  bit [63:0] base;
  longint unsigned start;
  bring_up(3, 16);
  base = 64'd7000;
  start = cycle;
  ftl.hold_nsid = 1;
  ftl.hold_first = base;
  ftl.hold_last = base;
  ftl.hold_range = 1'b1;
  io(blocker, OPC_WRITE, 3, 1, base, 8);
  while (ftl_command_after(base, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, base, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, base, 8);
  compare.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  write.status = status_of(SCT_GENERIC, SC_FUSED_FAILED);
  submit(compare, 1'b0);
  submit(write);
  wait_cycles(300);
  io(parked, OPC_WRITE, 2, 1, base + 4, 4);
  parked.status = status_of(SCT_GENERIC, SC_ABORT_REQUESTED);
  forget_media(parked);
  wait_cycles(500);

  abort_command(abort_write, 2, parked.cid, 32'd0);
  wait_done(abort_write, 5000);
  wait_done(parked, 5000);
  abort_command(abort_compare, 1, compare.cid, 32'd0);
  wait_done(abort_compare, 5000);
  wait_done(compare, 5000);
  wait_done(write, 5000);

  ftl.hold_range = 1'b0;
  wait_done(blocker);
  drain();
  if (ftl_command_after(base, FTL_COMPARE, start) >= 0) tb_fail("the aborted Compare reached the FTL");
  if (ftl_command_after(base + 4, FTL_WRITE, start) >= 0) tb_fail("the aborted Write reached the FTL");
  if (ftl_command_after(base, FTL_WRITE, ftl_issue_cycle(base, FTL_WRITE, start)) >= 0)
    tb_fail("the Write of the aborted pair reached the FTL");
endtask

// DR-14: at arbitration burst 1, pair 0 holds a range while the FTL holds its Write. Pair 1's
// Compare on that range is fetched, then more writes over the range from another SQ than the
// wait list holds, and pair 1's Write only after them. A third pair elsewhere comes later.
// Every command must complete once the FTL lets go. Pair 1's outcome depends on the writes
// ahead of it, so it is checked for consistency only, and the range's media is not checked.
localparam int unsigned PARK_LIST = 8;

task automatic test_park_full_list();
  unv_tb_cmd cmd;
  unv_tb_cmd compare[3];
  unv_tb_cmd write[3];
  unv_tb_cmd writes[2 * PARK_LIST];
  bit [63:0] base;
  longint unsigned start;
  int unsigned most_parked;
  bring_up(3, 64);
  fw.write(FW_FEAT_ARB, 32'd0);
  base = 64'd11000;
  io(cmd, OPC_WRITE, 1, 1, base, 16);
  wait_done(cmd);

  start = cycle;
  ftl.hold_nsid = 1;
  ftl.hold_first = base;
  ftl.hold_last = base;
  ftl.hold_range = 1'b1;
  fused_half(compare[0], 1, OPC_COMPARE, 2'b01, 1, base, 8);
  fused_half(write[0], 1, OPC_WRITE, 2'b10, 1, base, 8);
  submit(compare[0], 1'b0);
  submit(write[0]);
  while (ftl_command_after(base, FTL_WRITE, start) < 0 && cycle - start < 20000) @(posedge clk);
  write_landed(write[0]);

  fused_half(compare[1], 3, OPC_COMPARE, 2'b01, 1, base, 8);
  fused_half(write[1], 3, OPC_WRITE, 2'b10, 1, base, 8);
  compare[1].status_mask = '0;
  write[1].status_mask = '0;
  submit(compare[1]);
  for (int unsigned i = 0; i < 2 * PARK_LIST; i++)
    io(writes[i], OPC_WRITE, 2, 1, base + 64'(1 + i % 4), 4);
  most_parked = 0;
  for (int unsigned step = 0; step < 5000; step++) begin
    @(posedge clk);
    // The netlist of the gate-level tests keeps no names inside the units
`ifndef UNV_GATES
    if (dut.u_cmd.u_decode.u_issue.u_wait.used > most_parked)
      most_parked = dut.u_cmd.u_decode.u_issue.u_wait.used;
`endif
    if (step == 1000) submit(write[1]);
    if (step == 2000) begin
      fused_half(compare[2], 3, OPC_COMPARE, 2'b01, 1, base + 64'd4000, 8);
      fused_half(write[2], 3, OPC_WRITE, 2'b10, 1, base + 64'd4000, 8);
      submit(compare[2], 1'b0);
      submit(write[2]);
      write_landed(write[2]);
    end
  end
  $display("MEASURE park_full_list wait list entries used at most: %0d of %0d", most_parked,
           PARK_LIST);
  if (most_parked < PARK_LIST) tb_fail("the wait list never filled");
  if (write[0].done || ftl_command_after(base + 64'd1, FTL_WRITE, start) >= 0)
    tb_fail("a write over the held range passed pair 0's Write");

  ftl.hold_range = 1'b0;
  for (int unsigned pair = 0; pair < 3; pair++) begin
    wait_done(compare[pair], 50000);
    wait_done(write[pair], 50000);
  end
  foreach (writes[i]) wait_done(writes[i], 50000);
  $display("MEASURE park_full_list every command completed %0d cycles after the first submission",
           cycle - start);

  begin
    bit [14:0] compare_status;
    bit [14:0] write_status;
    compare_status = cqe_status(compare[1]);
    write_status = cqe_status(write[1]);
    if (!((compare_status == 0 && write_status == 0) ||
          (compare_status == status_of(SCT_MEDIA, SC_COMPARE_FAIL) &&
           write_status == status_of(SCT_GENERIC, SC_FUSED_FAILED))))
      tb_fail($sformatf("pair 1: Compare %s and Write %s", status_text(compare_status),
                        status_text(write_status)));
  end
  for (int unsigned i = 1; i < 4; i++)
    if (ftl_issue_cycle(base + 64'(1 + i), FTL_WRITE, start) <
        ftl_issue_cycle(base + 64'(i), FTL_WRITE, start))
      tb_fail("overlapping writes of one SQ reached the FTL out of order");
  forget_range(1, base, 16);
  drain();
endtask

// An Abort whose SQ keeps commands unfetched behind a full CQ completes as not aborted at its
// time-out, and the named command runs when it is fetched later
localparam int unsigned PARK_ABORT_TIMEOUT = 65536;

task automatic test_park_abort_timeout();
  unv_tb_cmd cmd;
  unv_tb_cmd target;
  unv_tb_cmd abort;
  longint unsigned start;
  bring_up(2, 16);
  reap_hold[2] = 1'b1;
  for (int i = 0; i < 15; i++) io(cmd, OPC_READ, 2, 1, 64'd100 + i, 1);
  wait_cycles(3000);
  io(target, OPC_WRITE, 2, 1, 64'd200, 8);
  wait_cycles(200);
  if (fetched_slots(2) == 16) tb_fail("the target was fetched although its CQ was full");
  start = cycle;
  abort_command(abort, 2, target.cid, 32'd1);
  while (!abort.done && cycle - start < PARK_ABORT_TIMEOUT + 2000) @(posedge clk);
  $display("MEASURE park_abort_timeout Abort CQE %0d cycles after its submission", cycle - start);
  if (!abort.done) tb_fail("the Abort did not complete after its time-out");
  else if (cycle - start < PARK_ABORT_TIMEOUT)
    tb_fail($sformatf("the Abort completed after %0d cycles, before its time-out", cycle - start));
  reap_hold[2] = 1'b0;
  wait_done(target);
  drain();
endtask

// CC.SHN set while a fused first half waits and its second half has been requested from the
// host but not yet returned: the pair runs. A lone first half on another SQ completes with
// 0/0Ah, and the shutdown finishes.
task automatic test_park_shutdown_fused();
  unv_tb_cmd cmd;
  unv_tb_cmd compare;
  unv_tb_cmd write;
  unv_tb_cmd lone;
  bit [31:0] csts;
  bit [63:0] base;
  longint unsigned start;
  bring_up(2, 16);
  base = 64'd13000;
  io(cmd, OPC_WRITE, 1, 1, base, 8);
  wait_done(cmd);
  fused_half(compare, 1, OPC_COMPARE, 2'b01, 1, base, 8);
  fused_half(write, 1, OPC_WRITE, 2'b10, 1, base, 8);
  fused_half(lone, 2, OPC_COMPARE, 2'b01, 1, base + 64'd64, 8);
  lone.status = status_of(SCT_GENERIC, SC_FUSED_MISSING);
  submit(compare);
  submit(lone);
  wait_cycles(1000);
  if (compare.done || lone.done) tb_fail("a first half completed before its shutdown");

  host.read_latency_min = 3000;
  host.read_latency_max = 3000;
  start = cycle;
  submit(write);
  while (model.sq[1].slot_state[write.slot] != 2 && cycle - start < 2000) @(posedge clk);
  if (model.sq[1].slot_state[write.slot] != 2) tb_fail("the second half was not requested");
  bar0.write32(BAR0_CC, cc_value(1'b1, 2'b01));
  wait_shutdown_done(csts, 400000);
  $display("MEASURE park_shutdown_fused SHST 10b %0d cycles after the second half's request",
           cycle - start);
  if (!compare.done || !write.done || !lone.done)
    tb_fail("a half not completed when SHST reached 10b");
  write_landed(write);
  host.read_latency_min = 2;
  host.read_latency_max = 2;
endtask

// TEST SELECTION
function automatic bit is_park_test(input string name);
  return name inside {"park_hol", "park_two_pairs", "park_full_list", "park_abort",
                      "park_abort_timeout", "park_shutdown_fused"};
endfunction

task automatic run_park_test(input string name);
  $display("test %s, seed %0d", name, seed);
  case (name)
    "park_hol": test_park_hol();
    "park_two_pairs": test_park_two_pairs();
    "park_full_list": test_park_full_list();
    "park_abort": test_park_abort();
    "park_abort_timeout": test_park_abort_timeout();
    "park_shutdown_fused": test_park_shutdown_fused();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
