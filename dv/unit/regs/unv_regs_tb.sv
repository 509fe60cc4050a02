// BAR0 registers, doorbells and interrupts driven through the BAR0 slave.
module unv_regs_tb
  import unv_pkg::*;
#(
    parameter int unsigned DSTRD = 0,
    parameter bit WRR_EN = 1'b1
);

  localparam int unsigned NumIoq = 8;
  localparam int unsigned NumCtx = 64;
  localparam int unsigned NQ = NumIoq + 1;
  localparam int unsigned ClearCycles = NumCtx + 64;
  localparam int unsigned Stride = 4 << DSTRD;
  localparam int unsigned TickCycles = 60000;

  // Reference values written from the NVMe Base Specification 2.0, section 3.1
  localparam logic [31:0] VsValue = 32'h0002_0000;
  localparam logic [31:0] NssrMagic = 32'h4E56_4D65;
  localparam logic [31:0] MsixTable = 32'h0001_0000;
  localparam logic [31:0] MsixPba = 32'h0001_1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  // BAR0 AXI
  logic [  BAR0_ID_W-1:0] awid = '0;
  logic [BAR0_ADDR_W-1:0] awaddr = '0;
  logic [            7:0] awlen = '0;
  logic [            2:0] awsize = 3'd3;
  logic [            1:0] awburst = 2'b01;
  logic                   awvalid = 1'b0;
  logic                   awready;
  logic [BAR0_DATA_W-1:0] wdata = '0;
  logic [BAR0_STRB_W-1:0] wstrb = '0;
  logic                   wlast = 1'b0;
  logic                   wvalid = 1'b0;
  logic                   wready;
  logic [  BAR0_ID_W-1:0] bid;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready = 1'b0;
  logic [  BAR0_ID_W-1:0] arid = '0;
  logic [BAR0_ADDR_W-1:0] araddr = '0;
  logic [            7:0] arlen = '0;
  logic [            2:0] arsize = 3'd3;
  logic [            1:0] arburst = 2'b01;
  logic                   arvalid = 1'b0;
  logic                   arready;
  logic [  BAR0_ID_W-1:0] rid;
  logic [BAR0_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready = 1'b0;

  // ENDPOINT AND FTL
  logic                   ep_flr_req = 1'b0;
  logic                   ep_flr_done;
  logic                   ep_subsys_reset;
  logic                   ftl_abort_req;
  logic                   ftl_abort_ack = 1'b0;
  logic                   ep_msix_en = 1'b0;
  logic                   ep_msix_fmask = 1'b0;
  logic                   ep_msi_en = 1'b0;
  logic [    HADDR_W-1:0] ep_msi_addr = 64'h0000_00FE_E000_0000;
  logic [ MSI_DATA_W-1:0] ep_msi_data = 16'h4A20;
  logic [            2:0] ep_msi_mme = 3'd0;
  logic                   ep_intx;

  // UNITS
  unv_ctrl_if ctrl ();
  unv_db_if db ();
  unv_msix_if msix ();
  unv_qcfg_if qcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_qbase_if sq_base ();
  unv_qbase_if cq_base ();
  unv_event_if evt ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_irqev_if irqev ();
  unv_hwr_if irq_wr ();

  unv_regs #(
      .NUM_IOQ(NumIoq),
      .NUM_CTX(NumCtx),
      .DSTRD  (DSTRD),
      .WRR_EN (WRR_EN)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bar0_awid    (awid),
      .s_bar0_awaddr  (awaddr),
      .s_bar0_awlen   (awlen),
      .s_bar0_awsize  (awsize),
      .s_bar0_awburst (awburst),
      .s_bar0_awvalid (awvalid),
      .s_bar0_awready (awready),
      .s_bar0_wdata   (wdata),
      .s_bar0_wstrb   (wstrb),
      .s_bar0_wlast   (wlast),
      .s_bar0_wvalid  (wvalid),
      .s_bar0_wready  (wready),
      .s_bar0_bid     (bid),
      .s_bar0_bresp   (bresp),
      .s_bar0_bvalid  (bvalid),
      .s_bar0_bready  (bready),
      .s_bar0_arid    (arid),
      .s_bar0_araddr  (araddr),
      .s_bar0_arlen   (arlen),
      .s_bar0_arsize  (arsize),
      .s_bar0_arburst (arburst),
      .s_bar0_arvalid (arvalid),
      .s_bar0_arready (arready),
      .s_bar0_rid     (rid),
      .s_bar0_rdata   (rdata),
      .s_bar0_rresp   (rresp),
      .s_bar0_rlast   (rlast),
      .s_bar0_rvalid  (rvalid),
      .s_bar0_rready  (rready),
      .ep_flr_req     (ep_flr_req),
      .ep_flr_done    (ep_flr_done),
      .ep_subsys_reset(ep_subsys_reset),
      .ftl_abort_req  (ftl_abort_req),
      .ftl_abort_ack  (ftl_abort_ack),
      .ctrl           (ctrl.regs),
      .db             (db.regs),
      .msix           (msix.regs)
  );

  unv_doorbell #(
      .NQ(NQ)
  ) u_doorbell (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl.unit),
      .db     (db.doorbell),
      .qcfg   (qcfg.doorbell),
      .qstate (qstate.doorbell),
      .sq_base(sq_base.doorbell),
      .cq_base(cq_base.doorbell),
      .evt    (evt.src)
  );

  unv_irq #(
      .NQ(NQ)
  ) u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl.unit),
      .fwcfg        (fwcfg.unit),
      .qstate       (qstate.reader),
      .msix         (msix.irq),
      .irqev        (irqev.irq),
      .irq_wr       (irq_wr.client),
      .ep_msix_en   (ep_msix_en),
      .ep_msix_fmask(ep_msix_fmask),
      .ep_msi_en    (ep_msi_en),
      .ep_msi_addr  (ep_msi_addr),
      .ep_msi_data  (ep_msi_data),
      .ep_msi_mme   (ep_msi_mme),
      .ep_intx      (ep_intx)
  );

  // PARTNER MODELS
  logic [NQ-1:0][QSZ_W-1:0] cq_tail = '0;
  logic                     flush_pulse = 1'b0;
  logic                     dma_busy = 1'b0;
  logic                     fetch_cfs = 1'b0;
  int                       backpressure = 30;  // percent of cycles a ready is low

  assign qstate.cq_tail     = cq_tail;
  assign qstate.cq_phase    = '0;
  assign qstate.cq_credit   = '0;
  assign qstate.sq_busy     = '0;
  assign qstate.sq_fhead    = '0;
  assign qstate.sq_head     = '0;
  assign qstate.grant_valid = 1'b0;
  assign qstate.grant_sqid  = '0;
  assign qstate.grant_cqid  = '0;
  assign qstate.grant_count = '0;

  assign ctrl.dma_busy      = dma_busy;
  assign ctrl.pi_busy       = 1'b0;
  assign ctrl.cmd_busy      = 1'b0;
  assign ctrl.flush_done    = flush_pulse;
  assign ctrl.fetch_cfs     = fetch_cfs;
  assign ctrl.fw_cfs        = 1'b0;

  assign fwcfg.arb_burst    = '0;
  assign fwcfg.arb_lpw      = '0;
  assign fwcfg.arb_mpw      = '0;
  assign fwcfg.arb_hpw      = '0;
  assign fwcfg.mdts         = '0;
  assign fwcfg.wr_quota     = '0;
  assign fwcfg.rd_quota     = '0;
  assign fwcfg.ns           = '0;
  logic [7:0]    coal_thr = '0;
  logic [7:0]    coal_time = '0;
  logic [NQ-1:0] coal_dis = '0;
  assign fwcfg.coal_thr  = coal_thr;
  assign fwcfg.coal_time = coal_time;
  assign fwcfg.coal_dis  = coal_dis;

  // Firmware: queue configuration and the admin load answer
  logic admin_done = 1'b0;
  assign ctrl.admin_load_done = admin_done;

  initial begin
    qcfg.valid = 1'b0;
    qcfg.op = QOP_NONE;
    qcfg.qid = '0;
    qcfg.base = '0;
    qcfg.qsize = '0;
    qcfg.cqid = '0;
    qcfg.prio = '0;
    qcfg.vector = '0;
    qcfg.ien = 1'b0;
    sq_base.req_valid = 1'b0;
    sq_base.req_qid = '0;
    cq_base.req_valid = 1'b0;
    cq_base.req_qid = '0;
    irqev.valid = 1'b0;
    irqev.cqid = '0;
    irqev.vector = '0;
    irqev.ien = 1'b0;
  end

  task automatic queue_config(input unv_qop_e op, input int qid, input logic [63:0] base,
                              input int qsize, input int cqid, input int vector);
    qcfg.valid  <= 1'b1;
    qcfg.op     <= op;
    qcfg.qid    <= QID_W'(qid);
    qcfg.base   <= base;
    qcfg.qsize  <= QSZ_W'(qsize);
    qcfg.cqid   <= QID_W'(cqid);
    qcfg.prio   <= '0;
    qcfg.vector <= VEC_W'(vector);
    qcfg.ien    <= 1'b1;
    do @(posedge clk); while (!qcfg.ready);
    qcfg.valid <= 1'b0;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (ctrl.admin_load) begin
      fork
        begin
          repeat ($urandom_range(5, 1)) @(posedge clk);
          queue_config(QOP_CREATE_CQ, 0, ctrl.acq, int'(ctrl.aqa_acqs), 0, 0);
          queue_config(QOP_CREATE_SQ, 0, ctrl.asq, int'(ctrl.aqa_asqs), 0, 0);
          admin_done <= 1'b1;
          @(posedge clk);
          admin_done <= 1'b0;
        end
      join_none
    end
  end

  // FTL abort acknowledge after a random delay
  always @(posedge clk) begin
    if (ftl_abort_req && !ftl_abort_ack) begin
      repeat ($urandom_range(20, 1)) @(posedge clk);
      ftl_abort_ack <= 1'b1;
      @(posedge clk);
      ftl_abort_ack <= 1'b0;
    end
  end

  // Firmware event sink with backpressure
  typedef struct {
    unv_evt_e kind;
    int qid;
    int data;
  } event_seen_t;
  event_seen_t events[$];

  always @(posedge clk) begin
    evt.ready <= ($urandom_range(99) >= backpressure);
    // Flops hold their start values until the first edge of rst_n, so nothing counts before it
    if (rst_n && evt.valid && evt.ready) begin
      events.push_back('{evt.kind, int'(evt.qid), int'(evt.data)});
    end
  end

  // Host write sink with backpressure
  typedef struct {
    logic [63:0] addr;
    logic [31:0] data;
    longint      cycle;
  } message_seen_t;
  message_seen_t messages[$];
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    irq_wr.ready <= ($urandom_range(99) >= backpressure);
    irq_wr.beat_done <= irq_wr.valid && irq_wr.ready;
    if (irq_wr.valid && irq_wr.ready) begin
      messages.push_back('{irq_wr.addr, irq_wr.data[31:0], cycle});
      if (irq_wr.len != 5'd4) begin
        $error("interrupt write of %0d bytes", irq_wr.len);
        errors++;
      end
    end
  end

  // Doorbell capture latency: the pointer changes within four cycles of the transfer
  always @(posedge clk) begin
    if (rst_n && db.valid && db.ready && !db.is_cq && int'(db.qid) < NQ &&
        qstate.sq_valid[db.qid] && db.value <= qstate.sq_size[db.qid]) begin
      automatic int qid = int'(db.qid);
      automatic logic [QSZ_W-1:0] value = db.value;
      fork
        begin
          repeat (4) @(posedge clk);
          if (qstate.sq_tail[qid] != value) begin
            $error("SQ %0d tail %0d four cycles after doorbell %0d", qid, qstate.sq_tail[qid],
                   value);
            errors++;
          end
        end
      join_none
    end
  end

  // BAR0 MASTER
  task automatic bar_write(input logic [31:0] addr, input logic [63:0] data,
                           input logic [7:0] strobe, input logic [2:0] size = 3'd3);
    repeat ($urandom_range(2)) @(posedge clk);
    awaddr  <= addr;
    awlen   <= '0;
    awsize  <= size;
    awburst <= 2'b01;
    awid    <= 8'($urandom);
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    repeat ($urandom_range(1)) @(posedge clk);
    wdata  <= data;
    wstrb  <= strobe;
    wlast  <= 1'b1;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    wlast  <= 1'b0;
    do begin
      bready <= ($urandom_range(99) >= backpressure);
      @(posedge clk);
    end while (!(bvalid && bready));
    bready <= 1'b0;
    if (bresp != 2'b00) begin
      $error("BAR0 write to %h answered %0d", addr, bresp);
      errors++;
    end
  endtask

  task automatic write32(input logic [31:0] addr, input logic [31:0] data);
    if (addr[2]) bar_write(addr, {data, 32'h0}, 8'hF0, 3'd2);
    else bar_write(addr, {32'h0, data}, 8'h0F, 3'd2);
  endtask

  task automatic bar_read(input logic [31:0] addr, output logic [63:0] data,
                          input logic [2:0] size = 3'd3);
    repeat ($urandom_range(2)) @(posedge clk);
    araddr  <= addr;
    arlen   <= '0;
    arsize  <= size;
    arburst <= 2'b01;
    arid    <= 8'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do begin
      rready <= ($urandom_range(99) >= backpressure);
      @(posedge clk);
    end while (!(rvalid && rready));
    rready <= 1'b0;
    data = rdata;
    if (!rlast || rresp != 2'b00) begin
      $error("BAR0 read of %h: rlast %0d rresp %0d", addr, rlast, rresp);
      errors++;
    end
  endtask

  task automatic read32(input logic [31:0] addr, output logic [31:0] data);
    logic [63:0] word;
    bar_read(addr, word, 3'd2);
    data = addr[2] ? word[63:32] : word[31:0];
  endtask

  task automatic expect32(input logic [31:0] addr, input logic [31:0] expected,
                          input logic [31:0] care = '1);
    logic [31:0] data;
    read32(addr, data);
    if ((data & care) != (expected & care)) begin
      $error("read %h: %h, expected %h (mask %h)", addr, data, expected, care);
      errors++;
    end
  endtask

  task automatic expect64(input logic [31:0] addr, input logic [63:0] expected);
    logic [63:0] data;
    bar_read(addr, data);
    if (data != expected) begin
      $error("read %h: %h, expected %h", addr, data, expected);
      errors++;
    end
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic wait_csts(input int bit_index, input logic value, input int limit);
    logic [31:0] csts;
    for (int i = 0; i < limit; i++) begin
      read32(32'h1C, csts);
      if (csts[bit_index] == value) return;
    end
    $error("CSTS bit %0d never became %0d", bit_index, value);
    errors++;
  endtask

  function automatic logic [31:0] db_addr(input int qid, input bit is_cq);
    return 32'h1000 + (2 * qid + int'(is_cq)) * Stride;
  endfunction

  task automatic expect_event(input unv_evt_e kind, input int qid, input int data);
    repeat (40) @(posedge clk);
    if (events.size() == 0) begin
      $error("no event, expected %s for queue %0d", kind.name(), qid);
      errors++;
    end else begin
      event_seen_t seen = events.pop_front();
      if (seen.kind != kind || seen.qid != qid || seen.data != data) begin
        $error("event %s qid %0d data %0d, expected %s qid %0d data %0d", seen.kind.name(),
               seen.qid, seen.data, kind.name(), qid, data);
        errors++;
      end
    end
  endtask

  task automatic raise_irq(input int cqid, input int vector);
    irqev.valid  <= 1'b1;
    irqev.cqid   <= QID_W'(cqid);
    irqev.vector <= VEC_W'(vector);
    irqev.ien    <= 1'b1;
    do @(posedge clk); while (!irqev.ready);
    irqev.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_message(input logic [63:0] addr, input logic [31:0] data,
                                input int limit = 40);
    for (int i = 0; i < limit && messages.size() == 0; i++) @(posedge clk);
    if (messages.size() == 0) begin
      $error("no interrupt message, expected %h to %h", data, addr);
      errors++;
    end else begin
      message_seen_t seen = messages.pop_front();
      if (seen.addr != addr || seen.data != data) begin
        $error("message %h to %h, expected %h to %h", seen.data, seen.addr, data, addr);
        errors++;
      end
    end
  endtask

  task automatic expect_no_message(input int cycles);
    repeat (cycles) @(posedge clk);
    if (messages.size() != 0) begin
      $error("unexpected interrupt message %h to %h", messages[0].data, messages[0].addr);
      errors++;
      messages.delete();
    end
  endtask

  task automatic program_vector(input int vector, input logic [63:0] addr, input logic [31:0] data,
                                input bit masked);
    write32(MsixTable + vector * 16, addr[31:0]);
    write32(MsixTable + vector * 16 + 4, addr[63:32]);
    write32(MsixTable + vector * 16 + 8, data);
    write32(MsixTable + vector * 16 + 12, {31'd0, masked});
  endtask

  task automatic enable_controller();
    write32(32'h14, 32'h0046_0001);
    wait_csts(CSTS_RDY, 1'b1, 200);
  endtask

  task automatic disable_controller();
    write32(32'h14, 32'h0046_0000);
    wait_csts(CSTS_RDY, 1'b0, 400);
  endtask

  // STEPS
  task automatic step_reset();
    int clear_cycles = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        while (ctrl.clear_next) begin
          clear_cycles++;
          @(posedge clk);
        end
      end
      begin
        // BAR0 works from the first cycle after reset; doorbells of the clear are dropped
        awaddr  <= 32'h24;
        awlen   <= '0;
        awsize  <= 3'd2;
        awvalid <= 1'b1;
        @(posedge clk);
        check(awready === 1'b1, "BAR0 write not accepted in the first cycle after reset");
        awvalid <= 1'b0;
        wdata   <= 64'h0003_0001_0000_0000;
        wstrb   <= 8'hF0;
        wlast   <= 1'b1;
        wvalid  <= 1'b1;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
        bready <= 1'b1;
        do @(posedge clk); while (!bvalid);
        bready <= 1'b0;
        check(ctrl.clear_next === 1'b1, "reset clear ended too early for the test");
        expect32(32'h24, 32'h0003_0001);
        write32(db_addr(0, 0), 32'd1);
        check(ctrl.clear_next === 1'b1, "reset clear ended too early for the test");
      end
    join
    check(clear_cycles + 1 >= ClearCycles, "clear after reset too short");
    repeat (40) @(posedge clk);
    check(events.size() == 0 && !db.valid, "doorbell written during clear was passed on");
    check(ctrl.clear_func_next === 1'b0, "clear_func left high");
  endtask

  task automatic step_identity();
    logic [63:0] cap;
    bar_read(32'h0, cap);
    check(cap[15:0] == 16'hFFFF, "CAP.MQES");
    check(cap[16] == 1'b1, "CAP.CQR");
    check(cap[18:17] == {1'b0, WRR_EN}, "CAP.AMS");
    check(cap[31:24] != 8'd0, "CAP.TO");
    check(cap[35:32] == 4'(DSTRD), "CAP.DSTRD");
    check(cap[36] == 1'b1, "CAP.NSSRS");
    check(cap[44:37] == 8'h01, "CAP.CSS");
    check(cap[55:48] == 8'h00, "CAP.MPSMIN and MPSMAX");
    expect32(32'h4, cap[63:32]);
    expect32(32'h8, VsValue);
    expect32(32'h1C, 32'h0);
    expect64(32'h0040, '0);
    expect64(32'h12000, '0);
    expect64(db_addr(0, 0) & ~32'h7, '0);
  endtask

  task automatic step_admin_registers();
    write32(32'h24, 32'h000F_0007);
    bar_write(32'h28, 64'h0000_0012_3456_7000, 8'hFF);
    write32(32'h30, 32'h89AB_C000);
    write32(32'h34, 32'h0000_0001);
    expect32(32'h24, 32'h000F_0007);
    expect64(32'h28, 64'h0000_0012_3456_7000);
    expect64(32'h30, 64'h0000_0001_89AB_C000);

    // A four-beat burst over ASQ and ACQ and the reserved space after them
    awaddr  <= 32'h28;
    awlen   <= 8'd3;
    awsize  <= 3'd3;
    awburst <= 2'b01;
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    wvalid  <= 1'b1;
    for (int beat = 0; beat < 4; beat++) begin
      wdata <= {32'h0000_0002, 32'h0000_1000 * (beat + 5)};
      wstrb <= 8'hFF;
      wlast <= (beat == 3);
      do @(posedge clk); while (!wready);
    end
    wvalid <= 1'b0;
    wlast  <= 1'b0;
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    expect64(32'h28, 64'h0000_0002_0000_5000);
    expect64(32'h30, 64'h0000_0002_0000_6000);

    // A four-beat read burst from CAP
    begin
      logic [63:0] burst[4];
      araddr  <= 32'h0;
      arlen   <= 8'd3;
      arsize  <= 3'd3;
      arburst <= 2'b01;
      arvalid <= 1'b1;
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
      for (int beat = 0; beat < 4; beat++) begin
        do begin
          rready <= ($urandom_range(99) >= backpressure);
          @(posedge clk);
        end while (!(rvalid && rready));
        burst[beat] = rdata;
        check(rlast == (beat == 3), "read burst RLAST");
      end
      rready <= 1'b0;
      check(burst[1] == {32'h0, VsValue}, "read burst VS");
      check(burst[3][63:32] == 32'h0, "read burst CSTS");
    end
  endtask

  task automatic step_enable();
    enable_controller();
    check(qstate.sq_valid[0] && qstate.cq_valid[0], "admin queues not valid");
    check(qstate.sq_size[0] == 16'd7 && qstate.cq_size[0] == 16'd15, "admin queue sizes");
    check(ctrl.run && ctrl.iosqes == 4'd6 && ctrl.iocqes == 4'd4, "controller state");
  endtask

  task automatic step_doorbells();
    logic [63:0] base;

    // Valid tail, then one at the size
    write32(db_addr(0, 0), 32'd5);
    repeat (4) @(posedge clk);
    check(qstate.sq_tail[0] == 16'd5, "SQ 0 tail after doorbell");
    write32(db_addr(0, 0), 32'd8);
    expect_event(EVT_DB_SQ_TAIL, 0, 8);
    check(qstate.sq_tail[0] == 16'd5, "SQ 0 tail changed by a bad doorbell");
    write32(db_addr(0, 0), 32'd7);
    repeat (4) @(posedge clk);
    check(qstate.sq_tail[0] == 16'd7, "SQ 0 tail at the last slot");

    // Queue that does not exist
    write32(db_addr(3, 1), 32'd1);
    expect_event(EVT_DB_NO_QUEUE, 3, 1);

    // CQ head within the posted entries, then past them
    cq_tail[0] <= 16'd4;
    write32(db_addr(0, 1), 32'd3);
    repeat (4) @(posedge clk);
    check(qstate.cq_head[0] == 16'd3, "CQ 0 head after doorbell");
    write32(db_addr(0, 1), 32'd4);
    repeat (4) @(posedge clk);
    check(qstate.cq_head[0] == 16'd4, "CQ 0 head up to the tail");
    write32(db_addr(0, 1), 32'd6);
    expect_event(EVT_DB_CQ_HEAD, 0, 6);
    cq_tail[0] <= 16'd1;
    write32(db_addr(0, 1), 32'd0);
    repeat (4) @(posedge clk);
    check(qstate.cq_head[0] == 16'd0, "CQ 0 head across the wrap");
    cq_tail[0] <= 16'd0;

    // I/O queues and a write that covers two doorbells
    queue_config(QOP_CREATE_CQ, 1, 64'h0000_0040_0000_0000, 63, 0, 1);
    queue_config(QOP_CREATE_SQ, 1, 64'h0000_0041_0000_0000, 63, 1, 0);
    repeat (2) @(posedge clk);
    if (DSTRD == 0) begin
      cq_tail[1] <= 16'd2;
      bar_write(db_addr(1, 0), {32'd2, 32'd7}, 8'hFF);
      repeat (4) @(posedge clk);
      check(qstate.sq_tail[1] == 16'd7 && qstate.cq_head[1] == 16'd2, "two doorbells in a write");
      cq_tail[1] <= 16'd0;
      write32(db_addr(1, 1), 32'd0);
    end else begin
      write32(db_addr(1, 0), 32'd7);
      write32(db_addr(1, 0) + 4, 32'd9);
      repeat (4) @(posedge clk);
      check(qstate.sq_tail[1] == 16'd7, "SQ 1 tail");
    end
    write32(db_addr(1, 0), 32'd64);
    expect_event(EVT_DB_SQ_TAIL, 1, 64);

    // Base address reads
    sq_base.req_valid <= 1'b1;
    sq_base.req_qid   <= 8'd1;
    do @(posedge clk); while (!sq_base.req_ready);
    sq_base.req_valid <= 1'b0;
    while (!sq_base.rsp_valid) @(posedge clk);
    base = sq_base.rsp_base;
    check(base == 64'h0000_0041_0000_0000, "SQ 1 base");
    cq_base.req_valid <= 1'b1;
    cq_base.req_qid   <= 8'd1;
    do @(posedge clk); while (!cq_base.req_ready);
    cq_base.req_valid <= 1'b0;
    while (!cq_base.rsp_valid) @(posedge clk);
    base = cq_base.rsp_base;
    check(base == 64'h0000_0040_0000_0000, "CQ 1 base");

    // Delete makes the doorbell an error
    queue_config(QOP_DELETE_SQ, 1, '0, 0, 0, 0);
    repeat (2) @(posedge clk);
    write32(db_addr(1, 0), 32'd1);
    expect_event(EVT_DB_NO_QUEUE, 1, 1);
    queue_config(QOP_CREATE_SQ, 1, 64'h0000_0041_0000_0000, 63, 1, 0);
    check(events.size() == 0, "extra doorbell events");
  endtask

  task automatic step_msix();
    logic [63:0] word;
    longint start;
    ep_msix_en <= 1'b1;

    // Reset state, then an entry written by dwords
    expect32(MsixTable + 16 * 2 + 12, 32'h1);
    program_vector(1, 64'h0000_00AB_FEE0_1000, 32'h0000_0041, 1'b0);
    expect64(MsixTable + 16, 64'h0000_00AB_FEE0_1000);
    expect64(MsixTable + 16 + 8, 64'h0000_0000_0000_0041);
    bar_write(MsixTable + 16 + 8, 64'h0000_0000_0000_7700, 8'h02);
    expect64(MsixTable + 16 + 8, 64'h0000_0000_0000_7741);
    program_vector(1, 64'h0000_00AB_FEE0_1000, 32'h0000_0041, 1'b0);
    expect64(MsixTable + 16 * NQ, '0);

    // Admin CQE on vector 0, then I/O CQE on vector 1
    program_vector(0, 64'h0000_0000_FEE0_0000, 32'h0000_0040, 1'b0);
    backpressure = 0;
    repeat (4) @(posedge clk);
    start = cycle;
    raise_irq(0, 0);
    expect_message(64'h0000_0000_FEE0_0000, 32'h40);
    backpressure = 30;
    raise_irq(1, 1);
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41);

    // Masked vector sets its pending bit and fires when unmasked
    program_vector(2, 64'h0000_0000_FEE0_2000, 32'h0000_0042, 1'b1);
    raise_irq(2, 2);
    expect_no_message(20);
    expect64(MsixPba, 64'h4);
    write32(MsixTable + 16 * 2 + 12, 32'h0);
    expect_message(64'h0000_0000_FEE0_2000, 32'h42);
    expect64(MsixPba, 64'h0);

    // Function mask
    ep_msix_fmask <= 1'b1;
    raise_irq(1, 1);
    expect_no_message(20);
    expect64(MsixPba, 64'h2);
    ep_msix_fmask <= 1'b0;
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41);

    // Aggregation threshold of four, except with coalescing disabled
    coal_thr  <= 8'd3;
    coal_time <= 8'd255;
    repeat (3) raise_irq(1, 1);
    expect_no_message(20);
    raise_irq(1, 1);
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41);
    coal_dis[1] <= 1'b1;
    raise_irq(1, 1);
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41);
    coal_dis[1] <= 1'b0;

    // Aggregation time of one unit
    coal_time   <= 8'd1;
    raise_irq(1, 1);
    start = cycle;
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41, 2 * TickCycles + 20);
    check(cycle - start <= TickCycles + 20, "aggregation time exceeded");
    coal_thr  <= 8'd0;
    coal_time <= 8'd0;

    // A table write in the cycle of an interrupt: the message uses the old entry
    backpressure = 0;
    fork
      write32(MsixTable + 16 + 8, 32'h0000_0099);
      begin
        while (!(msix.req_valid && msix.req_ready)) @(posedge clk);
        irqev.valid  <= 1'b1;
        irqev.cqid   <= 8'd1;
        irqev.vector <= 8'd1;
        irqev.ien    <= 1'b1;
        @(posedge clk);
        irqev.valid <= 1'b0;
      end
    join
    expect_message(64'h0000_00AB_FEE0_1000, 32'h41);
    raise_irq(1, 1);
    expect_message(64'h0000_00AB_FEE0_1000, 32'h99);
    backpressure = 30;
    bar_read(MsixTable + 16 + 8, word);
    check(word[31:0] == 32'h99, "table data after write");
    ep_msix_en <= 1'b0;
  endtask

  // Each half of a table entry is rewritten alone, the data word first, and the other half and
  // every other entry must keep their values.
  task automatic step_msix_rewrite();
    logic [63:0] address[NQ];
    logic [31:0] data[NQ];
    ep_msix_en <= 1'b1;
    for (int v = 0; v < NQ; v++) begin
      address[v] = 64'h0000_00C0_FEE0_0000 | 64'(v << 4);
      data[v] = 32'h0000_0100 | 32'(v);
      program_vector(v, address[v], data[v], 1'b0);
    end

    // Address by its low dword, then as a whole qword
    data[3] = 32'h0000_5A03;
    write32(MsixTable + 16 * 3 + 8, data[3]);
    address[3][31:0] = 32'hFEE0_3330;
    write32(MsixTable + 16 * 3, address[3][31:0]);
    expect64(MsixTable + 16 * 3 + 8, {32'd0, data[3]});
    address[3] = 64'h0000_00C3_FEE0_3340;
    bar_write(MsixTable + 16 * 3, address[3], 8'hFF);
    expect64(MsixTable + 16 * 3, address[3]);
    expect64(MsixTable + 16 * 3 + 8, {32'd0, data[3]});
    raise_irq(3, 3);
    expect_message(address[3], data[3]);

    // Data by a byte, then the vector control alone
    data[5][15:8] = 8'hA5;
    bar_write(MsixTable + 16 * 5 + 8, 64'h0000_0000_0000_A500, 8'h02);
    expect64(MsixTable + 16 * 5, address[5]);
    write32(MsixTable + 16 * 5 + 12, 32'h1);
    expect64(MsixTable + 16 * 5 + 8, {32'd1, data[5]});
    raise_irq(5, 5);
    expect_no_message(20);
    write32(MsixTable + 16 * 5 + 12, 32'h0);
    expect_message(address[5], data[5]);
    expect64(MsixTable + 16 * 5, address[5]);

    for (int v = 0; v < NQ; v++) begin
      expect64(MsixTable + 16 * v, address[v]);
      expect64(MsixTable + 16 * v + 8, {32'd0, data[v]});
    end
    ep_msix_en <= 1'b0;
  endtask

  // Random events against a per-vector model of aggregation, masking and pending bits.
  // Masks change only between bursts of events, so the model needs no cycle timing.
  task automatic step_irq_random();
    int expected[NQ];
    int seen[NQ];
    int count[NQ];
    bit pending[NQ];
    bit masked[NQ];
    int thr;
    int gap;
    ep_msix_en <= 1'b1;
    coal_time  <= 8'd255;
    for (int v = 0; v < NQ; v++) begin
      program_vector(v, 64'h0000_0000_FEE0_0000 + 64'(v * 16), 32'h100 + v, 1'b0);
      expected[v] = 0;
      seen[v] = 0;
      count[v] = 0;
      pending[v] = 0;
      masked[v] = 0;
    end
    check(messages.size() == 0, "messages left before the random step");

    for (int phase = 0; phase < 6; phase++) begin
      thr = $urandom_range(3);
      coal_thr <= 8'(thr);
      coal_dis <= NQ'($urandom);
      for (int v = 0; v < NQ; v++) begin
        masked[v] = ($urandom_range(3) == 0);
        write32(MsixTable + v * 16 + 12, {31'd0, masked[v]});
      end
      backpressure = 85;
      repeat (2) @(posedge clk);

      // Events
      for (int n = 0; n < 40; n++) begin
        int cqid = $urandom_range(NQ - 1);
        int vector = $urandom_range(NQ - 1);
        bit ien = ($urandom_range(7) != 0);
        irqev.valid  <= 1'b1;
        irqev.cqid   <= QID_W'(cqid);
        irqev.vector <= VEC_W'(vector);
        irqev.ien    <= ien;
        do @(posedge clk); while (!irqev.ready);
        gap = ($urandom_range(3) == 0) ? 1 : 0;
        if (gap != 0 || n == 39) irqev.valid <= 1'b0;
        repeat (gap) @(posedge clk);
        if (ien) begin
          if (cqid == 0 || coal_dis[vector] || count[vector] >= thr) begin
            count[vector] = 0;
            if (masked[vector]) pending[vector] = 1;
            else expected[vector]++;
          end else begin
            count[vector]++;
          end
        end
      end
      repeat (60) @(posedge clk);

      // Unmask everything; pending vectors fire once each
      for (int v = 0; v < NQ; v++) begin
        if (masked[v]) begin
          write32(MsixTable + v * 16 + 12, 32'h0);
          if (pending[v]) expected[v]++;
          pending[v] = 0;
          masked[v]  = 0;
        end
      end
      backpressure = 30;
      repeat (60) @(posedge clk);
      while (messages.size() != 0) begin
        message_seen_t message = messages.pop_front();
        int v = int'(message.data) - 32'h100;
        if (v < 0 || v >= NQ || message.addr != 64'h0000_0000_FEE0_0000 + 64'(v * 16)) begin
          $error("random step: message %h to %h", message.data, message.addr);
          errors++;
        end else begin
          seen[v]++;
        end
      end
      for (int v = 0; v < NQ; v++) begin
        if (seen[v] != expected[v]) begin
          $error("phase %0d vector %0d: %0d messages, expected %0d", phase, v, seen[v],
                 expected[v]);
          errors++;
        end
      end
    end
    coal_thr <= 8'd0;
    coal_dis <= '0;
    program_vector(1, 64'h0000_00AB_FEE0_1000, 32'h0000_0099, 1'b0);
    ep_msix_en <= 1'b0;
  endtask

  task automatic step_msi_intx();
    // INTMS and INTMC
    write32(32'h0C, 32'h0000_0005);
    expect32(32'h0C, 32'h0000_0005);
    write32(32'h10, 32'h0000_0001);
    expect32(32'h10, 32'h0000_0004);

    // MSI with two vectors: vector 3 folds to 1
    ep_msi_en  <= 1'b1;
    ep_msi_mme <= 3'd1;
    raise_irq(1, 3);
    expect_message(ep_msi_addr, 32'h4A21);
    write32(32'h0C, 32'h0000_0002);
    raise_irq(1, 3);
    expect_no_message(20);
    write32(32'h10, 32'h0000_0002);
    expect_message(ep_msi_addr, 32'h4A21);
    ep_msi_en  <= 1'b0;

    // INTx level from posted entries, masked by INTM bit 0
    cq_tail[1] <= 16'd3;
    repeat (4) @(posedge clk);
    check(ep_intx == 1'b1, "INTx not asserted");
    write32(32'h0C, 32'h0000_0001);
    repeat (4) @(posedge clk);
    check(ep_intx == 1'b0, "INTx not masked");
    write32(32'h10, 32'h0000_0001);
    write32(db_addr(1, 1), 32'd3);
    repeat (6) @(posedge clk);
    check(ep_intx == 1'b0, "INTx left high after the head caught up");
    cq_tail[1] <= 16'd0;
    write32(32'h10, 32'h0000_0004);
  endtask

  task automatic step_controller_reset();
    logic [GEN_W-1:0] gen;
    gen = ctrl.gen;

    // The drain waits for the host side, then the FTL abort
    dma_busy <= 1'b1;
    write32(32'h14, 32'h0046_0000);
    repeat (20) @(posedge clk);
    check(ctrl.quiesce && !ctrl.run && !ftl_abort_req, "drain did not wait for dma");
    expect32(32'h1C, 32'h1, 32'h1);
    dma_busy <= 1'b0;
    wait_csts(CSTS_RDY, 1'b0, 400);
    check(ctrl.gen != gen, "generation not advanced");
    check(!qstate.sq_valid[1] && !qstate.cq_valid[0], "queues survived the reset");

    // First access after the reset, then what the reset kept
    expect32(32'h24, 32'h000F_0007);
    expect64(MsixTable + 16, 64'h0000_00AB_FEE0_1000);
    write32(db_addr(0, 0), 32'd1);
    expect_event(EVT_DB_NO_QUEUE, 0, 1);
    enable_controller();
  endtask

  task automatic step_shutdown();
    write32(32'h14, 32'h0046_4001);
    repeat (10) @(posedge clk);
    expect32(32'h1C, 32'h5, 32'hD);
    check(ctrl.shutdown, "shutdown not signalled");
    flush_pulse <= 1'b1;
    @(posedge clk);
    flush_pulse <= 1'b0;
    repeat (4) @(posedge clk);
    expect32(32'h1C, 32'h9, 32'hD);
    disable_controller();
    expect32(32'h1C, 32'h0);
  endtask

  task automatic step_invalid_enable();
    write32(32'h14, 32'h0046_0081);
    repeat (20) @(posedge clk);
    expect32(32'h1C, 32'h2);
    write32(32'h14, 32'h0046_0000);
    repeat (ClearCycles + 60) @(posedge clk);
    expect32(32'h1C, 32'h0);
    fetch_cfs <= 1'b1;
    @(posedge clk);
    fetch_cfs <= 1'b0;
    expect32(32'h1C, 32'h2, 32'h2);
    write32(32'h14, 32'h0046_0001);
    repeat (40) @(posedge clk);
    disable_controller();
    expect32(32'h1C, 32'h0);

    // One AQA size of zero is enough to refuse the enable
    begin
      logic [31:0] aqa;
      read32(32'h24, aqa);
      write32(32'h24, {aqa[31:16], 16'h0000});
      write32(32'h14, 32'h0046_0001);
      repeat (20) @(posedge clk);
      expect32(32'h1C, 32'h2);
      write32(32'h14, 32'h0046_0000);
      repeat (ClearCycles + 60) @(posedge clk);
      expect32(32'h1C, 32'h0);
      write32(32'h24, aqa);
    end
  endtask

  task automatic step_nssr();
    bit pulse = 0;
    enable_controller();
    fork
      write32(32'h20, NssrMagic);
      begin
        for (int i = 0; i < 60; i++) begin
          @(posedge clk);
          if (ep_subsys_reset) pulse = 1;
        end
      end
    join
    check(pulse, "no subsystem reset pulse");
    expect32(32'h1C, 32'h10, 32'h10);
    wait_csts(CSTS_RDY, 1'b0, 400);
    while (ctrl.clear_next) @(posedge clk);
    expect32(32'h14, 32'h0);
    expect32(32'h24, 32'h0);
    expect32(MsixTable + 16 + 12, 32'h1);
    expect64(MsixTable + 16, '0);
    expect32(32'h1C, 32'h10);
    // NSSRO clears only where a 1 is written to it
    write32(32'h1C, 32'h0);
    expect32(32'h1C, 32'h10);
    write32(32'h1C, 32'h10);
    expect32(32'h1C, 32'h0);
  endtask

  task automatic step_flr();
    bit done_seen = 0;
    write32(32'h24, 32'h000F_0007);
    write32(32'h28, 32'h0001_0000);
    write32(32'h30, 32'h0002_0000);
    enable_controller();
    ep_flr_req <= 1'b1;
    @(posedge clk);
    ep_flr_req <= 1'b0;
    for (int i = 0; i < 4 * ClearCycles && !done_seen; i++) begin
      @(posedge clk);
      if (ep_flr_done) done_seen = 1;
    end
    check(done_seen, "no FLR done");
    expect32(32'h1C, 32'h0);
    expect32(32'h14, 32'h0);
    expect32(32'h28, 32'h0);

    // An FLR during the drain of a controller reset joins it and clears function state
    write32(32'h24, 32'h000F_0007);
    enable_controller();
    write32(MsixTable + 12, 32'h0);
    dma_busy <= 1'b1;
    write32(32'h14, 32'h0046_0000);
    repeat (10) @(posedge clk);
    ep_flr_req <= 1'b1;
    @(posedge clk);
    ep_flr_req <= 1'b0;
    repeat (10) @(posedge clk);
    dma_busy <= 1'b0;
    done_seen = 0;
    for (int i = 0; i < 4 * ClearCycles && !done_seen; i++) begin
      @(posedge clk);
      if (ctrl.clear_next) check(ctrl.clear_func_next, "joined FLR cleared without clear_func");
      if (ep_flr_done) done_seen = 1;
    end
    check(done_seen, "no FLR done for the joined FLR");
    expect32(32'h24, 32'h0);
    expect32(MsixTable + 12, 32'h1);
  endtask

  // RESETS THAT MEET
  task automatic count_clear_starts(input int cycles, output int starts, output int done_pulses,
                                    output int clear_length);
    int length = 0;
    starts = 0;
    done_pulses = 0;
    clear_length = 0;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (ctrl.clear_start_next) starts++;
      if (ep_flr_done) done_pulses++;
      length = ctrl.clear_next ? length + 1 : 0;
      if (length > clear_length) clear_length = length;
    end
  endtask

  task automatic step_resets_meet();
    int starts;
    int done_pulses;
    int clear_length;
    int rdy_low;
    logic [31:0] csts;

    // An FLR during the clear of an NSSR restarts the clear once, as a function clear
    enable_controller();
    write32(32'h20, NssrMagic);
    while (!ctrl.clear_next) @(posedge clk);
    repeat (40) @(posedge clk);
    fork
      begin
        ep_flr_req <= 1'b1;
        @(posedge clk);
        ep_flr_req <= 1'b0;
      end
      count_clear_starts(3 * ClearCycles, starts, done_pulses, clear_length);
    join
    check(starts == 1, $sformatf("FLR during a clear gave %0d clear starts, expected 1", starts));
    check(done_pulses == 1, $sformatf("%0d FLR done pulses, expected 1", done_pulses));
    check(clear_length >= ClearCycles, "the clear did not restart for the FLR");
    expect32(32'h1C, 32'h10, 32'h11);
    write32(32'h1C, 32'h10);

    // CC.EN written 1 again during the drain: RDY still falls, then the controller
    // enables by itself
    write32(32'h24, 32'h000F_0007);
    enable_controller();
    dma_busy <= 1'b1;
    write32(32'h14, 32'h0046_0000);
    repeat (20) @(posedge clk);
    write32(32'h14, 32'h0046_0001);
    dma_busy <= 1'b0;
    rdy_low = 0;
    for (int i = 0; i < 2 * ClearCycles; i++) begin
      @(posedge clk);
      if (!ctrl.csts[CSTS_RDY]) rdy_low++;
      if (rdy_low != 0 && ctrl.csts[CSTS_RDY]) break;
    end
    check(rdy_low != 0, "RDY never fell after CC.EN was written 0 and 1 in the drain");
    wait_csts(CSTS_RDY, 1'b1, 200);
    expect32(32'h1C, 32'h1, 32'h3);

    // rst_n for one cycle during the clear of a controller reset: every register resets, a
    // BAR0 address offered while rst_n is low is lost, and the clear starts over
    write32(32'h14, 32'h0046_0000);
    while (!ctrl.clear_next) @(posedge clk);
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    awvalid <= 1'b1;
    awaddr <= 32'h24;
    arvalid <= 1'b1;
    araddr <= 32'h24;
    @(posedge clk);
    awvalid <= 1'b0;
    arvalid <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    check(ctrl.clear_next === 1'b1, "no clear after rst_n");
    expect32(32'h24, 32'h0);
    expect32(32'h14, 32'h0);
    while (ctrl.clear_next) @(posedge clk);
    expect32(32'h1C, 32'h0);
  endtask

  // ARBITRATION METHOD
  // CC.AMS 001b enables only where weighted round robin is built
  task automatic step_ams();
    write32(32'h24, 32'h000F_0007);
    write32(32'h14, 32'h0046_0801);
    repeat (20) @(posedge clk);
    if (WRR_EN) begin
      wait_csts(CSTS_RDY, 1'b1, 200);
      expect32(32'h1C, 32'h1, 32'h3);
    end else begin
      expect32(32'h1C, 32'h2, 32'h3);
    end
    write32(32'h14, 32'h0046_0800);
    wait_csts(CSTS_RDY, 1'b0, 400);
    repeat (ClearCycles + 60) @(posedge clk);
    expect32(32'h1C, 32'h0, 32'h3);
  endtask

  // MAIN
  initial begin
    int seed;
    int max_cycles;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));

    if (!$value$plusargs("test=%s", test)) test = "smoke";

    fork
      if (test == "msix_rewrite") begin
        $display("%0t step reset", $time);
        step_reset();
        $display("%0t step msix rewrite", $time);
        step_msix_rewrite();
        repeat (10) @(posedge clk);
      end else begin
        $display("%0t step reset", $time);
        step_reset();
        $display("%0t step identity", $time);
        step_identity();
        $display("%0t step admin registers", $time);
        step_admin_registers();
        $display("%0t step enable", $time);
        step_enable();
        $display("%0t step doorbells", $time);
        step_doorbells();
        $display("%0t step msix", $time);
        step_msix();
        $display("%0t step irq random", $time);
        step_irq_random();
        $display("%0t step msi intx", $time);
        step_msi_intx();
        $display("%0t step controller reset", $time);
        step_controller_reset();
        $display("%0t step shutdown", $time);
        step_shutdown();
        $display("%0t step invalid enable", $time);
        step_invalid_enable();
        $display("%0t step nssr", $time);
        step_nssr();
        $display("%0t step flr", $time);
        step_flr();
        $display("%0t step ams", $time);
        step_ams();
        $display("%0t step resets meet", $time);
        step_resets_meet();
        repeat (10) @(posedge clk);
      end
      begin
        repeat (max_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    if (events.size() != 0) begin
      $error("%0d unexpected doorbell events", events.size());
      errors++;
    end
    if (messages.size() != 0) begin
      $error("%0d unexpected interrupt messages", messages.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "regs test failed");
    end
    $finish;
  end

endmodule
