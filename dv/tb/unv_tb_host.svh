// HOST DRIVER
// Included in tb_top: the host's side of the queues, the firmware set-up and the closing checks.

bit check_interrupts = 1'b1;
// Cycles from the end of rst_n to the CC.EN write. The default lets the post-reset clearing
// (NUM_CTX + 64 cycles) finish first; test enable_early enables at once.
int unsigned enable_wait = 1200;
bit check_media = 1'b1;
localparam int unsigned TB_BUF_CHUNKS = 128 * 1024 / CHUNK_BYTES;

task automatic wait_cycles(input int unsigned count);
  repeat (count) @(posedge clk);
endtask

// BACKPRESSURE ON EVERY PORT

// FIRMWARE SET-UP

// Feature registers after rst_n, a function-level reset or NSSR

// CONTROLLER ENABLE

// MSI-X TABLE

// SUBMISSION
function automatic unv_tb_cmd new_cmd(input int unsigned sqid);
  unv_tb_cmd cmd;
  cmd = new();
  cmd.sqid = sqid;
  cmd.cid = model.sq[sqid].next_cid;
  model.sq[sqid].next_cid++;
  cmd.admin = (sqid == 0);
  return cmd;
endfunction

// Waits until every command has completed and the host has taken every CQE

// I/O COMMANDS

// ADMIN COMMANDS

// An AER completes only when firmware has an event for it

// Removes a command that is meant to stay outstanding at the end of a test
function automatic void retire(input unv_tb_cmd cmd);
  if (cmd.done) tb_fail($sformatf("%s completed, and it should still be outstanding", cmd.name()));
  model.outstanding.delete(unv_tb_model::key(cmd.sqid, cmd.cid));
endfunction

// BRING-UP: firmware, enable, MSI-X, and I/O queue pairs with vector = queue id

// CLOSING CHECKS

