// Builds with a feature left out, each built with its parameter cleared. The tests sit in a
// group of their own so that those builds compile only these tests.

// SGL left out of the build: PSDT 01b ends with Invalid Field, and PRP still works
task automatic test_sgl_off();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [31:0] build;
  data_bring_up(1);
  fw.read(FW_BUILD, build);
  if (build[0] != SGL_EN) tb_fail($sformatf("BUILD bit 0 reads %0d, the build has SGL_EN %0d", build[0], SGL_EN));
  if (SGL_EN) tb_fail("sgl_off runs only in the build without SGL");
  for (int write = 0; write < 2; write++) begin
    xfer = new_xfer(write ? OPC_WRITE : OPC_READ, 1, 64'd300 + 8 * write, 8);
    sgl_layout(xfer, 3, 2);
    cmd = data_build(xfer, 1);
    data_model.predict(xfer, cmd);
    model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
    if (write) data_model.forget(xfer);
    submit(cmd);
    expect_status(cmd, "SGL in a build without SGL");
  end
  traffic(1, 16, 8, 64'd1000);
  drain();
endtask

// PI left out of the build: a command asking for PI checks ends with Invalid Field
task automatic test_pi_off();
  unv_tb_cmd cmd;
  unv_tb_xfer xfer;
  bit [31:0] build;
  data_bring_up(1);
  fw.read(FW_BUILD, build);
  if (build[1] != PI_EN) tb_fail($sformatf("BUILD bit 1 reads %0d, the build has PI_EN %0d", build[1], PI_EN));
  if (PI_EN) tb_fail("pi_off runs only in the build without PI");
  for (int write = 0; write < 2; write++)
    for (int pract = 0; pract < 2; pract++) begin
      xfer = new_xfer(write ? OPC_WRITE : OPC_READ, pi_nsid(1, 1'b0, 1'b1), 64'd64 + 16 * pract, 8);
      protect(xfer, pract);
      cmd = data_build(xfer, 1);
      data_model.predict(xfer, cmd);
      model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
      if (write) data_model.forget(xfer);
      submit(cmd);
      expect_status(cmd, "PRINFO in a build without PI");
    end
  for (int index = 0; index < 2; index++) begin
    xfer = new_xfer(OPC_READ, index ? MD_NSID : 1, 64'd128, 8);
    if (index == 0) xfer.prchk = 3'b100;
    cmd = data_build(xfer, 1);
    data_model.predict(xfer, cmd);
    model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
    submit(cmd);
    expect_status(cmd, choose(index, "metadata format in a build without PI", "PRINFO on a plain format"));
  end
  traffic(1, 16, 8, 64'd1000);
  drain();
endtask

// A build without weighted round robin refuses CC.AMS 001b
task automatic test_wrr_disabled();
  bit [63:0] cap;
  bit [31:0] csts;
  bit [31:0] build;
  bit [31:0] cc;
  unv_tb_cmd cmd;
  longint unsigned start;
  setup_firmware();
  bar0.read64(BAR0_CAP, cap);
  fw.read(FW_BUILD, build);
  if (cap[17] != WRR_EN) tb_fail($sformatf("CAP.AMS bit 0 reads %0d, the build has WRR_EN %0d", cap[17], WRR_EN));
  if (build[2] != WRR_EN) tb_fail($sformatf("BUILD bit 2 reads %0d, the build has WRR_EN %0d", build[2], WRR_EN));
  if (WRR_EN) tb_fail("test wrr_disabled needs a build with WRR_EN 0");

  while (cycle < reset_end_cycle + enable_wait) @(posedge clk);
  bar0.write32(BAR0_AQA, {4'd0, 12'd15, 4'd0, 12'd15});
  bar0.write64(BAR0_ASQ, model.alloc_pages(1, 1'b0));
  bar0.write64(BAR0_ACQ, model.alloc_pages(1, 1'b0));
  cc = cc_value(1'b0) | (32'd1 << CC_AMS_LSB);
  bar0.write32(BAR0_CC, cc);
  bar0.write32(BAR0_CC, cc | 32'd1);
  start = cycle;
  do bar0.read32(BAR0_CSTS, csts); while (!csts[CSTS_CFS] && !csts[CSTS_RDY] && cycle - start < 20000);
  if (!csts[CSTS_CFS] || csts[CSTS_RDY])
    tb_fail($sformatf("CC.AMS 001b without WRR_EN: CSTS reads %h, expected CFS set and RDY clear", csts));
  wait_cycles(2000);
  bar0.read32(BAR0_CSTS, csts);
  if (csts[CSTS_RDY]) tb_fail("CSTS.RDY rose with CC.AMS 001b in a build without WRR_EN");

  // CC.EN written 0 runs the drain and clears CFS, and round robin then enables
  bar0.write32(BAR0_CC, cc);
  wait_ready(1'b0);
  start = cycle;
  do bar0.read32(BAR0_CSTS, csts); while (csts[CSTS_CFS] && cycle - start < 20000);
  if (csts[CSTS_CFS]) tb_fail("CSTS.CFS still set after CC.EN was written 0");
  enable_controller();
  setup_msix(2);
  create_io_cq(1, 32, 1);
  create_io_sq(1, 32, 1, 1);
  traffic(1, 16, 8);
  drain();
endtask

function automatic bit is_feat_test(input string name);
  return name inside {"sgl_off", "pi_off", "wrr_disabled"};
endfunction

task automatic run_feat_test(input string name);
  case (name)
    "sgl_off": test_sgl_off();
    "pi_off": test_pi_off();
    "wrr_disabled": test_wrr_disabled();
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
