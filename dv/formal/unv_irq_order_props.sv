// Completion, interrupt and host write units against a host that masks and unmasks vectors.
module unv_irq_order_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter int unsigned NUM_CTX = 8,
    parameter bit AFTER_BEAT = 1'b0  // check the message against the CQE's W beat, not its address
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req_in,
    input logic [   2:0] ctx_in,
    input logic [   2:0] sqid_in,
    input logic [NQ-1:0] host_pop,        // the host consumes one CQE and rings the head
    input logic          base_ready_in,
    input logic          awready_in,
    input logic          wready_in,
    input logic          bvalid_in,
    input logic          table_in,        // the host writes one MSI-X table entry
    input logic [   2:0] table_vec_in,
    input logic          table_upper_in,
    input logic          table_mask_in,
    input logic [  15:0] table_data_in,
    input logic          fmask_in,
    input logic [NQ-1:0] coal_dis_in,
    input logic [   1:0] coal_thr_in
);

  localparam int unsigned CtxW = $clog2(NUM_CTX);
  localparam int unsigned CountW = 6;
  localparam int unsigned OrderDepth = 16;
  localparam logic [HADDR_W-1:0] MessageBase = 64'h0000_0100_0000_0000;

  unv_ctrl_if ctrl ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_qbase_if cq_base ();
  unv_cplreq_if cplreq ();
  assign cplreq.pre_valid = 1'b0;
  assign cplreq.pre_sqid  = '0;
  unv_hwr_if cqe_wr ();
  unv_hwr_if irq_wr ();
  unv_irqev_if irqev ();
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
  assign blkchk.land_valid = 1'b0;
  assign blkchk.land_chunk = '0;
  assign blkchk.land_count = '0;
  assign blkchk.blk_ok = 1'b0;
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_event_if evt ();

  logic [HADDR_W-1:0] awaddr;
  logic [        7:0] awlen;
  logic               awvalid;
  logic               wlast;
  logic               wvalid;
  logic               bready;
  logic               arvalid;
  logic               rready;
  logic               intx;
  logic [        7:0] writes_open;

  unv_cpl #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX)
  ) u_cpl (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl.unit),
      .qstate (qstate.cpl),
      .cq_base(cq_base.client),
      .cplreq (cplreq.cpl),
      .cqe_wr (cqe_wr.client),
      .irqev  (irqev.cpl)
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
      .ep_msix_en   (1'b1),
      .ep_msix_fmask(fmask_in),
      .ep_msi_en    (1'b0),
      .ep_msi_addr  ('0),
      .ep_msi_data  ('0),
      .ep_msi_mme   ('0),
      .ep_intx      (intx)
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
      .m_host_arid     (),
      .m_host_araddr   (),
      .m_host_arlen    (),
      .m_host_arsize   (),
      .m_host_arburst  (),
      .m_host_arvalid  (arvalid),
      .m_host_arready  (1'b1),
      .m_host_rid      ('0),
      .m_host_rdata    ('0),
      .m_host_rresp    ('0),
      .m_host_rlast    (1'b0),
      .m_host_rvalid   (1'b0),
      .m_host_rready   (rready),
      .ep_max_payload  (3'd1),
      .ep_max_read_req (3'd1),
      .ep_bus_master_en(1'b1),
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

  // CONTROLLER RUNNING
  assign ctrl.run = 1'b1;
  assign ctrl.quiesce = 1'b0;
  assign ctrl.ftl_discard = 1'b0;
  assign ctrl.clear = 1'b0;
  assign ctrl.clear_func = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;
  assign fwcfg.arb_burst = '0;
  assign fwcfg.arb_lpw = '0;
  assign fwcfg.arb_mpw = '0;
  assign fwcfg.arb_hpw = '0;
  assign fwcfg.mdts = '0;
  assign fwcfg.coal_thr = 8'(coal_thr_in);
  assign fwcfg.coal_time = 8'd1;
  assign fwcfg.coal_dis = coal_dis_in;
  assign fwcfg.wr_quota = '0;
  assign fwcfg.rd_quota = '0;
  assign fwcfg.ns = '0;

  // NO DATA OR READ TRAFFIC
  assign fetch_rd.req_valid = 1'b0;
  assign fetch_rd.req_addr = '0;
  assign fetch_rd.req_len = '0;
  assign fetch_rd.req_tag = '0;
  assign list_rd.req_valid = 1'b0;
  assign list_rd.req_addr = '0;
  assign list_rd.req_len = '0;
  assign list_rd.req_tag = '0;
  assign seg.valid = 1'b0;
  assign seg.ctx = '0;
  assign seg.dir = DIR_C2H;
  assign seg.haddr = '0;
  assign seg.len = '0;
  assign seg.target = unv_seg_target_e'(0);
  assign seg.chunk = '0;
  assign seg.boff = '0;
  assign seg.last = 1'b0;
  assign seg.err = 1'b0;
  assign seg.status = '0;
  assign land_wr.ready = 1'b1;
  assign src_rd.req_ready = 1'b1;
  assign src_rd.rsp_valid = 1'b0;
  assign src_rd.rsp_data = '0;
  assign evt.ready = 1'b1;

  // QUEUES
  // CQ q sits at page q + 1 and has 2 or 3 entries, SQ q completes on CQ q, and CQs 1 and 2
  // share vector 1.
  logic [NQ-1:0][QSZ_W-1:0] head;
  logic [NQ-1:0][QSZ_W-1:0] unreleased;

  function automatic int unsigned vector_of(input int unsigned cq);
    return (cq < 2) ? cq : cq - 1;
  endfunction

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_tail[q] = '0;
      qstate.sq_size[q] = QSZ_W'(3);
      qstate.sq_cqid[q] = QID_W'(q);
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = VEC_W'(vector_of(q));
      qstate.sq_fhead[q] = '0;
      qstate.sq_head[q] = '0;
    end
    qstate.cq_head = head;
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid = '0;
    qstate.grant_count = '0;
  end

  logic [2:0] cq_base_qid_q;

  assign cq_base.req_ready = base_ready_in;
  assign cq_base.rsp_base  = {49'h0, cq_base_qid_q + 3'd1, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_base.rsp_valid <= 1'b0;
    end else begin
      cq_base.rsp_valid <= cq_base.req_valid && cq_base.req_ready;
    end
    cq_base_qid_q <= cq_base.req_qid[2:0];
  end

  // COMPLETIONS
  // One request at a time from the command side, each on a context not in use.
  logic [NUM_CTX-1:0] busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cplreq.valid <= 1'b0;
      cplreq.req <= '0;
      busy <= '0;
    end else begin
      if (cplreq.done_valid) begin
        busy[cplreq.done_ctx[CtxW-1:0]] <= 1'b0;
      end
      if (cplreq.valid && cplreq.ready) begin
        cplreq.valid <= 1'b0;
      end
      if ((!cplreq.valid || cplreq.ready) && req_in && !busy[ctx_in[CtxW-1:0]] &&
          int'(sqid_in) < NQ) begin
        cplreq.valid <= 1'b1;
        cplreq.req.ctx <= CTX_W'(ctx_in[CtxW-1:0]);
        cplreq.req.sqid <= QID_W'(sqid_in);
        cplreq.req.cid <= 16'(ctx_in[CtxW-1:0]);
        busy[ctx_in[CtxW-1:0]] <= 1'b1;
      end
    end
  end

  // MSI-X TABLE WRITES
  // Entry v gets message address MessageBase + 16v, and its vector control is written only
  // after its address, as a host driver does.
  logic [NQ-1:0] address_set;
  logic          table_ok;

  assign table_ok = table_in && int'(table_vec_in) < NQ &&
      (!table_upper_in || address_set[table_vec_in]);
  assign msix.req_valid = table_ok;
  assign msix.req_write = 1'b1;
  assign msix.req_pba = 1'b0;
  assign msix.req_offset = {5'd0, table_vec_in, table_upper_in, 3'd0};
  assign msix.req_wdata = table_upper_in ? {31'd0, table_mask_in, 16'd0, table_data_in} :
      MessageBase + HADDR_W'({table_vec_in, 4'h0});
  assign msix.req_wstrb = '1;
  assign msix.intm = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_set <= '0;
    end else if (msix.req_valid && msix.req_ready && !table_upper_in) begin
      address_set[table_vec_in] <= 1'b1;
    end
  end

  // HOST WRITE CHANNEL
  // Each address is classed as a CQE of a vector or a message to a vector, and the W beats
  // are matched to addresses in order, since every write uses one ID.
  typedef struct packed {
    logic       message;
    logic [2:0] vector;
  } class_t;

  class_t                          aw_class;
  logic                            aw_cqe;
  logic                            aw_message;
  logic                            aw_fire;
  logic                            w_done;
  logic   [$clog2(OrderDepth)-1:0] order_rd;
  logic   [$clog2(OrderDepth)-1:0] order_wr;
  logic   [  $clog2(OrderDepth):0] order_count;
  class_t [        OrderDepth-1:0] order;
  class_t                          w_class;

  assign aw_cqe = awaddr[HADDR_W-1:15] == '0 && awaddr[14:12] != '0 && int'(awaddr[14:12]) <= NQ;
  assign aw_message = (awaddr[HADDR_W-1:8] == MessageBase[HADDR_W-1:8]) && int'(awaddr[7:4]) < NQ;
  assign aw_class.message = aw_message;
  assign aw_class.vector = aw_message ? awaddr[6:4] : 3'(vector_of(int'(awaddr[14:12]) - 1));
  assign aw_fire = awvalid && awready_in;
  assign w_done = wvalid && wready_in && wlast;
  assign w_class = order[order_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_rd <= '0;
      order_wr <= '0;
      order_count <= '0;
      writes_open <= '0;
    end else begin
      if (aw_fire) begin
        order[order_wr] <= aw_class;
        order_wr <= order_wr + 1'b1;
      end
      if (w_done && order_count != '0) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + ($clog2(
          OrderDepth
      ) + 1)'(aw_fire) - ($clog2(
          OrderDepth
      ) + 1)'(w_done && order_count != '0);
      writes_open <= writes_open + 8'(aw_fire) - 8'(bvalid_in && bready && writes_open != '0);
    end
  end

  // HOST CQ SERVICE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      unreleased <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic pop;
        logic push;
        pop  = host_pop[q] && (unreleased[q] != '0);
        push = aw_fire && aw_cqe && (int'(awaddr[14:12]) == q + 1);
        if (pop) begin
          head[q] <= (head[q] == qstate.cq_size[q]) ? '0 : head[q] + 1'b1;
        end
        unreleased[q] <= unreleased[q] + QSZ_W'(push) - QSZ_W'(pop);
      end
    end
  end

  // COUNTS BY VECTOR
  logic [NQ-1:0][CountW-1:0] cqe_addressed;
  logic [NQ-1:0][CountW-1:0] cqe_written;
  logic [NQ-1:0][CountW-1:0] messages;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqe_addressed <= '0;
      cqe_written <= '0;
      messages <= '0;
    end else begin
      for (int v = 0; v < NQ; v++) begin
        if (aw_fire && aw_cqe && int'(aw_class.vector) == v) begin
          cqe_addressed[v] <= cqe_addressed[v] + 1'b1;
        end
        if (aw_fire && aw_message && int'(aw_class.vector) == v) begin
          messages[v] <= messages[v] + 1'b1;
        end
        if (w_done && order_count != '0 && !w_class.message && int'(w_class.vector) == v) begin
          cqe_written[v] <= cqe_written[v] + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  logic initial_cycle = 1'b1;
  logic [NQ-1:0] coal_dis_q;
  logic [1:0] coal_thr_q;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    coal_dis_q <= coal_dis_in;
    coal_thr_q <= coal_thr_in;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end else begin
      assume (coal_dis_in == coal_dis_q && coal_thr_in == coal_thr_q);
    end
  end

  // PROPERTIES
  // Every write address is a CQE or a message. A message to vector v is only addressed once
  // more CQEs of v than earlier messages have been addressed (the AXI order of one ID), or,
  // with AFTER_BEAT, have sent their W beat.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (awvalid) begin
        a_known_write : assert (aw_cqe || aw_message);
        a_single_beat : assert (awlen == '0);
      end
      if (awvalid && aw_message) begin
        if (AFTER_BEAT) begin
          a_message_after_cqe_beat :
          assert (messages[aw_class.vector] < cqe_written[aw_class.vector]);
        end else begin
          a_message_after_cqe_address :
          assert (messages[aw_class.vector] < cqe_addressed[aw_class.vector]);
        end
      end
      if (w_done) begin
        a_beat_has_address : assert (order_count != '0);
      end
      a_order_room : assert (int'(order_count) < OrderDepth);
      c_message : cover (aw_fire && aw_message);
      c_shared_vector :
      cover (aw_fire && aw_message && aw_class.vector == 3'd1 && messages[1] != '0);
    end
  end

  logic unused;
  assign unused = ^{arvalid, rready, intx, xdone.valid, land_wr.valid, src_rd.req_valid,
                    evt.valid, fetch_rd.rsp_valid, list_rd.rsp_valid, seg.ready, msix.rsp_valid};

endmodule
