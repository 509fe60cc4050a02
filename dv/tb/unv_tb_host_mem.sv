// Host memory on the controller's AXI4 master: latency, reordering, backpressure and errors.
module unv_tb_host_mem
  import unv_pkg::*;
  import unv_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [MPS_W-1:0]    max_payload,  // 128 << n bytes, as the endpoint has it
    input  logic [MPS_W-1:0]    max_read_req,

    input  logic [HID_W-1:0]    awid,
    input  logic [HADDR_W-1:0]  awaddr,
    input  logic [7:0]          awlen,
    input  logic [2:0]          awsize,
    input  logic [1:0]          awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [HDATA_W-1:0]  wdata,
    input  logic [HSTRB_W-1:0]  wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [HID_W-1:0]    bid,
    output logic [1:0]          bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [HID_W-1:0]    arid,
    input  logic [HADDR_W-1:0]  araddr,
    input  logic [7:0]          arlen,
    input  logic [2:0]          arsize,
    input  logic [1:0]          arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [HID_W-1:0]    rid,
    output logic [HDATA_W-1:0]  rdata,
    output logic [1:0]          rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  // KNOBS
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 2;
  int unsigned write_latency = 2;
  bit reorder = 1'b0;  // bursts of different IDs out of order
  bit interleave = 1'b0;  // beats of different IDs interleaved
  bit w_ready_alternate = 1'b0;  // W ready on every other cycle
  int unsigned cqe_aw_stall = 0;  // AW held off this long after a CQE address
  int unsigned slow_read_cycles = 0;  // extra latency of reads in the slow ranges
  bit [63:0] slow_read_first[$];
  bit [63:0] slow_read_last[$];
  longint unsigned aw_stall_until = 0;

  // Error ranges, inclusive
  bit [63:0] read_error_first[$];
  bit [63:0] read_error_last[$];
  bit [63:0] write_error_first[$];
  bit [63:0] write_error_last[$];

  // Counters for the tests
  longint unsigned reads_accepted = 0;
  longint unsigned writes_accepted = 0;
  longint unsigned read_errors_sent = 0;
  int unsigned length_faults = 0;  // only the first few are reported

  // BURSTS
  typedef struct {
    bit [HID_W-1:0] id;
    bit [63:0] addr;
    int unsigned beats;
    int unsigned size;
    int unsigned sent;
    bit error;
    longint unsigned ready_cycle;
    longint unsigned offer_cycle;  // first cycle of its address valid
  } burst_t;

  bit ar_waiting = 1'b0;  // ARVALID held from the cycle before
  bit aw_waiting = 1'b0;
  longint unsigned aw_offer_cycle = 0;
  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  int current_read;
  int unsigned write_beat;

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(0, 99) < percent;
  endfunction

  function automatic bit in_ranges(bit [63:0] first_addr, bit [63:0] last_addr,
                                   input bit [63:0] firsts[$], input bit [63:0] lasts[$]);
    foreach (firsts[i]) if (first_addr <= lasts[i] && last_addr >= firsts[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [63:0] beat_address(burst_t burst, int unsigned beat);
    bit [63:0] aligned;
    if (beat == 0) return burst.addr;
    aligned = burst.addr & ~((64'd1 << burst.size) - 1);
    return aligned + beat * (64'd1 << burst.size);
  endfunction

  function automatic void check_burst(string channel, bit [HID_W-1:0] id, bit [63:0] addr,
                                      bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    bit [63:0] last_byte;
    bit [63:0] limit;
    if (burst != 2'b01)
      tb_fail($sformatf("host %s: burst type %0d, only INCR is used", channel, burst));
    if (size > 3'd5)
      tb_fail($sformatf("host %s: size %0d wider than the bus", channel, size));
    last_byte = (addr & ~((64'd1 << size) - 1)) + (len + 1) * (64'd1 << size) - 1;
    if (last_byte[63:12] != addr[63:12])
      tb_fail($sformatf("host %s at %h, %0d beats: crosses a 4 KiB boundary", channel, addr,
                        len + 1));
    limit = 128 << (channel == "read" ? max_read_req : max_payload);
    // PCIe limits the length of a request, not its alignment
    if (last_byte - addr + 1 > limit && ++length_faults <= 3)
      tb_fail($sformatf("host %s at %h to %h is longer than the %0d-byte %s", channel, addr,
                        last_byte, limit, channel == "read" ? "max read request" : "max payload"));
  endfunction

  // READ CHANNEL
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      reads.delete();
      current_read = -1;
      ar_waiting = 1'b0;
    end else begin
      // request
      if (arvalid && !ar_waiting) model.read_offered(araddr, arlen, arsize, oldest_write());
      ar_waiting = arvalid && !arready;
      if (arvalid && arready) begin
        burst_t burst;
        check_burst("read", arid, araddr, arlen, arsize, arburst);
        if (!(arid < ARID_LIST_BASE + LTAG_NUM))
          tb_fail($sformatf("host read ID %h outside the data, fetch and list ranges", arid));
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = arlen + 1;
        burst.size = arsize;
        burst.sent = 0;
        burst.error = 1'b0;
        burst.ready_cycle = cycle + $urandom_range(read_latency_min, read_latency_max);
        if (in_ranges(araddr, araddr + (arlen + 1) * 32 - 1, slow_read_first, slow_read_last))
          burst.ready_cycle += slow_read_cycles;
        reads.push_back(burst);
        reads_accepted++;
        if (arid >= ARID_FETCH_BASE && arid < ARID_LIST_BASE)
          model.fetch_request(araddr, (arlen + 1) * (1 << arsize) - araddr[4:0] % (1 << arsize));
      end
      arready <= chance(ar_ready_pct);

      // data
      if (!rvalid || rready) begin
        int candidates[$];
        candidates.delete();
        rvalid <= 1'b0;
        if (current_read >= 0 && reads[current_read].sent == reads[current_read].beats) begin
          reads.delete(current_read);
          current_read = -1;
        end
        if (current_read >= 0 && !interleave) candidates.push_back(current_read);
        else begin
          bit [(1 << HID_W)-1:0] id_seen;
          id_seen = '0;
          foreach (reads[i]) begin
            if (!id_seen[reads[i].id] && reads[i].ready_cycle <= cycle) candidates.push_back(i);
            id_seen[reads[i].id] = 1'b1;
            if (!reorder) break;
          end
        end
        if (candidates.size() != 0 && chance(r_valid_pct)) begin
          int pick;
          bit [63:0] addr;
          bit [63:0] next;
          pick = candidates[$urandom_range(0, candidates.size() - 1)];
          current_read = pick;
          addr = beat_address(reads[pick], reads[pick].sent);
          next = beat_address(reads[pick], reads[pick].sent + 1);
          rvalid <= 1'b1;
          rid <= reads[pick].id;
          rdata <= model.host.read_word({addr[63:5], 5'd0});
          rlast <= (reads[pick].sent + 1 == reads[pick].beats);
          if (in_ranges(addr, next - 1, read_error_first, read_error_last)) begin
            rresp <= 2'b10;
            read_errors_sent++;
          end else rresp <= 2'b00;
          if (reads[pick].id >= ARID_FETCH_BASE && reads[pick].id < ARID_LIST_BASE)
            model.fetch_returned({addr[63:5], 5'd0});
          reads[pick].sent++;
        end
      end
    end
  end

  // WRITE CHANNEL
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      writes.delete();
      responses.delete();
      write_beat = 0;
      aw_waiting = 1'b0;
    end else begin
      if (awvalid && !aw_waiting) aw_offer_cycle = cycle;
      aw_waiting = awvalid && !awready;
      if (awvalid && awready) begin
        burst_t burst;
        check_burst("write", awid, awaddr, awlen, awsize, awburst);
        if (awid != AWID_ORDERED) tb_fail($sformatf("host write ID %h, expected %h", awid,
                                                    AWID_ORDERED));
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = awlen + 1;
        burst.size = awsize;
        burst.sent = 0;
        burst.error = 1'b0;
        burst.ready_cycle = 0;
        burst.offer_cycle = aw_offer_cycle;
        writes.push_back(burst);
        writes_accepted++;
        if (cqe_aw_stall != 0 && model.find_window(awaddr) != null &&
            model.find_window(awaddr).kind == WIN_CQ)
          aw_stall_until = cycle + cqe_aw_stall;
      end

      if (wvalid && wready) begin
        bit [63:0] addr;
        bit [63:0] next;
        bit [31:0] lanes;
        addr = beat_address(writes[0], write_beat);
        next = beat_address(writes[0], write_beat + 1);
        lanes = '0;
        for (int lane = 0; lane < 32; lane++)
          lanes[lane] = ({addr[63:5], 5'd0} + lane >= addr) && ({addr[63:5], 5'd0} + lane < next);
        if ((wstrb & ~lanes) != 0)
          tb_fail($sformatf("host write beat at %h: strobes %h outside the beat's lanes %h", addr,
                            wstrb, lanes));
        if (wlast != (write_beat + 1 == writes[0].beats))
          tb_fail($sformatf("host write at %h: WLAST on beat %0d of %0d", writes[0].addr,
                            write_beat + 1, writes[0].beats));
        model.write_offer = writes[0].offer_cycle;
        model.host_write({addr[63:5], 5'd0}, wdata, wstrb & lanes);
        write_beat++;
        if (write_beat == writes[0].beats) begin
          burst_t response;
          response = writes[0];
          response.ready_cycle = cycle + write_latency;
          response.error = in_ranges(response.addr, beat_address(response, response.beats) - 1,
                                    write_error_first, write_error_last);
          responses.push_back(response);
          void'(writes.pop_front());
          write_beat = 0;
        end
      end
      awready <= chance(aw_ready_pct) && cycle >= aw_stall_until;
      // W waits for its address, which AXI allows a slave to do
      if (w_ready_alternate) wready <= writes.size() != 0 && !wready;
      else wready <= writes.size() != 0 && chance(w_ready_pct);

      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && responses.size() != 0 && responses[0].ready_cycle <= cycle &&
          chance(b_valid_pct)) begin
        bvalid <= 1'b1;
        bid <= responses[0].id;
        bresp <= responses[0].error ? 2'b10 : 2'b00;
        void'(responses.pop_front());
      end
    end
  end

  // First AWVALID cycle of the oldest write whose beats have not all landed
  function automatic longint unsigned oldest_write();
    if (writes.size() != 0) return writes[0].offer_cycle;
    if (awvalid) return aw_offer_cycle;
    return '1;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0 && !rvalid && !bvalid;
  endfunction

endmodule