// CALLS
// The bodies sit in a class and the tasks of the same names only call them. A module
// task's body is copied into every caller by Verilator, while a class method stays a
// function of its own.
class unv_tb_host_calls;

  task automatic set_backpressure(input int unsigned percent, input bit reorder = 1'b1);
    host.aw_ready_pct = percent;
    host.w_ready_pct = percent;
    host.ar_ready_pct = percent;
    host.r_valid_pct = percent;
    host.b_valid_pct = percent;
    host.read_latency_min = 2;
    host.read_latency_max = 2 + (100 - percent);
    host.reorder = reorder;
    host.interleave = reorder;
    ftl.cmd_ready_pct = percent;
    ftl.wr_ready_pct = percent;
    ftl.rd_valid_pct = percent;
    ftl.cpl_latency_min = 1;
    ftl.cpl_latency_max = 1 + (100 - percent);
    ftl.read_latency_max = 1 + (100 - percent);
    ftl.out_of_order = reorder;
    bar0.w_gap_pct = 100 - percent;
  endtask

  task automatic check_feature_resets(input string after);
    bit [31:0] value;
    bit [31:0] quota;
    fw.read(FW_FEAT_MDTS, value);
    if (value != 0 || fw.read_unknown)
      tb_fail($sformatf("FEAT_MDTS reads %h after %s, expected 0", fw.read_data, after));
    fw.read(FW_FEAT_COAL, value);
    if (value != 0 || fw.read_unknown)
      tb_fail($sformatf("FEAT_COAL reads %h after %s, expected 0", fw.read_data, after));
    for (int word = 0; word < 5; word++) begin
      fw.read(FW_FEAT_CD + 4 * word, value);
      if (value != 0 || fw.read_unknown)
        tb_fail($sformatf("FEAT_CD word %0d reads %h after %s, expected 0", word, fw.read_data, after));
    end
    // the firmware chunk belongs to neither direction, and the odd chunk goes to reads
    quota = {16'd0, 8'((TB_BUF_CHUNKS - 1) - (TB_BUF_CHUNKS - 1) / 2), 8'((TB_BUF_CHUNKS - 1) / 2)};
    fw.read(FW_BUF_QUOTA, value);
    if (value != quota || fw.read_unknown)
      tb_fail($sformatf("BUF_QUOTA reads %h after %s, expected %h", fw.read_data, after, quota));
  endtask

  task automatic setup_firmware(input bit service = 1'b1);
    bit [31:0] version;
    fw.read(FW_VERSION, version);
    if (version != FW_VERSION_VALUE)
      tb_fail($sformatf("FW_VERSION reads %h, expected %h", version, FW_VERSION_VALUE));
    fw.write(FW_IRQ_ENABLE, (1 << FW_IRQ_MBOX) | (1 << FW_IRQ_EVENT));
    // 128 KiB transfers, and an interrupt for every CQE
    fw.write(FW_FEAT_MDTS, 32'd5);
    model.mdts_bytes = 128 * 1024;
    fw.write(FW_FEAT_COAL, 32'd0);
    for (int word = 0; word < 5; word++) fw.write(FW_FEAT_CD + 4 * word, 32'hFFFF_FFFF);
    model.set_ns(1, 64'h0001_0000);
    model.set_ns(2, 64'h0000_2000, 1'b1);
    fw.set_namespace(1);
    fw.set_namespace(2);
    fw.service_on = service;
  endtask

  task automatic wait_ready(input bit value, input int unsigned limit = 20000);
    bit [31:0] csts;
    longint unsigned start;
    start = cycle;
    do begin
      bar0.read32(BAR0_CSTS, csts);
      if (cycle - start > limit) begin
        tb_fail($sformatf("CSTS.RDY did not become %0d in %0d cycles (CSTS %h)", value, limit, csts));
        return;
      end
    end while (csts[CSTS_RDY] != value);
  endtask

  task automatic enable_controller(input int unsigned asq_entries = 16,
                                   input int unsigned acq_entries = 16);
    bit [63:0] asq;
    bit [63:0] acq;
    bit [31:0] cc;
    wait_ready(1'b0);
    while (cycle < reset_end_cycle + enable_wait) @(posedge clk);
    asq = model.alloc_pages((asq_entries * SQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
    acq = model.alloc_pages((acq_entries * CQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
    model.create_sq(0, asq, asq_entries, 0, 0);
    model.create_cq(0, acq, acq_entries, 0, 1'b1);
    bar0.write32(BAR0_AQA, {4'd0, 12'(acq_entries - 1), 4'd0, 12'(asq_entries - 1)});
    bar0.write64(BAR0_ASQ, asq);
    bar0.write64(BAR0_ACQ, acq);
    cc = (4 << CC_IOCQES_LSB) | (6 << CC_IOSQES_LSB);
    bar0.write32(BAR0_CC, cc);
    bar0.write32(BAR0_CC, cc | (1 << CC_EN));
    wait_ready(1'b1);
  endtask

  task automatic setup_msix(input int unsigned vectors);
    for (int unsigned vector = 0; vector < vectors; vector++) begin
      bar0.write64(BAR0_MSIX_TABLE + 16 * vector, model.msix[vector].addr);
      bar0.write64(BAR0_MSIX_TABLE + 16 * vector + 8, {32'd0, model.msix[vector].data});
      model.msix[vector].valid = 1'b1;
      model.msix[vector].masked = 1'b0;
    end
    model.msix_enabled = 1'b1;
    ep_msix_en <= 1'b1;
    @(posedge clk);
  endtask

  task automatic ring_sq(input int unsigned sqid);
    model.published(sqid, model.sq[sqid].tail);
    bar0.sq_doorbell(sqid, model.sq[sqid].tail);
  endtask

  task automatic submit(input unv_tb_cmd cmd, input bit ring = 1'b1);
    unv_tb_queue queue;
    longint unsigned start;
    queue = model.sq[cmd.sqid];
    start = cycle;
    while (queue.full()) begin
      @(posedge clk);
      if (cycle - start > 200000) $fatal(1, "SQ %0d stayed full for 200000 cycles", cmd.sqid);
    end
    cmd.slot = queue.tail;
    model.placed(cmd.sqid, cmd.slot);
    for (int i = 0; i < SQE_BYTES; i++)
      model.host.write8(queue.base + cmd.slot * SQE_BYTES + i, cmd.sqe[8*i+:8]);
    queue.tail = (queue.tail + 1) % queue.entries;
    model.submitted(cmd);
    if (ring) ring_sq(cmd.sqid);
  endtask

  task automatic wait_done(input unv_tb_cmd cmd, input int unsigned limit = 200000);
    longint unsigned start;
    start = cycle;
    while (!cmd.done) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_fail($sformatf("%s: no CQE in %0d cycles", cmd.name(), limit));
        return;
      end
    end
  endtask

  task automatic drain(input int unsigned limit = 500000);
    longint unsigned start;
    bit waiting;
    start = cycle;
    do begin
      @(posedge clk);
      waiting = !model.idle();
      for (int q = 0; q < MAX_QUEUES; q++) if (!reap_hold[q] && model.reaped[q].size() != 0) waiting = 1'b1;
      if (cycle - start > limit) begin
        tb_fail($sformatf("drain: %0d commands still outstanding after %0d cycles",
                          model.outstanding.num(), limit));
        return;
      end
    end while (waiting);
    wait_cycles(64);
  endtask

  task automatic io(output unv_tb_cmd cmd, input bit [7:0] opcode, input int unsigned sqid,
                    input int unsigned nsid, input bit [63:0] slba, input int unsigned blocks,
                    input int unsigned first_offset = 0, input int unsigned list_offset = 0,
                    input bit ring = 1'b1);
    bit [63:0] prp1;
    bit [63:0] prp2;
    int unsigned block_bytes;
    cmd = new_cmd(sqid);
    block_bytes = (nsid >= 1 && nsid <= NS_MAX && model.ns[nsid].active) ?
        model.ns[nsid].block_bytes() : 512;
    prp1 = '0;
    prp2 = '0;
    if (opcode inside {OPC_READ, OPC_WRITE, OPC_COMPARE})
      model.build_prp(cmd, blocks * block_bytes, first_offset, list_offset, prp1, prp2);
    if (opcode == OPC_WRITE)
      foreach (cmd.ranges[i])
        for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++)
          model.host.write8(cmd.ranges[i].addr + offset, 8'($urandom));
    if (opcode == OPC_COMPARE) begin
      int unsigned index = 0;
      foreach (cmd.ranges[i])
        for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
          model.host.write8(cmd.ranges[i].addr + offset,
                            model.expected_media.read8(nsid, slba + index / block_bytes,
                                                       index % block_bytes));
          index++;
        end
    end
    if (opcode == OPC_READ) model.poison(cmd);
    cmd.sqe = unv_tb_model::sqe_io(opcode, cmd.cid, nsid, prp1, prp2, slba, 16'(blocks - 1));
    model.predict_io(cmd);
    submit(cmd, ring);
  endtask

  task automatic identify(output unv_tb_cmd cmd, input int unsigned cns, input int unsigned nsid,
                          input bit wait_cqe = 1'b1, input int unsigned first_offset = 0);
    bit [63:0] prp1;
    bit [63:0] prp2;
    cmd = new_cmd(0);
    model.build_prp(cmd, 4096, first_offset, 0, prp1, prp2);
    cmd.to_host = 1'b1;
    for (int unsigned i = 0; i < 4096; i++)
      cmd.data.push_back(unv_tb_model::identify_byte(cns, nsid, i));
    model.poison(cmd);
    cmd.sqe = unv_tb_model::sqe_admin(ADM_IDENTIFY, cmd.cid, nsid, prp1, prp2, cns, 0);
    submit(cmd);
    if (wait_cqe) wait_done(cmd);
  endtask

  task automatic features(output unv_tb_cmd cmd, input bit set, input bit [7:0] fid,
                          input bit [31:0] value = 0);
    cmd = new_cmd(0);
    cmd.sqe = unv_tb_model::sqe_admin(set ? ADM_SET_FEAT : ADM_GET_FEAT, cmd.cid, 0, 0, 0, fid,
                                      value);
    cmd.dw0 = (fid == 8'h07) ? model.queue_reply() : 32'd0;
    cmd.check_dw0 = (fid == 8'h07) || set;
    submit(cmd);
    wait_done(cmd);
  endtask

  task automatic create_io_cq(input int unsigned qid, input int unsigned entries,
                              input int unsigned vector, input bit ien = 1'b1);
    unv_tb_cmd cmd;
    bit [63:0] base;
    base = model.alloc_pages((entries * CQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
    model.create_cq(qid, base, entries, vector, ien);
    cmd = new_cmd(0);
    cmd.sqe = unv_tb_model::sqe_admin(ADM_CREATE_CQ, cmd.cid, 0, base, 0,
                                      {16'(entries - 1), 16'(qid)},
                                      {16'(vector), 14'd0, ien, 1'b1});
    submit(cmd);
    wait_done(cmd);
  endtask

  task automatic create_io_sq(input int unsigned qid, input int unsigned entries,
                              input int unsigned cqid, input int unsigned priority_class = 0);
    unv_tb_cmd cmd;
    bit [63:0] base;
    base = model.alloc_pages((entries * SQE_BYTES + PAGE_BYTES - 1) / PAGE_BYTES, 1'b0);
    model.create_sq(qid, base, entries, cqid, priority_class);
    cmd = new_cmd(0);
    cmd.sqe = unv_tb_model::sqe_admin(ADM_CREATE_SQ, cmd.cid, 0, base, 0,
                                      {16'(entries - 1), 16'(qid)},
                                      {16'(cqid), 13'd0, 2'(priority_class), 1'b1});
    submit(cmd);
    wait_done(cmd);
  endtask

  task automatic delete_io_queue(input bit is_sq, input int unsigned qid);
    unv_tb_cmd cmd;
    cmd = new_cmd(0);
    cmd.sqe = unv_tb_model::sqe_admin(is_sq ? ADM_DELETE_SQ : ADM_DELETE_CQ, cmd.cid, 0, 0, 0,
                                      16'(qid), 0);
    submit(cmd);
    wait_done(cmd);
    if (is_sq) model.delete_sq(qid);
    else model.delete_cq(qid);
  endtask

  task automatic async_event_request(output unv_tb_cmd cmd);
    cmd = new_cmd(0);
    cmd.sqe = unv_tb_model::sqe_admin(ADM_AER, cmd.cid, 0, 0, 0, 0, 0);
    submit(cmd);
  endtask

  task automatic bring_up(input int unsigned pairs, input int unsigned entries = 64);
    setup_firmware();
    enable_controller();
    setup_msix(pairs < 3 ? 4 : pairs + 1);
    for (int unsigned qid = 1; qid <= pairs; qid++) begin
      create_io_cq(qid, entries, qid);
      create_io_sq(qid, entries, qid);
    end
  endtask

  task automatic finish_test();
    wait_cycles(100);
    model.check_quiet(check_interrupts);
    if (check_media) model.check_media();
    // The failure path sits in an else, because one simulator runs on past $finish until the process waits
    if (check_failures == 0) begin
      $display("%0d commands completed in %0d cycles", model.completed, cycle);
      $display("TEST PASSED");
      $finish(0);
    end else begin
      $display("TEST FAILED: %0d checks failed", check_failures);
      $fatal(1, "%0d checks failed", check_failures);
    end
  endtask

endclass

unv_tb_host_calls host_calls = new();

task automatic set_backpressure(input int unsigned percent, input bit reorder = 1'b1);
  host_calls.set_backpressure(percent, reorder);
endtask

task automatic check_feature_resets(input string after);
  host_calls.check_feature_resets(after);
endtask

task automatic setup_firmware(input bit service = 1'b1);
  host_calls.setup_firmware(service);
endtask

task automatic wait_ready(input bit value, input int unsigned limit = 20000);
  host_calls.wait_ready(value, limit);
endtask

task automatic enable_controller(input int unsigned asq_entries = 16,
                                 input int unsigned acq_entries = 16);
  host_calls.enable_controller(asq_entries, acq_entries);
endtask

task automatic setup_msix(input int unsigned vectors);
  host_calls.setup_msix(vectors);
endtask

task automatic ring_sq(input int unsigned sqid);
  host_calls.ring_sq(sqid);
endtask

task automatic submit(input unv_tb_cmd cmd, input bit ring = 1'b1);
  host_calls.submit(cmd, ring);
endtask

task automatic wait_done(input unv_tb_cmd cmd, input int unsigned limit = 200000);
  host_calls.wait_done(cmd, limit);
endtask

task automatic drain(input int unsigned limit = 500000);
  host_calls.drain(limit);
endtask

task automatic io(output unv_tb_cmd cmd, input bit [7:0] opcode, input int unsigned sqid,
                  input int unsigned nsid, input bit [63:0] slba, input int unsigned blocks,
                  input int unsigned first_offset = 0, input int unsigned list_offset = 0,
                  input bit ring = 1'b1);
  host_calls.io(cmd, opcode, sqid, nsid, slba, blocks, first_offset, list_offset, ring);
endtask

task automatic identify(output unv_tb_cmd cmd, input int unsigned cns, input int unsigned nsid,
                        input bit wait_cqe = 1'b1, input int unsigned first_offset = 0);
  host_calls.identify(cmd, cns, nsid, wait_cqe, first_offset);
endtask

task automatic features(output unv_tb_cmd cmd, input bit set, input bit [7:0] fid,
                        input bit [31:0] value = 0);
  host_calls.features(cmd, set, fid, value);
endtask

task automatic create_io_cq(input int unsigned qid, input int unsigned entries,
                            input int unsigned vector, input bit ien = 1'b1);
  host_calls.create_io_cq(qid, entries, vector, ien);
endtask

task automatic create_io_sq(input int unsigned qid, input int unsigned entries,
                            input int unsigned cqid, input int unsigned priority_class = 0);
  host_calls.create_io_sq(qid, entries, cqid, priority_class);
endtask

task automatic delete_io_queue(input bit is_sq, input int unsigned qid);
  host_calls.delete_io_queue(is_sq, qid);
endtask

task automatic async_event_request(output unv_tb_cmd cmd);
  host_calls.async_event_request(cmd);
endtask

task automatic bring_up(input int unsigned pairs, input int unsigned entries = 64);
  host_calls.bring_up(pairs, entries);
endtask

task automatic finish_test();
  host_calls.finish_test();
endtask
