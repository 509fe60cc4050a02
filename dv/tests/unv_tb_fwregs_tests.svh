// FIRMWARE REGISTER READS
// The registers firmware writes or mirrors, read back over the firmware slave.

task automatic check_fw_read(input bit [15:0] addr, input string name, input bit [31:0] expected);
  bit [31:0] value;
  fw.read(addr, value);
  if (value !== expected)
    tb_fail($sformatf("firmware %s reads %h, expected %h", name, value, expected));
endtask

task automatic test_fw_register_reads();
  bit [31:0] cc;
  bit [31:0] csts;
  bring_up(1);
  traffic(1, 8);
  drain();

  // IRQ_ENABLE and CTRL
  check_fw_read(FW_IRQ_ENABLE, "IRQ_ENABLE", (1 << FW_IRQ_MBOX) | (1 << FW_IRQ_EVENT));
  fw.write(FW_IRQ_ENABLE, 32'd0);
  check_fw_read(FW_IRQ_ENABLE, "IRQ_ENABLE", 32'd0);
  fw.write(FW_IRQ_ENABLE, (1 << FW_IRQ_MBOX) | (1 << FW_IRQ_EVENT));
  check_fw_read(FW_CTRL, "CTRL", 32'd0);

  // CC and CSTS images
  bar0.read32(BAR0_CC, cc);
  bar0.read32(BAR0_CSTS, csts);
  check_fw_read(FW_CC_MIRROR, "CC_MIRROR", cc);
  check_fw_read(FW_CSTS_MIRROR, "CSTS_MIRROR", csts);

  // Completion registers hold what was written until the status write posts them
  fw.write(FW_CPL_HANDLE, 32'h0001_0203);
  fw.write(FW_CPL_DW0, 32'hA5A5_0F0F);
  fw.write(FW_CPL_DW1, 32'h5A5A_F0F0);
  check_fw_read(FW_CPL_HANDLE, "CPL_HANDLE", 32'h0001_0203);
  check_fw_read(FW_CPL_DW0, "CPL_DW0", 32'hA5A5_0F0F);
  check_fw_read(FW_CPL_DW1, "CPL_DW1", 32'h5A5A_F0F0);

  traffic(1, 8, 8, 64'd4096);
  drain();
endtask

// Byte writes to FEAT_ARB and to the firmware window each change only their own byte
task automatic test_fw_byte_writes();
  bit [31:0] arb;
  bit [31:0] expected;
  bring_up(1);

  fw.read(FW_FEAT_ARB, arb);
  expected = arb;
  for (int lane = 0; lane < 4; lane++) begin
    bit [31:0] value;
    value = 32'h0101_0101 * (8'h10 + 8'(lane)) & 32'h07FF_FFFF;
    fw.write(FW_FEAT_ARB, value, 4'(1 << lane));
    expected[8*lane+:8] = value[8*lane+:8];
    if (lane == 0) expected[7:3] = 5'd0;
    check_fw_read(FW_FEAT_ARB, $sformatf("FEAT_ARB after a write of byte %0d", lane), expected);
  end
  fw.write(FW_FEAT_ARB, arb);

  // A window word written whole, then one byte at a time over it
  for (int word = 0; word < 4; word++) begin
    bit [15:0] addr;
    addr = FW_WINDOW + 16'(4 * (3 * word + 1));
    expected = 32'hC3C3_C3C3 ^ 32'(word);
    fw.write(addr, expected);
    check_fw_read(addr, "a window word", expected);
    for (int lane = 0; lane < 4; lane++) begin
      bit [31:0] value;
      value = 32'h0101_0101 * (8'h5A + 8'(lane + word));
      fw.write(addr, value, 4'(1 << lane));
      expected[8*lane+:8] = value[8*lane+:8];
      check_fw_read(addr, $sformatf("a window word after a write of byte %0d", lane), expected);
    end
  end

  traffic(1, 8);
  drain();
endtask

// TEST SELECTION
function automatic bit is_fwregs_test(input string name);
  return name inside {"fw_register_reads", "fw_byte_writes"};
endfunction

task automatic run_fwregs_test(input string name);
  case (name)
    "fw_register_reads": test_fw_register_reads();
    "fw_byte_writes": test_fw_byte_writes();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
