// Reset sequencer and host DMA against a BAR0 master, a host and free requests from the units.
module unv_drain_issue_props
  import unv_pkg::*;
#(
    parameter int unsigned NUM_IOQ = 4,
    parameter int unsigned NUM_CTX = 8,
    parameter bit QUIET_START = 1'b0  // cover runs: a narrowed environment, see RESET FIRST
) (
    input logic               clk,
    input logic               rst_n,
    input logic               bar0_start_in,
    input logic               bar0_aqa_in,
    input logic [       31:0] bar0_value_in,
    input logic               admin_load_done_in,
    input logic               db_ready_in,
    input logic               msix_ready_in,
    input logic               abort_ack_in,
    input logic               awready_in,
    input logic               wready_in,
    input logic               bvalid_in,
    input logic               arready_in,
    input logic               master_en_in,
    // requests of the other units, left free
    input logic               fetch_valid_in,
    input logic [HADDR_W-1:0] fetch_addr_in,
    input logic [ XLEN_W-1:0] fetch_len_in,
    input logic [ FTAG_W-1:0] fetch_tag_in,
    input logic               list_valid_in,
    input logic [HADDR_W-1:0] list_addr_in,
    input logic [ XLEN_W-1:0] list_len_in,
    input logic [ LTAG_W-1:0] list_tag_in,
    input logic               seg_valid_in,
    input logic [  CTX_W-1:0] seg_ctx_in,
    input logic               seg_dir_in,
    input logic [HADDR_W-1:0] seg_haddr_in,
    input logic [ XLEN_W-1:0] seg_len_in,
    input logic [        1:0] seg_target_in,
    input logic [CHUNK_W-1:0] seg_chunk_in,
    input logic [       11:0] seg_boff_in,
    input logic               seg_last_in,
    input logic               seg_err_in,
    input logic               cqe_valid_in,
    input logic [HADDR_W-1:0] cqe_addr_in,
    input logic               irq_valid_in,
    input logic [HADDR_W-1:0] irq_addr_in,
    input logic               land_ready_in,
    input logic               src_ready_in,
    input logic               src_rsp_in,
    input logic               evt_ready_in
);

  unv_ctrl_if ctrl ();
  unv_db_if db ();
  unv_msix_if msix ();
  unv_rd_if #(.TAG_W(FTAG_W)) fetch_rd ();
  unv_rd_if #(.TAG_W(LTAG_W)) list_rd ();
  unv_seg_if seg ();
  unv_xdone_if xdone ();
  unv_blkchk_if blkchk ();
  assign xdone.open_valid = 1'b0;
  assign xdone.open_ctx = '0;
  assign blkchk.open_valid = 1'b0;
  assign blkchk.open_chunk = '0;
  assign blkchk.blk_valid = 1'b0;
  assign blkchk.blk_ctx = '0;
  assign blkchk.blk_chunk = '0;
  assign blkchk.taken_valid = 1'b0;
  assign blkchk.taken_chunk = '0;
  assign blkchk.taken_count = '0;
  assign blkchk.land_valid = 1'b0;
  assign blkchk.land_chunk = '0;
  assign blkchk.land_count = '0;
  assign blkchk.blk_ok = 1'b0;
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_hwr_if cqe_wr ();
  unv_hwr_if irq_wr ();
  unv_event_if evt ();

  logic [BAR0_ADDR_W-1:0] bar0_awaddr;
  logic                   bar0_awvalid;
  logic                   bar0_awready;
  logic [BAR0_DATA_W-1:0] bar0_wdata;
  logic [BAR0_STRB_W-1:0] bar0_wstrb;
  logic                   bar0_wvalid;
  logic                   bar0_wready;
  logic                   bar0_bvalid;
  logic                   flr_done;
  logic                   subsys_reset;
  logic                   abort_req;

  logic [    HADDR_W-1:0] awaddr;
  logic [            7:0] awlen;
  logic                   awvalid;
  logic                   wlast;
  logic                   wvalid;
  logic                   bready;
  logic [      HID_W-1:0] arid;
  logic [    HADDR_W-1:0] araddr;
  logic [            7:0] arlen;
  logic                   arvalid;
  logic                   rready;
  logic [            7:0] writes_open;
  logic [            7:0] reads_open;

  unv_formal_bar0 u_bar0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_in(bar0_start_in),
      .aqa_in  (bar0_aqa_in),
      .value_in(bar0_value_in),
      .awaddr  (bar0_awaddr),
      .awvalid (bar0_awvalid),
      .awready (bar0_awready),
      .wdata   (bar0_wdata),
      .wstrb   (bar0_wstrb),
      .wvalid  (bar0_wvalid),
      .wready  (bar0_wready),
      .bvalid  (bar0_bvalid)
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
      .s_bar0_awaddr  (bar0_awaddr),
      .s_bar0_awlen   ('0),
      .s_bar0_awsize  (3'd3),
      .s_bar0_awburst (2'b01),
      .s_bar0_awvalid (bar0_awvalid),
      .s_bar0_awready (bar0_awready),
      .s_bar0_wdata   (bar0_wdata),
      .s_bar0_wstrb   (bar0_wstrb),
      .s_bar0_wlast   (1'b1),
      .s_bar0_wvalid  (bar0_wvalid),
      .s_bar0_wready  (bar0_wready),
      .s_bar0_bid     (),
      .s_bar0_bresp   (),
      .s_bar0_bvalid  (bar0_bvalid),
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

  unv_dma #(
      .NUM_RTAGS(4)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_host_awid     (),
      .m_host_awaddr   (awaddr),
      .m_host_awlen    (awlen),
      .m_host_awsize   (),
      .m_host_awburst  (),
      .m_host_awvalid  (awvalid),
      .m_host_awready  (awready_in),
      .m_host_wdata    (),
      .m_host_wstrb    (),
      .m_host_wlast    (wlast),
      .m_host_wvalid   (wvalid),
      .m_host_wready   (wready_in),
      .m_host_bid      ('0),
      .m_host_bresp    ('0),
      .m_host_bvalid   (bvalid_in && (writes_open != '0)),
      .m_host_bready   (bready),
      .m_host_arid     (arid),
      .m_host_araddr   (araddr),
      .m_host_arlen    (arlen),
      .m_host_arsize   (),
      .m_host_arburst  (),
      .m_host_arvalid  (arvalid),
      .m_host_arready  (arready_in),
      .m_host_rid      ('0),
      .m_host_rdata    ('0),
      .m_host_rresp    ('0),
      .m_host_rlast    (1'b0),
      .m_host_rvalid   (1'b0),
      .m_host_rready   (rready),
      .ep_max_payload  (3'd1),
      .ep_max_read_req (3'd1),
      .ep_bus_master_en(master_en_in),
      .ctrl            (ctrl.dma),
      .fetch_rd        (fetch_rd.dma),
      .list_rd         (list_rd.dma),
      .seg             (seg.dma),
      .xdone           (xdone.dma),
      .blkchk          (blkchk.dma),
      .land_wr         (land_wr.src),
      .src_rd          (src_rd.src),
      .cqe_wr          (cqe_wr.dma),
      .irq_wr          (irq_wr.dma),
      .evt             (evt.src)
  );

  // OTHER UNITS
  // Their status is free, and so are their requests to the host DMA.
  assign ctrl.admin_load_done = admin_load_done_in;
  assign ctrl.fw_cfs = 1'b0;
  assign ctrl.fetch_cfs = 1'b0;
  assign ctrl.pi_busy = 1'b0;
  assign ctrl.cmd_busy = 1'b0;
  assign ctrl.flush_done = 1'b0;
  assign db.ready = db_ready_in;
  assign msix.req_ready = msix_ready_in;
  assign msix.rsp_valid = 1'b0;
  assign msix.rsp_rdata = '0;

  assign fetch_rd.req_valid = fetch_valid_in;
  assign fetch_rd.req_addr = fetch_addr_in;
  assign fetch_rd.req_len = fetch_len_in;
  assign fetch_rd.req_tag = fetch_tag_in;
  assign list_rd.req_valid = list_valid_in;
  assign list_rd.req_addr = list_addr_in;
  assign list_rd.req_len = list_len_in;
  assign list_rd.req_tag = list_tag_in;
  assign seg.valid = seg_valid_in;
  assign seg.ctx = seg_ctx_in;
  assign seg.dir = seg_dir_in ? DIR_H2C : DIR_C2H;
  assign seg.haddr = seg_haddr_in;
  assign seg.len = seg_len_in;
  assign seg.target = unv_seg_target_e'(seg_target_in);
  assign seg.chunk = seg_chunk_in;
  assign seg.boff = seg_boff_in;
  assign seg.last = seg_last_in;
  assign seg.more = 1'b0;
  assign seg.err = seg_err_in;
  assign seg.status = '0;
  assign cqe_wr.valid = cqe_valid_in;
  assign cqe_wr.addr = cqe_addr_in;
  assign cqe_wr.data = '0;
  assign cqe_wr.len = 5'd16;
  assign irq_wr.valid = irq_valid_in;
  assign irq_wr.addr = irq_addr_in;
  assign irq_wr.data = '0;
  assign irq_wr.len = 5'd4;
  assign land_wr.ready = land_ready_in;
  assign land_wr.done = '0;
  assign src_rd.req_ready = src_ready_in;
  assign src_rd.rsp_valid = src_rsp_in;
  assign src_rd.rsp_data = '0;
  assign evt.ready = evt_ready_in;

  // Reads never return here, so every accepted AR stays open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + 8'(awvalid && awready_in) -
          8'(bvalid_in && bready && writes_open != '0);
      if (arvalid && arready_in && reads_open != '1) begin
        reads_open <= reads_open + 1'b1;
      end
    end
  end

  // DRAIN WINDOW
  // Opens when CC.EN reads 0 after reading 1 and closes when the sequencer's clear ends.
  // Requests may still start in the first two cycles, while the enable change passes the
  // sequencer and the request registers.
  localparam int unsigned Settle = 3;

  logic       en_q;
  logic       clear_q;
  logic       window;
  logic [1:0] since_fall;
  logic       aw_open_q;
  logic       ar_open_q;
  logic       new_aw;
  logic       new_ar;
  logic       unit_clear;  // the units' clear, a cycle behind the announcement

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      clear_q <= 1'b1;
      unit_clear <= 1'b1;
      window <= 1'b0;
      since_fall <= '0;
      aw_open_q <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      en_q <= ctrl.cc[CC_EN];
      unit_clear <= ctrl.clear_next;
      clear_q <= unit_clear;
      if (clear_q && !unit_clear) begin
        window <= 1'b0;
      end else if (en_q && !ctrl.cc[CC_EN]) begin
        window <= 1'b1;
      end
      if (!window || (clear_q && !unit_clear)) begin
        since_fall <= '0;
      end else if (since_fall != 2'd3) begin
        since_fall <= since_fall + 1'b1;
      end
      aw_open_q <= awvalid && !awready_in;
      ar_open_q <= arvalid && !arready_in;
    end
  end

  assign new_aw = awvalid && !aw_open_q;
  assign new_ar = arvalid && !ar_open_q;

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  // A cover run may narrow the environment so that the solver gets through the clear that
  // follows reset (NUM_CTX + 64 cycles) and the enable. The units stay idle until CC.EN is first
  // set, then only the fetch unit reads and the completion unit writes, at fixed addresses and
  // tag, the BAR0 master writes AQA and CC values that enable and disable the controller, reads
  // are taken at once and never answered, write responses never come, and only AWREADY, WREADY
  // and the FTL abort acknowledge are left free among the ready inputs. Every such trace is
  // also one of the proof's free environment.
  logic enabled_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_once <= 1'b0;
    end else if (ctrl.cc[CC_EN]) begin
      enabled_once <= 1'b1;
    end
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (QUIET_START) begin
      assume (!list_valid_in && !seg_valid_in && !irq_valid_in);
      assume (fetch_addr_in == 64'h1000 && fetch_len_in == XLEN_W'(64) && fetch_tag_in == '0 &&
              cqe_addr_in == 64'h2000);
      assume (master_en_in && db_ready_in && msix_ready_in && land_ready_in && src_ready_in &&
              evt_ready_in && arready_in && !bvalid_in && !src_rsp_in);
      assume (!bar0_start_in || !ctrl.clear_next);
      assume (bar0_aqa_in ? (bar0_value_in == 32'h001F_001F) :
              (bar0_value_in == 32'h0046_0001 || bar0_value_in == 32'h0046_0000));
      if (!enabled_once) begin
        assume (!fetch_valid_in && !cqe_valid_in);
      end
    end
  end

  // INDUCTION INVARIANTS
  // Sequencer states as encoded in unv_regs_ctrl: 0 to 9, with 7 quiesce, 8 abort and 9 clear.
  // These are proved like the property, and only let the induction skip unreachable states.
  logic [3:0] seq;
  logic       seq_draining;

  assign seq = 4'(u_regs.u_ctrl.seq_q);
  assign seq_draining = seq == 4'd7 || seq == 4'd8 || seq == 4'd9;

  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      h_valid_state : assert (seq <= 4'd9);
      h_clear_state : assert (ctrl.clear_next == (seq == 4'd9));
      h_quiesce_state : assert (ctrl.quiesce == seq_draining);
      if (window && since_fall != '0 && !(clear_q && !unit_clear)) begin
        h_window_draining : assert (seq_draining || unit_clear);
      end
      h_unit_clear : assert (!unit_clear || seq == 4'd9 || seq == 4'd0);
    end
  end

  // PROPERTY
  // From the third cycle after CC.EN falls until the clear ends, no read or write address
  // is offered that was not already offered in the cycle before.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (window && int'(since_fall) >= Settle - 1) begin
        a_no_new_write : assert (!new_aw);
        a_no_new_read : assert (!new_ar);
      end
      c_write_before : cover (new_aw && ctrl.cc[CC_EN]);
      c_fall_outstanding : cover (en_q && !ctrl.cc[CC_EN] && writes_open != '0 && reads_open != '0);
      c_window : cover (window && int'(since_fall) == 3 && aw_open_q);
    end
  end

  logic unused;
  assign unused = ^{flr_done, subsys_reset, db.valid, db.qid, db.is_cq, db.value, msix.req_valid,
                    ctrl.run, ctrl.gen, awaddr, awlen, wlast, wvalid, arid, araddr, arlen, rready,
                    xdone.valid, land_wr.valid, src_rd.req_valid, evt.valid, fetch_rd.rsp_valid,
                    list_rd.rsp_valid, seg.ready, cqe_wr.ready, irq_wr.ready, fetch_rd.req_ready,
                    list_rd.req_ready, ctrl.dma_busy};

endmodule
