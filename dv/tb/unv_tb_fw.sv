// Firmware CPU: AXI4-Lite master and the admin and rare-opcode handler behind fw_irq.
module unv_tb_fw
  import unv_pkg::*;
  import unv_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,

    output logic [FW_ADDR_W-1:0]  awaddr,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [FW_DATA_W-1:0]  wdata,
    output logic [FW_STRB_W-1:0]  wstrb,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [1:0]            bresp,
    input  logic                  bvalid,
    output logic                  bready,
    output logic [FW_ADDR_W-1:0]  araddr,
    output logic                  arvalid,
    input  logic                  arready,
    input  logic [FW_DATA_W-1:0]  rdata,
    input  logic [1:0]            rresp,
    input  logic                  rvalid,
    output logic                  rready,
    input  logic                  irq
);

  // KNOBS
  bit service_on = 1'b0;
  bit wait_transfer = 1'b1;  // post a completion only after its transfer is done
  bit hold_get_log = 1'b0;  // keep Get Log Page commands without starting their transfer
  bit feature_registers = 1'b0;  // answer every feature from its register, and AERs from AEN_*
  int unsigned timeout = 200000;

  // What firmware saw, for the tests
  bit [31:0] event_kinds[$];  // FW_EVT_DATA0
  bit [31:0] event_values[$];  // FW_EVT_DATA1
  bit [31:0] aer_handles[$];
  bit [31:0] aer_events[$];  // events waiting for an AER
  bit [31:0] held_handles[$];  // Get Log Page commands kept under hold_get_log
  int unsigned admin_commands = 0;
  int unsigned io_commands = 0;
  int unsigned stale_handles = 0;

  bit busy = 1'b0;
  logic [31:0] read_data;  // the latest read as it came, unknown bits included
  bit read_unknown = 1'b0;

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
  end

  // BUS ACCESS
  // Handshakes are judged from valid and ready sampled together at the clock edge, as in the
  // BAR0 model
  event sampled;
  bit aw_taken;
  bit w_taken;
  bit b_taken;
  bit ar_taken;
  bit r_taken;
  bit [1:0] b_response;
  logic [FW_DATA_W-1:0] r_data;
  bit [1:0] r_response;
  longint unsigned sample_cycle;

  always @(posedge clk) begin
    aw_taken = awvalid && awready;
    w_taken = wvalid && wready;
    b_taken = bvalid && bready;
    ar_taken = arvalid && arready;
    r_taken = rvalid && rready;
    b_response = bresp;
    r_data = rdata;
    r_response = rresp;
    sample_cycle = cycle;
    ->sampled;
  end

  task automatic acquire();
    while (busy) @(sampled);
    busy = 1'b1;
  endtask

  task automatic abandon();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b0;
    busy = 1'b0;
  endtask

  // SET-UP

  // COMPLETION AND TRANSFER

  // One transfer at a time, and the window stays untouched while a transfer reads it

  // ADMIN COMMANDS
  task automatic admin(input bit [31:0] handle, input bit [511:0] sqe);
    bit [7:0] opcode;
    bit [31:0] cdw10;
    bit [31:0] cdw11;
    bit [31:0] dw0;
    bit [14:0] status;
    bit error;
    opcode = sqe[7:0];
    cdw10 = sqe[351:320];
    cdw11 = sqe[383:352];
    dw0 = '0;
    status = '0;
    admin_commands++;
    case (opcode)
      ADM_IDENTIFY: begin
        if (cdw10[7:0] > 8'd1) status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
        else begin
          wait_transfer_idle();
          for (int unsigned word = 0; word < 1024; word++) begin
            bit [31:0] value;
            for (int i = 0; i < 4; i++)
              value[8*i+:8] = unv_tb_model::identify_byte(cdw10[7:0], sqe[63:32], 4 * word + i);
            write(FW_WINDOW + 4 * word, value);
          end
          transfer_to_host(handle, 4096);
        end
      end
      ADM_GET_FEAT, ADM_SET_FEAT: begin
        if (feature_registers) feature(opcode == ADM_SET_FEAT, cdw10[7:0], cdw11, dw0, status);
        else case (cdw10[7:0])
          8'h07: dw0 = model.queue_reply();
          8'h01: begin
            if (opcode == ADM_SET_FEAT) write(FW_FEAT_ARB, cdw11);
            else read(FW_FEAT_ARB, dw0);
          end
          default: status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
        endcase
      end
      ADM_CREATE_CQ, ADM_CREATE_SQ: begin
        write(FW_QCFG_QID, cdw10[15:0]);
        write(FW_QCFG_BASE_LO, sqe[223:192]);
        write(FW_QCFG_BASE_HI, sqe[255:224]);
        write(FW_QCFG_SIZE, cdw10[31:16]);
        if (opcode == ADM_CREATE_CQ) begin
          write(FW_QCFG_ATTR, {7'd0, cdw11[1], cdw11[23:16], 16'd0});
          write(FW_QCFG_CMD, QOP_CREATE_CQ);
        end else begin
          write(FW_QCFG_ATTR, {22'd0, cdw11[2:1], cdw11[23:16]});
          write(FW_QCFG_CMD, QOP_CREATE_SQ);
        end
        wait_qcfg(error);
        if (error) status = status_of(SCT_CMD_SPECIFIC, 8'h01);
      end
      ADM_DELETE_SQ, ADM_DELETE_CQ: begin
        write(FW_QCFG_QID, cdw10[15:0]);
        write(FW_QCFG_CMD, opcode == ADM_DELETE_SQ ? QOP_DELETE_SQ : QOP_DELETE_CQ);
        wait_qcfg(error);
        if (error) status = status_of(SCT_CMD_SPECIFIC, 8'h01);
      end
      ADM_GET_LOG: begin
        if (hold_get_log) begin
          held_handles.push_back(handle);
          return;
        end
        if (feature_registers && cdw10[7:0] == 8'h01) begin
          error_log_page(handle, (cdw10[31:16] + 1) * 4);
          return;
        end
        status = status_of(SCT_GENERIC, SC_INVALID_OPCODE);
      end
      ADM_AER: begin
        aer_handles.push_back(handle);
        if (feature_registers) answer_aen();
        else answer_events();
        return;
      end
      default: status = status_of(SCT_GENERIC, SC_INVALID_OPCODE);
    endcase
    complete(handle, dw0, 32'd0, status);
  endtask

  `include "unv_tb_fw_features.svh"

  // Asynchronous events: error status, invalid doorbell register or value
  task automatic answer_events();
    while (aer_handles.size() != 0 && aer_events.size() != 0) begin
      bit [31:0] handle;
      bit [31:0] kind;
      handle = aer_handles.pop_front();
      kind = aer_events.pop_front();
      complete(handle, model.aer_reply(kind[7:0]), 32'd0, '0);
    end
  endtask

  // SERVICE LOOP
  task automatic service();
    bit [31:0] status;
    bit [31:0] count;
    read(FW_IRQ_STATUS, status);
    if (status != 0) write(FW_IRQ_STATUS, status);

    read(FW_EVT_STATUS, count);
    while (count[15:0] != 0) begin
      bit [31:0] kind;
      bit [31:0] value;
      write(FW_EVT_POP, 32'd1);
      read(FW_EVT_DATA0, kind);
      read(FW_EVT_DATA1, value);
      if (!kind[31]) tb_fail("firmware: event popped with its valid bit clear");
      event_kinds.push_back(kind);
      event_values.push_back(value);
      if (kind[7:0] inside {EVT_DB_SQ_TAIL, EVT_DB_CQ_HEAD, EVT_DB_NO_QUEUE} && !feature_registers) begin
        aer_events.push_back(kind);
        answer_events();
      end
      if (kind[7:0] == EVT_STALE) stale_handles++;
      read(FW_EVT_STATUS, count);
    end

    if (feature_registers) answer_aen();

    read(FW_MBOX_STATUS, count);
    while (count != 0) begin
      bit [31:0] handle;
      bit [31:0] sqid;
      bit [511:0] sqe;
      calls.take_entry(handle);
      read(FW_MBOX_SQID, sqid);
      for (int i = 0; i < 16; i++) begin
        bit [31:0] value;
        read(FW_MBOX_SQE + 4 * i, value);
        sqe[32*i+:32] = value;
      end
      if (!handle[31]) tb_fail("firmware: mailbox entry popped with its valid bit clear");
      else if (sqid == 0) admin(handle, sqe);
      else begin
        io_commands++;
        complete(handle, 32'd0, 32'd0, status_of(SCT_GENERIC, SC_INVALID_OPCODE));
      end
      read(FW_MBOX_STATUS, count);
    end
  endtask

  // A reset cuts the service short, as it would cut the CPU's bus accesses
  // Every 256 cycles firmware also polls, and a waiting entry with fw_irq low fails the test
  int unsigned idle_cycles = 0;
  bit irq_missed = 1'b0;

  task automatic poll();
    bit [31:0] count;
    bit [31:0] events;
    read(FW_MBOX_STATUS, count);
    read(FW_EVT_STATUS, events);
    if ((count[15:0] != 0 || events[15:0] != 0) && !irq && !irq_missed) begin
      irq_missed = 1'b1;
      tb_fail($sformatf("firmware: %0d mailbox entries and %0d events wait while fw_irq is low",
                        count[15:0], events[15:0]));
    end
    if (count[15:0] != 0 || events[15:0] != 0) service();
  endtask

  initial begin
    forever begin
      @(posedge clk);
      idle_cycles++;
      if (service_on && rst_n && !irq && idle_cycles >= 256) begin
        idle_cycles = 0;
        // The inner fork runs in a process of its own, because Verilator's disable fork
        // copies every child its process ever had, which grew with each access.
        fork
          begin
            fork
              poll();
              @(negedge rst_n);
            join_any
            disable fork;
          end
        join
        if (!rst_n) abandon();
      end
      if (service_on && rst_n && irq) begin
        idle_cycles = 0;
        fork
          begin
            fork
              service();
              @(negedge rst_n);
            join_any
            disable fork;
          end
        join
        if (!rst_n) abandon();
      end
    end
  end

  // Clears what firmware held across a controller reset
  function automatic void forget();
    aer_handles.delete();
    aer_events.delete();
    held_handles.delete();
  endfunction

  // CALLS
  // The bodies sit in a class and the tasks of the same names only call them. A module
  // task's body is copied into every caller by Verilator, while a class method stays a
  // function of its own.
  class unv_tb_fw_calls;

    task automatic write(input bit [15:0] addr, input bit [31:0] value,
                         input bit [3:0] strobe = 4'hF);
      longint unsigned aw_cycle;
      longint unsigned w_cycle;
      acquire();
      offer_write(addr, value, aw_cycle, w_cycle, strobe);
      busy = 1'b0;
    endtask

    task automatic read(input bit [15:0] addr, output bit [31:0] value);
      longint unsigned ar_cycle;
      acquire();
      offer_read(addr, ar_cycle, value);
      read_data = r_data;
      read_unknown = $isunknown(r_data);
      busy = 1'b0;
    endtask

    // Offers at a chosen cycle, called in the half period before it, without waiting for
    // the bus to be free; write and read take the bus first and then make the same offer
    task automatic offer_read(input bit [15:0] addr, output longint unsigned ar_cycle,
                              output bit [31:0] value);
      int unsigned waited;
      araddr <= addr;
      arvalid <= 1'b1;
      waited = 0;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "firmware read %h: no handshake", addr);
      end while (!ar_taken);
      ar_cycle = sample_cycle;
      arvalid <= 1'b0;
      rready <= 1'b1;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "firmware read %h: no data", addr);
      end while (!r_taken);
      rready <= 1'b0;
      value = r_data;
      if (r_response != 2'b00) tb_fail($sformatf("firmware read %h: response %0d", addr, r_response));
    endtask

    task automatic offer_write(input bit [15:0] addr, input bit [31:0] value,
                               output longint unsigned aw_cycle, output longint unsigned w_cycle,
                               input bit [3:0] strobe = 4'hF);
      bit address_done;
      bit data_done;
      int unsigned waited;
      awaddr <= addr;
      awvalid <= 1'b1;
      wdata <= value;
      wstrb <= strobe;
      wvalid <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      waited = 0;
      while (!(address_done && data_done)) begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "firmware write %h: no handshake", addr);
        if (aw_taken && !address_done) begin
          awvalid <= 1'b0;
          address_done = 1'b1;
          aw_cycle = sample_cycle;
        end
        if (w_taken && !data_done) begin
          wvalid <= 1'b0;
          data_done = 1'b1;
          w_cycle = sample_cycle;
        end
      end
      bready <= 1'b1;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "firmware write %h: no response", addr);
      end while (!b_taken);
      bready <= 1'b0;
      if (b_response != 2'b00) tb_fail($sformatf("firmware write %h: response %0d", addr, b_response));
    endtask

    // The entry is latched a few cycles after the pop, so the handle is read until it is valid
    task automatic take_entry(output bit [31:0] handle);
      handle = '0;
      write(FW_MBOX_POP, 32'd1);
      for (int poll = 0; poll < 64 && !handle[31]; poll++) read(FW_MBOX_HANDLE, handle);
    endtask

    // Waits for a mailbox entry and takes it; arrived is low if none came within patience
    task automatic pop_mailbox(input longint unsigned patience, output bit arrived,
                               output bit [31:0] handle);
      bit [31:0] count;
      longint unsigned start;
      handle = '0;
      arrived = 1'b0;
      start = cycle;
      do begin
        read(FW_MBOX_STATUS, count);
        if (cycle - start > patience) return;
      end while (count[15:0] == 0);
      arrived = 1'b1;
      take_entry(handle);
    endtask

    task automatic set_namespace(input int unsigned nsid);
      bit [15:0] entry;
      entry = FW_NS_TABLE + 16 * (nsid - 1);
      write(entry, model.ns[nsid].nsze[31:0]);
      write(entry + 4, model.ns[nsid].nsze[63:32]);
      write(entry + 8, model.ns[nsid].format_word());
    endtask

    task automatic complete(input bit [31:0] handle, input bit [31:0] dw0, input bit [31:0] dw1,
                            input bit [14:0] status);
      write(FW_CPL_HANDLE, handle);
      write(FW_CPL_DW0, dw0);
      write(FW_CPL_DW1, dw1);
      write(FW_CPL_STATUS, {17'd0, status});
    endtask

    task automatic wait_qcfg(output bit error);
      bit [31:0] status;
      int unsigned polls = 0;
      do begin
        read(FW_QCFG_STATUS, status);
        if (++polls > timeout / 8) $fatal(1, "firmware: queue configuration never finished");
      end while (status[0] || !status[1]);
      error = status[2];
    endtask

    task automatic wait_transfer_idle();
      bit [31:0] status;
      int unsigned polls = 0;
      do begin
        read(FW_XFER_STATUS, status);
        if (++polls > timeout / 8) $fatal(1, "firmware: transfer engine stayed busy");
      end while (status[0]);
    endtask

    task automatic transfer_to_host(input bit [31:0] handle, input int unsigned length);
      bit [31:0] status;
      int unsigned polls = 0;
      write(FW_XFER_HANDLE, handle);
      write(FW_XFER_TOTAL, length);
      write(FW_XFER_OFFSET, 0);
      write(FW_XFER_LEN, length);
      write(FW_XFER_CTRL, 32'd0);
      if (wait_transfer)
        do begin
          read(FW_XFER_STATUS, status);
          if (++polls > timeout / 8) $fatal(1, "firmware: transfer never finished");
        end while (status[0] || !status[1]);
      if (wait_transfer && status[2])
        tb_fail($sformatf("firmware: transfer of handle %h rejected as stale", handle));
    endtask

  endclass

  unv_tb_fw_calls calls = new();

  task automatic write(input bit [15:0] addr, input bit [31:0] value,
                       input bit [3:0] strobe = 4'hF);
    calls.write(addr, value, strobe);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] value);
    calls.read(addr, value);
  endtask

  task automatic offer_read(input bit [15:0] addr, output longint unsigned ar_cycle,
                            output bit [31:0] value);
    calls.offer_read(addr, ar_cycle, value);
  endtask

  task automatic offer_write(input bit [15:0] addr, input bit [31:0] value,
                             output longint unsigned aw_cycle, output longint unsigned w_cycle);
    calls.offer_write(addr, value, aw_cycle, w_cycle);
  endtask

  task automatic pop_mailbox(input longint unsigned patience, output bit arrived,
                             output bit [31:0] handle);
    calls.pop_mailbox(patience, arrived, handle);
  endtask

  task automatic set_namespace(input int unsigned nsid);
    calls.set_namespace(nsid);
  endtask

  task automatic complete(input bit [31:0] handle, input bit [31:0] dw0, input bit [31:0] dw1,
                          input bit [14:0] status);
    calls.complete(handle, dw0, dw1, status);
  endtask

  task automatic wait_qcfg(output bit error);
    calls.wait_qcfg(error);
  endtask

  task automatic wait_transfer_idle();
    calls.wait_transfer_idle();
  endtask

  task automatic transfer_to_host(input bit [31:0] handle, input int unsigned length);
    calls.transfer_to_host(handle, length);
  endtask

endmodule
