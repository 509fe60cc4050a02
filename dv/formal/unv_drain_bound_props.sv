// Reset sequencer against a BAR0 master, an FTL and units whose drain times are bounded.
module unv_drain_bound_props
  import unv_pkg::*;
#(
    parameter int unsigned NUM_IOQ  = 4,
    parameter int unsigned NUM_CTX  = 8,
    parameter int unsigned DRAIN_RW = 6,  // R + W, host read and write response bounds
    parameter int unsigned DRAIN_P  = 3,  // FTL write packet bound
    parameter int unsigned DRAIN_A  = 3   // FTL abort acknowledge bound
) (
    input logic        clk,
    input logic        rst_n,
    input logic        bar0_start_in,
    input logic        bar0_aqa_in,
    input logic [31:0] bar0_value_in,
    input logic        dma_busy_in,
    input logic        pi_busy_in,
    input logic        abort_ack_in,
    input logic        admin_load_done_in,
    input logic        db_ready_in,
    input logic        msix_ready_in
);

  localparam int unsigned Bound = 16 + DRAIN_RW + DRAIN_P + DRAIN_A + NUM_CTX + 64;
  localparam int unsigned CountW = $clog2(Bound + 2);

  unv_ctrl_if ctrl ();
  unv_db_if db ();
  unv_msix_if msix ();

  logic [BAR0_ADDR_W-1:0] awaddr;
  logic                   awvalid;
  logic                   awready;
  logic [BAR0_DATA_W-1:0] wdata;
  logic [BAR0_STRB_W-1:0] wstrb;
  logic                   wvalid;
  logic                   wready;
  logic                   bvalid;
  logic                   flr_done;
  logic                   subsys_reset;
  logic                   abort_req;

  unv_formal_bar0 u_bar0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_in(bar0_start_in),
      .aqa_in  (bar0_aqa_in),
      .value_in(bar0_value_in),
      .awaddr  (awaddr),
      .awvalid (awvalid),
      .awready (awready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wvalid  (wvalid),
      .wready  (wready),
      .bvalid  (bvalid)
  );

  unv_regs #(
      .NUM_IOQ(NUM_IOQ),
      .NUM_CTX(NUM_CTX),
      .SGL_EN (1'b0),
      .PI_EN  (1'b0),
      .WRR_EN (1'b0)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bar0_awid    ('0),
      .s_bar0_awaddr  (awaddr),
      .s_bar0_awlen   ('0),
      .s_bar0_awsize  (3'd3),
      .s_bar0_awburst (2'b01),
      .s_bar0_awvalid (awvalid),
      .s_bar0_awready (awready),
      .s_bar0_wdata   (wdata),
      .s_bar0_wstrb   (wstrb),
      .s_bar0_wlast   (1'b1),
      .s_bar0_wvalid  (wvalid),
      .s_bar0_wready  (wready),
      .s_bar0_bid     (),
      .s_bar0_bresp   (),
      .s_bar0_bvalid  (bvalid),
      .s_bar0_bready  (1'b1),
      .s_bar0_arid    ('0),
      .s_bar0_araddr  ('0),
      .s_bar0_arlen   ('0),
      .s_bar0_arsize  (3'd3),
      .s_bar0_arburst (2'b01),
      .s_bar0_arvalid (1'b0),
      .s_bar0_arready (),
      .s_bar0_rid     (),
      .s_bar0_rdata   (),
      .s_bar0_rresp   (),
      .s_bar0_rlast   (),
      .s_bar0_rvalid  (),
      .s_bar0_rready  (1'b1),
      .ep_flr_req     (1'b0),
      .ep_flr_done    (flr_done),
      .ep_subsys_reset(subsys_reset),
      .ftl_abort_req  (abort_req),
      .ftl_abort_ack  (abort_ack_in && abort_req),
      .ctrl           (ctrl.regs),
      .db             (db.regs),
      .msix           (msix.regs)
  );

  // UNITS
  // The units report busy and flush status as the stated response bounds allow: dma_busy
  // is low from 8 + R + W cycles into quiesce on, pi_busy from 8 + P cycles on, as the
  // top-level checker asserts in simulation.
  assign ctrl.admin_load_done = admin_load_done_in;
  assign ctrl.fw_cfs = 1'b0;
  assign ctrl.fetch_cfs = 1'b0;
  assign ctrl.dma_busy = dma_busy_in;
  assign ctrl.pi_busy = pi_busy_in;
  assign ctrl.cmd_busy = 1'b0;
  assign ctrl.flush_done = 1'b0;
  assign db.ready = db_ready_in;
  assign msix.req_ready = msix_ready_in;
  assign msix.rsp_valid = 1'b0;
  assign msix.rsp_rdata = '0;

  // DRAIN WINDOW
  // Counts from the first cycle CC.EN reads 0 while CSTS.RDY is 1, until RDY falls.
  logic              en_q;
  logic              rdy;
  logic              draining;
  logic [CountW-1:0] elapsed;
  logic [CountW-1:0] quiet;
  logic [CountW-1:0] abort_wait;

  assign rdy = ctrl.csts[CSTS_RDY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      draining <= 1'b0;
      elapsed <= '0;
      quiet <= '0;
      abort_wait <= '0;
    end else begin
      en_q <= ctrl.cc[CC_EN];
      if (!rdy) begin
        draining <= 1'b0;
      end else if (en_q && !ctrl.cc[CC_EN]) begin
        draining <= 1'b1;
      end
      elapsed <= (draining && rdy) ? elapsed + 1'b1 : '0;
      quiet <= ctrl.quiesce ? ((quiet == '1) ? quiet : quiet + 1'b1) : '0;
      abort_wait <= abort_req ? abort_wait + 1'b1 : '0;
    end
  end

  // RESET FIRST, THEN BOUNDED UNITS AND FTL
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (int'(quiet) >= 8 + DRAIN_RW) assume (!dma_busy_in);
    if (int'(quiet) >= 8 + DRAIN_P) assume (!pi_busy_in);
    if (int'(abort_wait) >= DRAIN_A) assume (abort_ack_in);
  end

  // PROPERTY
  // CSTS.RDY falls within 16 + R + W + P + A + NUM_CTX + 64 cycles of CC.EN falling.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      a_rdy_within_bound : assert (int'(elapsed) + 1 < Bound);
      c_fall_busy : cover (en_q && !ctrl.cc[CC_EN] && rdy && dma_busy_in && pi_busy_in);
      c_drain_done : cover (draining && !rdy);
    end
  end

  logic unused;
  assign unused = ^{flr_done, subsys_reset, db.valid, msix.req_valid,
                    ctrl.run, ctrl.clear_next, ctrl.gen};

endmodule
