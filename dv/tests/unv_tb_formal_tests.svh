// Top-level tests taken from the counterexamples of the doorbell model

// Doorbell model 1 to 3: CQ head doorbells to one CQ in one FIXED BAR0 burst, a head that
// releases one CQE, then GAP beats without strobes, then the old head, which moves the head
// back and must be rejected. BAR0 takes a beat only once the doorbell before it has left, so
// the two reach the doorbell unit three or more cycles apart and the second is looked up right
// after the first one's head is written. The forwards of the doorbell model need one or two
// cycles and are not reached from here.
task automatic test_formal_cq_head_forward();
  localparam int unsigned Gaps = 4;
  unv_tb_cmd cmd;
  bit [31:0] address;
  int unsigned events;
  int unsigned rejected;
  bring_up(1, 16);
  reap_hold[1] = 1'b1;
  for (int unsigned i = 0; i < 8; i++) io(cmd, OPC_READ, 1, 1, 64'(i), 1);
  wait_done(cmd);
  while (model.reaped[1].size() < 8) @(posedge clk);

  address = 32'h1000 + 3 * (4 << model.dstrd);
  events = fw.event_kinds.size();
  bar0.burst_fixed = 1'b1;
  for (int unsigned gap = 0; gap < Gaps; gap++) begin
    bit [63:0] data[$];
    bit [7:0] strobes[$];
    bit [1:0] response;
    int unsigned old_head;
    int unsigned new_head;
    old_head = model.cq[1].head;
    new_head = (old_head + 1) % model.cq[1].entries;
    data.push_back(address[2] ? {32'(new_head), 32'h0} : 64'(new_head));
    strobes.push_back(address[2] ? 8'hF0 : 8'h0F);
    repeat (gap) begin
      data.push_back('0);
      strobes.push_back(8'h00);
    end
    data.push_back(address[2] ? {32'(old_head), 32'h0} : 64'(old_head));
    strobes.push_back(address[2] ? 8'hF0 : 8'h0F);
    bar0.write_burst({address[31:3], 3'b000}, data, strobes, 3'd3, response);
    if (response != 2'b00) tb_fail($sformatf("CQ head burst with gap %0d: response %0d", gap, response));
    void'(model.reaped[1].pop_front());
    model.cq[1].head = new_head;
    wait_cycles(200);
  end
  bar0.burst_fixed = 1'b0;
  wait_cycles(2000);

  rejected = 0;
  for (int unsigned i = events; i < fw.event_kinds.size(); i++)
    if (fw.event_kinds[i][7:0] == EVT_DB_CQ_HEAD && fw.event_kinds[i][15:8] == 8'd1) rejected++;
  if (rejected != Gaps)
    tb_fail($sformatf("%0d of %0d CQ head doorbells that moved the head back were rejected",
                      rejected, Gaps));

  reap_hold[1] = 1'b0;
  traffic(1, 12, 4);
  drain();
endtask

// SELECTION
function automatic bit is_formal_test(input string name);
  return name inside {"formal_cq_head_forward"};
endfunction

task automatic run_formal_test(input string name);
  $display("test %s, seed %0d", name, seed);
  case (name)
    "formal_cq_head_forward": test_formal_cq_head_forward();
    default: tb_fail($sformatf("unknown test %s", name));
  endcase
endtask
