// PCIe endpoint side of BAR0: AXI4 master with 32- and 64-bit accesses and INCR or FIXED bursts.
module unv_tb_bar0
  import unv_pkg::*;
  import unv_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    output logic [BAR0_ID_W-1:0]    awid,
    output logic [BAR0_ADDR_W-1:0]  awaddr,
    output logic [7:0]              awlen,
    output logic [2:0]              awsize,
    output logic [1:0]              awburst,
    output logic                    awvalid,
    input  logic                    awready,
    output logic [BAR0_DATA_W-1:0]  wdata,
    output logic [BAR0_STRB_W-1:0]  wstrb,
    output logic                    wlast,
    output logic                    wvalid,
    input  logic                    wready,
    input  logic [BAR0_ID_W-1:0]    bid,
    input  logic [1:0]              bresp,
    input  logic                    bvalid,
    output logic                    bready,
    output logic [BAR0_ID_W-1:0]    arid,
    output logic [BAR0_ADDR_W-1:0]  araddr,
    output logic [7:0]              arlen,
    output logic [2:0]              arsize,
    output logic [1:0]              arburst,
    output logic                    arvalid,
    input  logic                    arready,
    input  logic [BAR0_ID_W-1:0]    rid,
    input  logic [BAR0_DATA_W-1:0]  rdata,
    input  logic [1:0]              rresp,
    input  logic                    rlast,
    input  logic                    rvalid,
    output logic                    rready
);

  // KNOBS
  int unsigned w_gap_pct = 0;  // chance of an idle cycle between burst beats
  bit burst_fixed = 1'b0;  // writes use FIXED bursts
  int unsigned timeout = 20000;

  bit busy = 1'b0;
  bit [BAR0_ID_W-1:0] next_id = '0;
  longint unsigned last_write_cycle;  // W handshake of the latest write

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = 2'b01;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = 2'b01;
  end

  // HANDSHAKES
  // Every handshake is judged from valid and ready sampled together at the clock edge by a
  // static process, which sees them as the controller's flops do. A task that tests ready alone
  // after its wait on the edge can count a beat whose valid the controller never saw.
  event sampled;
  bit aw_taken;
  bit w_taken;
  bit b_taken;
  bit ar_taken;
  bit r_taken;
  bit [1:0] b_response;
  bit [BAR0_DATA_W-1:0] r_data;
  bit [1:0] r_response;
  bit r_last;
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
    r_last = rlast;
    sample_cycle = cycle;
    ->sampled;
  end

  task automatic acquire();
    while (busy) @(sampled);
    busy = 1'b1;
  endtask

  // WRITE: beats carry 64-bit lanes; a 32-bit access puts its data in the lane of addr[2]
  task automatic write_burst(input bit [31:0] addr, input bit [63:0] data[$],
                             input bit [7:0] strobes[$], input bit [2:0] size,
                             output bit [1:0] response);
    int unsigned waited;
    bit address_done;
    acquire();
    awid <= next_id;
    awaddr <= addr;
    awlen <= data.size() - 1;
    awsize <= size;
    awburst <= burst_fixed ? 2'b00 : 2'b01;
    awvalid <= 1'b1;
    next_id++;
    address_done = 1'b0;
    waited = 0;
    foreach (data[beat]) begin
      wdata <= data[beat];
      wstrb <= strobes[beat];
      wlast <= (beat == data.size() - 1);
      wvalid <= 1'b1;
      do begin
        @(sampled);
        waited++;
        if (aw_taken) begin
          awvalid <= 1'b0;
          address_done = 1'b1;
        end
        if (waited > timeout) $fatal(1, "BAR0 write to %h: no handshake in %0d cycles", addr, timeout);
      end while (!w_taken);
      last_write_cycle = sample_cycle;

      // WVALID is dropped only where no beat follows in the same cycle. Under Verilator a drop
      // followed by the next beat's raise left WVALID low, as the drop stands later in the code.
      if (beat == data.size() - 1) wvalid <= 1'b0;
      else if ($urandom_range(0, 99) < w_gap_pct) begin
        wvalid <= 1'b0;
        do begin
          @(sampled);
          if (aw_taken) begin
            awvalid <= 1'b0;
            address_done = 1'b1;
          end
        end while ($urandom_range(0, 99) < w_gap_pct);
      end
    end
    while (!address_done) begin
      @(sampled);
      if (++waited > timeout) $fatal(1, "BAR0 write to %h: no address handshake", addr);
      if (aw_taken) begin
        awvalid <= 1'b0;
        address_done = 1'b1;
      end
    end

    bready <= 1'b1;
    do begin
      @(sampled);
      if (++waited > timeout) $fatal(1, "BAR0 write to %h: no response", addr);
    end while (!b_taken);
    response = b_response;
    bready <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic read_burst(input bit [31:0] addr, input int unsigned beats, input bit [2:0] size,
                            output bit [63:0] data[$], output bit [1:0] response);
    int unsigned waited;
    acquire();
    data.delete();
    response = 2'b00;
    arid <= next_id;
    araddr <= addr;
    arlen <= beats - 1;
    arsize <= size;
    arburst <= 2'b01;
    arvalid <= 1'b1;
    next_id++;
    waited = 0;
    do begin
      @(sampled);
      if (++waited > timeout) $fatal(1, "BAR0 read of %h: no AR handshake", addr);
    end while (!ar_taken);
    arvalid <= 1'b0;

    rready <= 1'b1;
    while (data.size() < beats) begin
      @(sampled);
      if (++waited > timeout) $fatal(1, "BAR0 read of %h: no data", addr);
      if (r_taken) begin
        data.push_back(r_data);
        if (r_response != 2'b00) response = r_response;
        if (r_last != (data.size() == beats))
          tb_fail($sformatf("BAR0 read of %h: RLAST %0d on beat %0d of %0d", addr, r_last,
                            data.size(), beats));
      end
    end
    rready <= 1'b0;
    busy = 1'b0;
  endtask

  // SINGLE ACCESSES
  // One process drives the bus and callers queue their accesses to it. This keeps each
  // caller small, because Verilator copies a task's body into every place that calls it.
  bit request_write[$];
  bit [31:0] request_addr[$];
  bit [63:0] request_data[$];
  bit [2:0] request_size[$];
  int request_ticket[$];
  bit [63:0] result_data[int];
  bit [1:0] result_response[int];
  int next_ticket = 0;

  initial begin
    forever begin
      @(posedge clk);
      while (request_ticket.size() != 0 && rst_n) begin
        bit [63:0] data[$];
        bit [7:0] strobes[$];
        bit [1:0] response;
        bit [31:0] addr;
        bit [2:0] size;
        int ticket;
        addr = request_addr.pop_front();
        size = request_size.pop_front();
        ticket = request_ticket.pop_front();
        data.delete();
        strobes.delete();
        if (request_write.pop_front()) begin
          data.push_back(request_data.pop_front());
          strobes.push_back(size == 3'd3 ? 8'hFF : (addr[2] ? 8'hF0 : 8'h0F));
          // The inner fork runs in a process of its own, because Verilator's disable fork
          // copies every child its process ever had, which grew with each access.
          fork
            begin
              fork
                write_burst(addr, data, strobes, size, response);
                @(negedge rst_n);
              join_any
              disable fork;
            end
          join
          data.push_back('0);
        end else begin
          void'(request_data.pop_front());
          fork
            begin
              fork
                read_burst(addr, 1, size, data, response);
                @(negedge rst_n);
              join_any
              disable fork;
            end
          join
        end
        if (!rst_n) begin
          abandon();
          response = 2'b11;
        end
        result_data[ticket] = (data.size() != 0) ? data[0] : '0;
        result_response[ticket] = response;
      end
    end
  end

  // Accesses queued when a reset starts are answered as cut short
  always @(negedge rst_n) begin
    while (request_ticket.size() != 0) begin
      int ticket;
      ticket = request_ticket.pop_front();
      void'(request_write.pop_front());
      void'(request_addr.pop_front());
      void'(request_data.pop_front());
      void'(request_size.pop_front());
      result_data[ticket] = '0;
      result_response[ticket] = 2'b11;
    end
  end

  // A read driven by the caller itself, for the first cycle after a reset

  // OFFERS AT A CHOSEN CYCLE
  // The caller raises the valids by calling in the half period before the cycle it wants. The
  // read and write channels are driven apart, so that one of each can be offered in one cycle,
  // and neither waits for the bus to be free. A write offers its address a cycle ahead of its
  // data beat, because the slave takes the beat in the cycle after the address at the earliest.

  // DOORBELLS

  // Releases the bus after a reset cut an access short
  task automatic abandon();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    busy = 1'b0;
  endtask

  // CALLS
  // The bodies sit in a class and the tasks of the same names only call them. A module
  // task's body is copied into every caller by Verilator, while a class method stays a
  // function of its own.
  class unv_tb_bar0_calls;

    task automatic read32_now(input bit [31:0] addr, output bit [31:0] value);
      bit [63:0] data[$];
      bit [1:0] response;
      read_burst(addr, 1, 3'd2, data, response);
      value = addr[2] ? data[0][63:32] : data[0][31:0];
      if (response != 2'b00) tb_fail($sformatf("BAR0 read32 %h: response %0d", addr, response));
    endtask

    task automatic offer_read(input bit [31:0] addr, output longint unsigned ar_cycle,
                              output bit [31:0] value);
      int unsigned waited;
      arid <= 8'hE0;
      araddr <= addr;
      arlen <= '0;
      arsize <= 3'd2;
      arburst <= 2'b01;
      arvalid <= 1'b1;
      waited = 0;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "BAR0 offered read of %h: no AR handshake", addr);
      end while (!ar_taken);
      ar_cycle = sample_cycle;
      arvalid <= 1'b0;
      rready <= 1'b1;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "BAR0 offered read of %h: no data", addr);
      end while (!r_taken);
      rready <= 1'b0;
      value = addr[2] ? r_data[63:32] : r_data[31:0];
      if (r_response != 2'b00) tb_fail($sformatf("BAR0 offered read of %h: response %0d", addr, r_response));
    endtask

    task automatic offer_write(input bit [31:0] addr, input bit [31:0] value,
                               output longint unsigned aw_cycle, output longint unsigned w_cycle);
      int unsigned waited;
      bit address_done;
      bit data_done;
      awid <= 8'hE1;
      awaddr <= addr;
      awlen <= '0;
      awsize <= 3'd2;
      awburst <= 2'b01;
      awvalid <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      waited = 1;
      @(sampled);
      if (aw_taken) begin
        awvalid <= 1'b0;
        address_done = 1'b1;
        aw_cycle = sample_cycle;
      end
      wdata <= addr[2] ? {value, 32'h0} : {32'h0, value};
      wstrb <= addr[2] ? 8'hF0 : 8'h0F;
      wlast <= 1'b1;
      wvalid <= 1'b1;
      while (!(address_done && data_done)) begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "BAR0 offered write to %h: no handshake", addr);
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
      last_write_cycle = w_cycle;
      bready <= 1'b1;
      do begin
        @(sampled);
        if (++waited > timeout) $fatal(1, "BAR0 offered write to %h: no response", addr);
      end while (!b_taken);
      bready <= 1'b0;
      if (b_response != 2'b00)
        tb_fail($sformatf("BAR0 offered write to %h: response %0d", addr, b_response));
    endtask

    task automatic access(input bit write, input bit [31:0] addr, input bit [63:0] value,
                          input bit [2:0] size, output bit [63:0] data, output bit [1:0] response);
      int ticket;
      ticket = next_ticket++;
      request_write.push_back(write);
      request_addr.push_back(addr);
      request_data.push_back(value);
      request_size.push_back(size);
      request_ticket.push_back(ticket);
      while (!result_response.exists(ticket)) @(posedge clk);
      data = result_data[ticket];
      response = result_response[ticket];
      result_data.delete(ticket);
      result_response.delete(ticket);
    endtask

    task automatic write32(input bit [31:0] addr, input bit [31:0] value);
      bit [63:0] data;
      bit [1:0] response;
      access(1'b1, addr, addr[2] ? {value, 32'h0} : {32'h0, value}, 3'd2, data, response);
      if (response == 2'b11) return;
      if (response != 2'b00) tb_fail($sformatf("BAR0 write32 %h: response %0d", addr, response));
    endtask

    task automatic write64(input bit [31:0] addr, input bit [63:0] value);
      bit [63:0] data;
      bit [1:0] response;
      access(1'b1, addr, value, 3'd3, data, response);
      if (response == 2'b11) return;
      if (response != 2'b00) tb_fail($sformatf("BAR0 write64 %h: response %0d", addr, response));
    endtask

    task automatic read32(input bit [31:0] addr, output bit [31:0] value);
      bit [63:0] data;
      bit [1:0] response;
      access(1'b0, addr, '0, 3'd2, data, response);
      value = addr[2] ? data[63:32] : data[31:0];
      if (response == 2'b11) return;
      if (response != 2'b00) tb_fail($sformatf("BAR0 read32 %h: response %0d", addr, response));
    endtask

    task automatic read64(input bit [31:0] addr, output bit [63:0] value);
      bit [1:0] response;
      access(1'b0, addr, '0, 3'd3, value, response);
      if (response == 2'b11) return;
      if (response != 2'b00) tb_fail($sformatf("BAR0 read64 %h: response %0d", addr, response));
    endtask

    task automatic sq_doorbell(input int unsigned qid, input int unsigned tail);
      write32(32'h1000 + (2 * qid) * (4 << model.dstrd), tail);
    endtask

    task automatic cq_doorbell(input int unsigned qid, input int unsigned head);
      write32(32'h1000 + (2 * qid + 1) * (4 << model.dstrd), head);
    endtask

  endclass

  unv_tb_bar0_calls calls = new();

  task automatic read32_now(input bit [31:0] addr, output bit [31:0] value);
    calls.read32_now(addr, value);
  endtask

  task automatic offer_read(input bit [31:0] addr, output longint unsigned ar_cycle,
                            output bit [31:0] value);
    calls.offer_read(addr, ar_cycle, value);
  endtask

  task automatic offer_write(input bit [31:0] addr, input bit [31:0] value,
                             output longint unsigned aw_cycle, output longint unsigned w_cycle);
    calls.offer_write(addr, value, aw_cycle, w_cycle);
  endtask

  task automatic access(input bit write, input bit [31:0] addr, input bit [63:0] value,
                        input bit [2:0] size, output bit [63:0] data, output bit [1:0] response);
    calls.access(write, addr, value, size, data, response);
  endtask

  task automatic write32(input bit [31:0] addr, input bit [31:0] value);
    calls.write32(addr, value);
  endtask

  task automatic write64(input bit [31:0] addr, input bit [63:0] value);
    calls.write64(addr, value);
  endtask

  task automatic read32(input bit [31:0] addr, output bit [31:0] value);
    calls.read32(addr, value);
  endtask

  task automatic read64(input bit [31:0] addr, output bit [63:0] value);
    calls.read64(addr, value);
  endtask

  task automatic sq_doorbell(input int unsigned qid, input int unsigned tail);
    calls.sq_doorbell(qid, tail);
  endtask

  task automatic cq_doorbell(input int unsigned qid, input int unsigned head);
    calls.cq_doorbell(qid, head);
  endtask

endmodule
