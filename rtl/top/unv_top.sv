// NVMe host-interface controller: BAR0 and host AXI on the endpoint side, FTL and firmware behind.
module unv_top
  import unv_pkg::*;
#(
    parameter int unsigned NUM_IOQ = 128,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned BUF_KIB = 128,
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned NUM_NS = 32,
    parameter int unsigned DSTRD = 0,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit WRR_EN = 1'b1,
    parameter int unsigned RD_PAUSE_UNITS = 8
) (
    input logic clk,
    input logic rst_n,

    // BAR0 AXI4 SLAVE
    input  logic [  BAR0_ID_W-1:0] s_bar0_awid,
    input  logic [BAR0_ADDR_W-1:0] s_bar0_awaddr,
    input  logic [            7:0] s_bar0_awlen,
    input  logic [            2:0] s_bar0_awsize,
    input  logic [            1:0] s_bar0_awburst,
    input  logic                   s_bar0_awvalid,
    output logic                   s_bar0_awready,
    input  logic [BAR0_DATA_W-1:0] s_bar0_wdata,
    input  logic [BAR0_STRB_W-1:0] s_bar0_wstrb,
    input  logic                   s_bar0_wlast,
    input  logic                   s_bar0_wvalid,
    output logic                   s_bar0_wready,
    output logic [  BAR0_ID_W-1:0] s_bar0_bid,
    output logic [            1:0] s_bar0_bresp,
    output logic                   s_bar0_bvalid,
    input  logic                   s_bar0_bready,
    input  logic [  BAR0_ID_W-1:0] s_bar0_arid,
    input  logic [BAR0_ADDR_W-1:0] s_bar0_araddr,
    input  logic [            7:0] s_bar0_arlen,
    input  logic [            2:0] s_bar0_arsize,
    input  logic [            1:0] s_bar0_arburst,
    input  logic                   s_bar0_arvalid,
    output logic                   s_bar0_arready,
    output logic [  BAR0_ID_W-1:0] s_bar0_rid,
    output logic [BAR0_DATA_W-1:0] s_bar0_rdata,
    output logic [            1:0] s_bar0_rresp,
    output logic                   s_bar0_rlast,
    output logic                   s_bar0_rvalid,
    input  logic                   s_bar0_rready,

    // HOST AXI4 MASTER
    output logic [  HID_W-1:0] m_host_awid,
    output logic [HADDR_W-1:0] m_host_awaddr,
    output logic [        7:0] m_host_awlen,
    output logic [        2:0] m_host_awsize,
    output logic [        1:0] m_host_awburst,
    output logic               m_host_awvalid,
    input  logic               m_host_awready,
    output logic [HDATA_W-1:0] m_host_wdata,
    output logic [HSTRB_W-1:0] m_host_wstrb,
    output logic               m_host_wlast,
    output logic               m_host_wvalid,
    input  logic               m_host_wready,
    input  logic [  HID_W-1:0] m_host_bid,
    input  logic [        1:0] m_host_bresp,
    input  logic               m_host_bvalid,
    output logic               m_host_bready,
    output logic [  HID_W-1:0] m_host_arid,
    output logic [HADDR_W-1:0] m_host_araddr,
    output logic [        7:0] m_host_arlen,
    output logic [        2:0] m_host_arsize,
    output logic [        1:0] m_host_arburst,
    output logic               m_host_arvalid,
    input  logic               m_host_arready,
    input  logic [  HID_W-1:0] m_host_rid,
    input  logic [HDATA_W-1:0] m_host_rdata,
    input  logic [        1:0] m_host_rresp,
    input  logic               m_host_rlast,
    input  logic               m_host_rvalid,
    output logic               m_host_rready,

    // ENDPOINT CONTROL
    input  logic                  ep_flr_req,
    output logic                  ep_flr_done,
    input  logic [     MPS_W-1:0] ep_max_payload,
    input  logic [     MPS_W-1:0] ep_max_read_req,
    input  logic                  ep_bus_master_en,
    input  logic                  ep_msix_en,
    input  logic                  ep_msix_fmask,
    input  logic                  ep_msi_en,
    input  logic [   HADDR_W-1:0] ep_msi_addr,
    input  logic [MSI_DATA_W-1:0] ep_msi_data,
    input  logic [           2:0] ep_msi_mme,
    output logic                  ep_intx,
    output logic                  ep_subsys_reset,

    // FTL COMMAND
    output logic                 ftl_cmd_valid,
    input  logic                 ftl_cmd_ready,
    output logic [    CTX_W-1:0] ftl_cmd_tag,
    output logic [   NSID_W-1:0] ftl_cmd_nsid,
    output logic [    LBA_W-1:0] ftl_cmd_slba,
    output logic [    NLB_W-1:0] ftl_cmd_nlb,
    output logic [FTL_OPC_W-1:0] ftl_cmd_opc,
    output logic                 ftl_cmd_fua,
    output logic                 ftl_cmd_pi,

    // FTL COMPLETION
    input  logic                ftl_cpl_valid,
    output logic                ftl_cpl_ready,
    input  logic [   CTX_W-1:0] ftl_cpl_tag,
    input  logic [STATUS_W-1:0] ftl_cpl_status,

    // FTL WRITE DATA
    output logic                   ftl_wr_tvalid,
    input  logic                   ftl_wr_tready,
    output logic [    HDATA_W-1:0] ftl_wr_tdata,
    output logic [      CTX_W-1:0] ftl_wr_tid,
    output logic [FTL_TUSER_W-1:0] ftl_wr_tuser,
    output logic                   ftl_wr_tlast,

    // FTL READ DATA
    input  logic                   ftl_rd_tvalid,
    output logic                   ftl_rd_tready,
    input  logic [    HDATA_W-1:0] ftl_rd_tdata,
    input  logic [      CTX_W-1:0] ftl_rd_tid,
    input  logic [FTL_TUSER_W-1:0] ftl_rd_tuser,
    input  logic                   ftl_rd_tlast,

    // FTL READ PAUSE
    output logic             ftl_rd_pause_valid,
    input  logic             ftl_rd_pause_ready,
    output logic [CTX_W-1:0] ftl_rd_pause_tag,
    output logic             ftl_rd_pause_on,

    // FTL ABORT
    output logic ftl_abort_req,
    input  logic ftl_abort_ack,

    // FIRMWARE AXI4-LITE SLAVE
    input  logic [FW_ADDR_W-1:0] s_fw_awaddr,
    input  logic                 s_fw_awvalid,
    output logic                 s_fw_awready,
    input  logic [FW_DATA_W-1:0] s_fw_wdata,
    input  logic [FW_STRB_W-1:0] s_fw_wstrb,
    input  logic                 s_fw_wvalid,
    output logic                 s_fw_wready,
    output logic [          1:0] s_fw_bresp,
    output logic                 s_fw_bvalid,
    input  logic                 s_fw_bready,
    input  logic [FW_ADDR_W-1:0] s_fw_araddr,
    input  logic                 s_fw_arvalid,
    output logic                 s_fw_arready,
    output logic [FW_DATA_W-1:0] s_fw_rdata,
    output logic [          1:0] s_fw_rresp,
    output logic                 s_fw_rvalid,
    input  logic                 s_fw_rready,
    output logic                 fw_irq
);

  localparam int unsigned NQ = NUM_IOQ + 1;

  // UNIT INTERFACES
  unv_ctrl_if ctrl ();
  unv_db_if db ();
  unv_msix_if msix ();
  unv_qcfg_if qcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_qbase_if sq_base ();
  unv_qbase_if cq_base ();
  unv_grant_if grant ();
  unv_rd_if #(.TAG_W(FTAG_W)) fetch_rd ();
  unv_rd_if #(.TAG_W(LTAG_W)) list_rd ();
  unv_sqe_if sqe ();
  unv_mbox_if mbox ();
  unv_fwcpl_if fwcpl ();
  unv_fwxfer_if fwxfer ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_xreq_if xreq ();
  unv_seg_if seg ();
  unv_xdone_if xdone ();
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_bufrd_if egr_rd ();
  unv_bufwr_if ing_wr ();
  unv_bufrd_if egr_pi_rd ();
  unv_bufwr_if ing_pi_wr ();
  unv_bufwin_if bufwin ();
  unv_chunk_if cmd_chunk ();
  unv_chunk_if pi_chunk ();
  unv_egr_if egr ();
  unv_ing_if ing ();
  unv_blkchk_if blkchk ();
  unv_cplreq_if cplreq ();
  unv_errlog_if errlog ();
  unv_hwr_if cqe_wr ();
  unv_hwr_if irq_wr ();
  unv_irqev_if irqev ();
  unv_event_if db_evt ();
  unv_event_if fetch_evt ();
  unv_event_if dma_evt ();

  // HANDSHAKES GATED BY THE RESET
  // In the first cycle of rst_n the units' flops still hold their old values, so rst_n
  // closes every top-level valid and ready itself.
  logic s_bar0_awready_unit;
  logic s_bar0_wready_unit;
  logic s_bar0_bvalid_unit;
  logic s_bar0_arready_unit;
  logic s_bar0_rvalid_unit;
  logic m_host_awvalid_unit;
  logic m_host_wvalid_unit;
  logic m_host_bready_unit;
  logic m_host_arvalid_unit;
  logic m_host_rready_unit;
  logic ftl_cmd_valid_unit;
  logic ftl_cpl_ready_unit;
  logic ftl_wr_tvalid_unit;
  logic ftl_rd_tready_unit;
  logic ftl_rd_pause_valid_unit;
  logic s_fw_awready_unit;
  logic s_fw_wready_unit;
  logic s_fw_bvalid_unit;
  logic s_fw_arready_unit;
  logic s_fw_rvalid_unit;

  assign s_bar0_awready = s_bar0_awready_unit && rst_n;
  assign s_bar0_wready = s_bar0_wready_unit && rst_n;
  assign s_bar0_bvalid = s_bar0_bvalid_unit && rst_n;
  assign s_bar0_arready = s_bar0_arready_unit && rst_n;
  assign s_bar0_rvalid = s_bar0_rvalid_unit && rst_n;
  assign m_host_awvalid = m_host_awvalid_unit && rst_n;
  assign m_host_wvalid = m_host_wvalid_unit && rst_n;
  assign m_host_bready = m_host_bready_unit && rst_n;
  assign m_host_arvalid = m_host_arvalid_unit && rst_n;
  assign m_host_rready = m_host_rready_unit && rst_n;
  assign ftl_cmd_valid = ftl_cmd_valid_unit && rst_n;
  assign ftl_cpl_ready = ftl_cpl_ready_unit && rst_n;
  assign ftl_wr_tvalid = ftl_wr_tvalid_unit && rst_n;
  assign ftl_rd_tready = ftl_rd_tready_unit && rst_n;
  assign ftl_rd_pause_valid = ftl_rd_pause_valid_unit && rst_n;
  assign s_fw_awready = s_fw_awready_unit && rst_n;
  assign s_fw_wready = s_fw_wready_unit && rst_n;
  assign s_fw_bvalid = s_fw_bvalid_unit && rst_n;
  assign s_fw_arready = s_fw_arready_unit && rst_n;
  assign s_fw_rvalid = s_fw_rvalid_unit && rst_n;

  // REGISTERS AND RESET SEQUENCER
  unv_regs #(
      .NUM_IOQ(NUM_IOQ),
      .NUM_CTX(NUM_CTX),
      .DSTRD  (DSTRD),
      .SGL_EN (SGL_EN),
      .PI_EN  (PI_EN),
      .WRR_EN (WRR_EN)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bar0_awid    (s_bar0_awid),
      .s_bar0_awaddr  (s_bar0_awaddr),
      .s_bar0_awlen   (s_bar0_awlen),
      .s_bar0_awsize  (s_bar0_awsize),
      .s_bar0_awburst (s_bar0_awburst),
      .s_bar0_awvalid (s_bar0_awvalid),
      .s_bar0_awready (s_bar0_awready_unit),
      .s_bar0_wdata   (s_bar0_wdata),
      .s_bar0_wstrb   (s_bar0_wstrb),
      .s_bar0_wlast   (s_bar0_wlast),
      .s_bar0_wvalid  (s_bar0_wvalid),
      .s_bar0_wready  (s_bar0_wready_unit),
      .s_bar0_bid     (s_bar0_bid),
      .s_bar0_bresp   (s_bar0_bresp),
      .s_bar0_bvalid  (s_bar0_bvalid_unit),
      .s_bar0_bready  (s_bar0_bready),
      .s_bar0_arid    (s_bar0_arid),
      .s_bar0_araddr  (s_bar0_araddr),
      .s_bar0_arlen   (s_bar0_arlen),
      .s_bar0_arsize  (s_bar0_arsize),
      .s_bar0_arburst (s_bar0_arburst),
      .s_bar0_arvalid (s_bar0_arvalid),
      .s_bar0_arready (s_bar0_arready_unit),
      .s_bar0_rid     (s_bar0_rid),
      .s_bar0_rdata   (s_bar0_rdata),
      .s_bar0_rresp   (s_bar0_rresp),
      .s_bar0_rlast   (s_bar0_rlast),
      .s_bar0_rvalid  (s_bar0_rvalid_unit),
      .s_bar0_rready  (s_bar0_rready),
      .ep_flr_req     (ep_flr_req),
      .ep_flr_done    (ep_flr_done),
      .ep_subsys_reset(ep_subsys_reset),
      .ftl_abort_req  (ftl_abort_req),
      .ftl_abort_ack  (ftl_abort_ack),
      .ctrl           (ctrl.regs),
      .db             (db.regs),
      .msix           (msix.regs)
  );

  // DOORBELLS AND QUEUE CONTEXT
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
      .evt    (db_evt.src)
  );

  // ARBITER
  unv_arb #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX),
      .WRR_EN (WRR_EN)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (ctrl.unit),
      .fwcfg (fwcfg.unit),
      .qstate(qstate.reader),
      .grant (grant.arb)
  );

  // SQE FETCH
  unv_fetch #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ep_max_read_req(ep_max_read_req),
      .ctrl           (ctrl.fetch),
      .fwcfg          (fwcfg.unit),
      .qstate         (qstate.fetch),
      .grant          (grant.fetch),
      .sq_base        (sq_base.client),
      .rd             (fetch_rd.client),
      .sqe            (sqe.fetch),
      .evt            (fetch_evt.src)
  );

  // COMMAND CONTEXTS
  unv_cmd #(
      .NQ            (NQ),
      .NUM_CTX       (NUM_CTX),
      .SGL_EN        (SGL_EN),
      .PI_EN         (PI_EN),
      .RD_PAUSE_UNITS(RD_PAUSE_UNITS)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl.cmd),
      .qstate            (qstate.reader),
      .fwcfg             (fwcfg.unit),
      .sqe               (sqe.cmd),
      .mbox              (mbox.cmd),
      .fwcpl             (fwcpl.cmd),
      .fwxfer            (fwxfer.cmd),
      .xreq              (xreq.cmd),
      .xdone             (xdone.cmd),
      .chunk             (cmd_chunk.client),
      .egr               (egr.cmd),
      .ing               (ing.cmd),
      .cplreq            (cplreq.cmd),
      .errlog            (errlog.cmd),
      .ftl_cmd_valid     (ftl_cmd_valid_unit),
      .ftl_cmd_ready     (ftl_cmd_ready),
      .ftl_cmd_tag       (ftl_cmd_tag),
      .ftl_cmd_nsid      (ftl_cmd_nsid),
      .ftl_cmd_slba      (ftl_cmd_slba),
      .ftl_cmd_nlb       (ftl_cmd_nlb),
      .ftl_cmd_opc       (ftl_cmd_opc),
      .ftl_cmd_fua       (ftl_cmd_fua),
      .ftl_cmd_pi        (ftl_cmd_pi),
      .ftl_cpl_valid     (ftl_cpl_valid),
      .ftl_cpl_ready     (ftl_cpl_ready_unit),
      .ftl_cpl_tag       (ftl_cpl_tag),
      .ftl_cpl_status    (ftl_cpl_status),
      .ftl_rd_pause_valid(ftl_rd_pause_valid_unit),
      .ftl_rd_pause_ready(ftl_rd_pause_ready),
      .ftl_rd_pause_tag  (ftl_rd_pause_tag),
      .ftl_rd_pause_on   (ftl_rd_pause_on)
  );

  // PRP AND SGL TRANSLATION
  unv_xlat #(
      .NUM_CTX (NUM_CTX),
      .SGL_EN  (SGL_EN),
      .NUM_HELD(BUF_KIB * 1024 / CHUNK_BYTES)
  ) u_xlat (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (ctrl.unit),
      .xreq (xreq.xlat),
      .seg  (seg.xlat),
      .rd   (list_rd.client)
  );

  // HOST DMA
  unv_dma #(
      .NUM_RTAGS(NUM_RTAGS),
      .NUM_CTX  (NUM_CTX)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_host_awid     (m_host_awid),
      .m_host_awaddr   (m_host_awaddr),
      .m_host_awlen    (m_host_awlen),
      .m_host_awsize   (m_host_awsize),
      .m_host_awburst  (m_host_awburst),
      .m_host_awvalid  (m_host_awvalid_unit),
      .m_host_awready  (m_host_awready),
      .m_host_wdata    (m_host_wdata),
      .m_host_wstrb    (m_host_wstrb),
      .m_host_wlast    (m_host_wlast),
      .m_host_wvalid   (m_host_wvalid_unit),
      .m_host_wready   (m_host_wready),
      .m_host_bid      (m_host_bid),
      .m_host_bresp    (m_host_bresp),
      .m_host_bvalid   (m_host_bvalid),
      .m_host_bready   (m_host_bready_unit),
      .m_host_arid     (m_host_arid),
      .m_host_araddr   (m_host_araddr),
      .m_host_arlen    (m_host_arlen),
      .m_host_arsize   (m_host_arsize),
      .m_host_arburst  (m_host_arburst),
      .m_host_arvalid  (m_host_arvalid_unit),
      .m_host_arready  (m_host_arready),
      .m_host_rid      (m_host_rid),
      .m_host_rdata    (m_host_rdata),
      .m_host_rresp    (m_host_rresp),
      .m_host_rlast    (m_host_rlast),
      .m_host_rvalid   (m_host_rvalid),
      .m_host_rready   (m_host_rready_unit),
      .ep_max_payload  (ep_max_payload),
      .ep_max_read_req (ep_max_read_req),
      .ep_bus_master_en(ep_bus_master_en),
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
      .evt             (dma_evt.src)
  );

  // STAGING BUFFER
  unv_buf #(
      .BUF_KIB(BUF_KIB)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl.unit),
      .fwcfg    (fwcfg.unit),
      .land_wr  (land_wr.buf_),
      .src_rd   (src_rd.buf_),
      .egr_rd   (egr_rd.buf_),
      .ing_wr   (ing_wr.buf_),
      .egr_pi_rd(egr_pi_rd.buf_),
      .ing_pi_wr(ing_pi_wr.buf_),
      .win      (bufwin.buf_),
      .cmd_chunk(cmd_chunk.buf_),
      .pi_chunk (pi_chunk.buf_)
  );

  // PROTECTION INFORMATION AND FTL STREAMS
  unv_pi #(
      .NUM_CTX(NUM_CTX),
      .PI_EN  (PI_EN)
  ) u_pi (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl.pi),
      .egr          (egr.pi),
      .ing          (ing.pi),
      .blkchk       (blkchk.pi),
      .egr_rd       (egr_rd.src),
      .egr_pi_rd    (egr_pi_rd.src),
      .ing_wr       (ing_wr.src),
      .ing_pi_wr    (ing_pi_wr.src),
      .chunk        (pi_chunk.client),
      .ftl_wr_tvalid(ftl_wr_tvalid_unit),
      .ftl_wr_tready(ftl_wr_tready),
      .ftl_wr_tdata (ftl_wr_tdata),
      .ftl_wr_tid   (ftl_wr_tid),
      .ftl_wr_tuser (ftl_wr_tuser),
      .ftl_wr_tlast (ftl_wr_tlast),
      .ftl_rd_tvalid(ftl_rd_tvalid),
      .ftl_rd_tready(ftl_rd_tready_unit),
      .ftl_rd_tdata (ftl_rd_tdata),
      .ftl_rd_tid   (ftl_rd_tid),
      .ftl_rd_tuser (ftl_rd_tuser),
      .ftl_rd_tlast (ftl_rd_tlast)
  );

  // COMPLETIONS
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

  // INTERRUPTS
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

  // FIRMWARE INTERFACE
  unv_fw #(
      .NQ     (NQ),
      .NUM_IOQ(NUM_IOQ),
      .NUM_CTX(NUM_CTX),
      .NUM_NS (NUM_NS),
      .BUF_KIB(BUF_KIB),
      .SGL_EN (SGL_EN),
      .PI_EN  (PI_EN),
      .WRR_EN (WRR_EN)
  ) u_fw (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_fw_awaddr (s_fw_awaddr),
      .s_fw_awvalid(s_fw_awvalid),
      .s_fw_awready(s_fw_awready_unit),
      .s_fw_wdata  (s_fw_wdata),
      .s_fw_wstrb  (s_fw_wstrb),
      .s_fw_wvalid (s_fw_wvalid),
      .s_fw_wready (s_fw_wready_unit),
      .s_fw_bresp  (s_fw_bresp),
      .s_fw_bvalid (s_fw_bvalid_unit),
      .s_fw_bready (s_fw_bready),
      .s_fw_araddr (s_fw_araddr),
      .s_fw_arvalid(s_fw_arvalid),
      .s_fw_arready(s_fw_arready_unit),
      .s_fw_rdata  (s_fw_rdata),
      .s_fw_rresp  (s_fw_rresp),
      .s_fw_rvalid (s_fw_rvalid_unit),
      .s_fw_rready (s_fw_rready),
      .fw_irq      (fw_irq),
      .ctrl        (ctrl.fw),
      .fwcfg       (fwcfg.fw),
      .qcfg        (qcfg.fw),
      .qstate      (qstate.reader),
      .mbox        (mbox.fw),
      .fwcpl       (fwcpl.fw),
      .fwxfer      (fwxfer.fw),
      .win         (bufwin.fw),
      .db_evt      (db_evt.fw),
      .fetch_evt   (fetch_evt.fw),
      .dma_evt     (dma_evt.fw),
      .errlog      (errlog.fw)
  );

endmodule
