// FORCE UNIT ACCESS
// Reads and writes with and without FUA (CDW12 bit 30), each checked at the FTL command port.

localparam int unsigned FUA_BIT = 384 + 30;

bit [63:0] fua_log_slba[$];
bit fua_log_set[$];

always @(posedge clk)
  if (rst_n && ftl_cmd_valid && ftl_cmd_ready) begin
    fua_log_slba.push_back(ftl_cmd_slba);
    fua_log_set.push_back(ftl_cmd_fua);
  end

// The io() steps for a read or write, with FUA set as asked
task automatic io_fua(output unv_tb_cmd cmd, input bit [7:0] opcode, input bit [63:0] slba,
                      input int unsigned blocks, input bit fua);
  bit [63:0] prp1;
  bit [63:0] prp2;
  cmd = new_cmd(1);
  model.build_prp(cmd, blocks * 512, 0, 0, prp1, prp2);
  if (opcode == OPC_WRITE)
    foreach (cmd.ranges[i])
      for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++)
        model.host.write8(cmd.ranges[i].addr + offset, 8'($urandom));
  if (opcode == OPC_READ) model.poison(cmd);
  cmd.sqe = unv_tb_model::sqe_io(opcode, cmd.cid, 1, prp1, prp2, slba, 16'(blocks - 1));
  cmd.sqe[FUA_BIT] = fua;
  model.predict_io(cmd);
  submit(cmd);
endtask

task automatic test_fua();
  unv_tb_cmd cmd;
  int unsigned checked;
  bring_up(1);
  fua_log_slba.delete();
  fua_log_set.delete();

  // FUA commands on LBAs 2000 and up, the others on 3000 and up
  for (int pass = 0; pass < 2; pass++) begin
    bit [7:0] opcode;
    opcode = (pass == 0) ? OPC_WRITE : OPC_READ;
    for (int index = 0; index < 4; index++) begin
      io_fua(cmd, opcode, 64'd2000 + 16 * index, 1 + 3 * index, 1'b1);
      io_fua(cmd, opcode, 64'd3000 + 16 * index, 1 + 3 * index, 1'b0);
    end
    drain();
  end

  checked = 0;
  foreach (fua_log_slba[i]) begin
    bit expected;
    if (fua_log_slba[i] < 64'd2000 || fua_log_slba[i] >= 64'd3100) continue;
    expected = fua_log_slba[i] < 64'd3000;
    checked++;
    if (fua_log_set[i] != expected)
      tb_fail($sformatf("FTL command at LBA %0d has FUA %b, the SQE had %b", fua_log_slba[i],
                        fua_log_set[i], expected));
  end
  if (checked != 16)
    tb_fail($sformatf("%0d FTL commands seen on the FUA test's LBAs, expected 16", checked));
endtask

// TEST SELECTION
function automatic bit is_fua_test(input string name);
  return name inside {"fua"};
endfunction

task automatic run_fua_test(input string name);
  case (name)
    "fua": test_fua();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
