// Top-level testbench: the controller between its endpoint, host memory, FTL and firmware models.
module tb_top
  import unv_pkg::*;
  import unv_tb_pkg::*;
#(
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit WRR_EN = 1'b1,
    parameter int unsigned RD_PAUSE_UNITS = 8,
    parameter string TEST_GROUP = ""  // a Verilator build holds one test group, "" holds all
);

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned max_cycles = 2_000_000;
  int unsigned seed = 1;
  string test_name = "";

  longint unsigned reset_end_cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) if (!rst_n) reset_end_cycle <= cycle + 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      if (model != null)
        foreach (model.outstanding[index])
          $display("outstanding at the watchdog: %s, submitted at cycle %0d",
                   model.outstanding[index].name(), model.outstanding[index].submit_cycle);
      $display("TEST FAILED: watchdog, test %s still running after %0d cycles", test_name, max_cycles);
      $fatal(1, "watchdog expired");
    end
  end

  // ENDPOINT CONTROL
  logic                   ep_flr_req = 1'b0;
  logic                   ep_flr_done;
  logic [MPS_W-1:0]       ep_max_payload = 3'd1;  // 256 B
  logic [MPS_W-1:0]       ep_max_read_req = 3'd2;  // 512 B
  logic                   ep_bus_master_en = 1'b1;
  logic                   ep_msix_en = 1'b0;
  logic                   ep_msix_fmask = 1'b0;
  logic                   ep_msi_en = 1'b0;
  logic [HADDR_W-1:0]     ep_msi_addr = '0;
  logic [MSI_DATA_W-1:0]  ep_msi_data = '0;
  logic [2:0]             ep_msi_mme = '0;
  logic                   ep_intx;
  logic                   ep_subsys_reset;

  // BAR0
  logic [BAR0_ID_W-1:0]    bar0_awid;
  logic [BAR0_ADDR_W-1:0]  bar0_awaddr;
  logic [7:0]              bar0_awlen;
  logic [2:0]              bar0_awsize;
  logic [1:0]              bar0_awburst;
  logic                    bar0_awvalid;
  logic                    bar0_awready;
  logic [BAR0_DATA_W-1:0]  bar0_wdata;
  logic [BAR0_STRB_W-1:0]  bar0_wstrb;
  logic                    bar0_wlast;
  logic                    bar0_wvalid;
  logic                    bar0_wready;
  logic [BAR0_ID_W-1:0]    bar0_bid;
  logic [1:0]              bar0_bresp;
  logic                    bar0_bvalid;
  logic                    bar0_bready;
  logic [BAR0_ID_W-1:0]    bar0_arid;
  logic [BAR0_ADDR_W-1:0]  bar0_araddr;
  logic [7:0]              bar0_arlen;
  logic [2:0]              bar0_arsize;
  logic [1:0]              bar0_arburst;
  logic                    bar0_arvalid;
  logic                    bar0_arready;
  logic [BAR0_ID_W-1:0]    bar0_rid;
  logic [BAR0_DATA_W-1:0]  bar0_rdata;
  logic [1:0]              bar0_rresp;
  logic                    bar0_rlast;
  logic                    bar0_rvalid;
  logic                    bar0_rready;

  // HOST MEMORY
  logic [HID_W-1:0]    host_awid;
  logic [HADDR_W-1:0]  host_awaddr;
  logic [7:0]          host_awlen;
  logic [2:0]          host_awsize;
  logic [1:0]          host_awburst;
  logic                host_awvalid;
  logic                host_awready;
  logic [HDATA_W-1:0]  host_wdata;
  logic [HSTRB_W-1:0]  host_wstrb;
  logic                host_wlast;
  logic                host_wvalid;
  logic                host_wready;
  logic [HID_W-1:0]    host_bid;
  logic [1:0]          host_bresp;
  logic                host_bvalid;
  logic                host_bready;
  logic [HID_W-1:0]    host_arid;
  logic [HADDR_W-1:0]  host_araddr;
  logic [7:0]          host_arlen;
  logic [2:0]          host_arsize;
  logic [1:0]          host_arburst;
  logic                host_arvalid;
  logic                host_arready;
  logic [HID_W-1:0]    host_rid;
  logic [HDATA_W-1:0]  host_rdata;
  logic [1:0]          host_rresp;
  logic                host_rlast;
  logic                host_rvalid;
  logic                host_rready;

  // FTL
  logic                    ftl_cmd_valid;
  logic                    ftl_cmd_ready;
  logic [CTX_W-1:0]        ftl_cmd_tag;
  logic [NSID_W-1:0]       ftl_cmd_nsid;
  logic [LBA_W-1:0]        ftl_cmd_slba;
  logic [NLB_W-1:0]        ftl_cmd_nlb;
  logic [FTL_OPC_W-1:0]    ftl_cmd_opc;
  logic                    ftl_cmd_fua;
  logic                    ftl_cmd_pi;
  logic                    ftl_cpl_valid;
  logic                    ftl_cpl_ready;
  logic [CTX_W-1:0]        ftl_cpl_tag;
  logic [STATUS_W-1:0]     ftl_cpl_status;
  logic                    ftl_wr_tvalid;
  logic                    ftl_wr_tready;
  logic [HDATA_W-1:0]      ftl_wr_tdata;
  logic [CTX_W-1:0]        ftl_wr_tid;
  logic [FTL_TUSER_W-1:0]  ftl_wr_tuser;
  logic                    ftl_wr_tlast;
  logic                    ftl_rd_tvalid;
  logic                    ftl_rd_tready;
  logic [HDATA_W-1:0]      ftl_rd_tdata;
  logic [CTX_W-1:0]        ftl_rd_tid;
  logic [FTL_TUSER_W-1:0]  ftl_rd_tuser;
  logic                    ftl_rd_tlast;
  logic                    ftl_rd_pause_valid;
  logic                    ftl_rd_pause_ready;
  logic [CTX_W-1:0]        ftl_rd_pause_tag;
  logic                    ftl_rd_pause_on;
  logic                    ftl_abort_req;
  logic                    ftl_abort_ack;

  // FIRMWARE
  logic [FW_ADDR_W-1:0]  fw_awaddr;
  logic                  fw_awvalid;
  logic                  fw_awready;
  logic [FW_DATA_W-1:0]  fw_wdata;
  logic [FW_STRB_W-1:0]  fw_wstrb;
  logic                  fw_wvalid;
  logic                  fw_wready;
  logic [1:0]            fw_bresp;
  logic                  fw_bvalid;
  logic                  fw_bready;
  logic [FW_ADDR_W-1:0]  fw_araddr;
  logic                  fw_arvalid;
  logic                  fw_arready;
  logic [FW_DATA_W-1:0]  fw_rdata;
  logic [1:0]            fw_rresp;
  logic                  fw_rvalid;
  logic                  fw_rready;
  logic                  fw_irq;

  // DEVICE UNDER TEST
  unv_top #(
      .SGL_EN (SGL_EN),
      .PI_EN  (PI_EN),
      .WRR_EN (WRR_EN),
      .RD_PAUSE_UNITS(RD_PAUSE_UNITS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_bar0_awid      (bar0_awid),
      .s_bar0_awaddr    (bar0_awaddr),
      .s_bar0_awlen     (bar0_awlen),
      .s_bar0_awsize    (bar0_awsize),
      .s_bar0_awburst   (bar0_awburst),
      .s_bar0_awvalid   (bar0_awvalid),
      .s_bar0_awready   (bar0_awready),
      .s_bar0_wdata     (bar0_wdata),
      .s_bar0_wstrb     (bar0_wstrb),
      .s_bar0_wlast     (bar0_wlast),
      .s_bar0_wvalid    (bar0_wvalid),
      .s_bar0_wready    (bar0_wready),
      .s_bar0_bid       (bar0_bid),
      .s_bar0_bresp     (bar0_bresp),
      .s_bar0_bvalid    (bar0_bvalid),
      .s_bar0_bready    (bar0_bready),
      .s_bar0_arid      (bar0_arid),
      .s_bar0_araddr    (bar0_araddr),
      .s_bar0_arlen     (bar0_arlen),
      .s_bar0_arsize    (bar0_arsize),
      .s_bar0_arburst   (bar0_arburst),
      .s_bar0_arvalid   (bar0_arvalid),
      .s_bar0_arready   (bar0_arready),
      .s_bar0_rid       (bar0_rid),
      .s_bar0_rdata     (bar0_rdata),
      .s_bar0_rresp     (bar0_rresp),
      .s_bar0_rlast     (bar0_rlast),
      .s_bar0_rvalid    (bar0_rvalid),
      .s_bar0_rready    (bar0_rready),
      .m_host_awid      (host_awid),
      .m_host_awaddr    (host_awaddr),
      .m_host_awlen     (host_awlen),
      .m_host_awsize    (host_awsize),
      .m_host_awburst   (host_awburst),
      .m_host_awvalid   (host_awvalid),
      .m_host_awready   (host_awready),
      .m_host_wdata     (host_wdata),
      .m_host_wstrb     (host_wstrb),
      .m_host_wlast     (host_wlast),
      .m_host_wvalid    (host_wvalid),
      .m_host_wready    (host_wready),
      .m_host_bid       (host_bid),
      .m_host_bresp     (host_bresp),
      .m_host_bvalid    (host_bvalid),
      .m_host_bready    (host_bready),
      .m_host_arid      (host_arid),
      .m_host_araddr    (host_araddr),
      .m_host_arlen     (host_arlen),
      .m_host_arsize    (host_arsize),
      .m_host_arburst   (host_arburst),
      .m_host_arvalid   (host_arvalid),
      .m_host_arready   (host_arready),
      .m_host_rid       (host_rid),
      .m_host_rdata     (host_rdata),
      .m_host_rresp     (host_rresp),
      .m_host_rlast     (host_rlast),
      .m_host_rvalid    (host_rvalid),
      .m_host_rready    (host_rready),
      .ep_flr_req       (ep_flr_req),
      .ep_flr_done      (ep_flr_done),
      .ep_max_payload   (ep_max_payload),
      .ep_max_read_req  (ep_max_read_req),
      .ep_bus_master_en (ep_bus_master_en),
      .ep_msix_en       (ep_msix_en),
      .ep_msix_fmask    (ep_msix_fmask),
      .ep_msi_en        (ep_msi_en),
      .ep_msi_addr      (ep_msi_addr),
      .ep_msi_data      (ep_msi_data),
      .ep_msi_mme       (ep_msi_mme),
      .ep_intx          (ep_intx),
      .ep_subsys_reset  (ep_subsys_reset),
      .ftl_cmd_valid    (ftl_cmd_valid),
      .ftl_cmd_ready    (ftl_cmd_ready),
      .ftl_cmd_tag      (ftl_cmd_tag),
      .ftl_cmd_nsid     (ftl_cmd_nsid),
      .ftl_cmd_slba     (ftl_cmd_slba),
      .ftl_cmd_nlb      (ftl_cmd_nlb),
      .ftl_cmd_opc      (ftl_cmd_opc),
      .ftl_cmd_fua      (ftl_cmd_fua),
      .ftl_cmd_pi       (ftl_cmd_pi),
      .ftl_cpl_valid    (ftl_cpl_valid),
      .ftl_cpl_ready    (ftl_cpl_ready),
      .ftl_cpl_tag      (ftl_cpl_tag),
      .ftl_cpl_status   (ftl_cpl_status),
      .ftl_wr_tvalid    (ftl_wr_tvalid),
      .ftl_wr_tready    (ftl_wr_tready),
      .ftl_wr_tdata     (ftl_wr_tdata),
      .ftl_wr_tid       (ftl_wr_tid),
      .ftl_wr_tuser     (ftl_wr_tuser),
      .ftl_wr_tlast     (ftl_wr_tlast),
      .ftl_rd_tvalid    (ftl_rd_tvalid),
      .ftl_rd_tready    (ftl_rd_tready),
      .ftl_rd_tdata     (ftl_rd_tdata),
      .ftl_rd_tid       (ftl_rd_tid),
      .ftl_rd_tuser     (ftl_rd_tuser),
      .ftl_rd_tlast     (ftl_rd_tlast),
      .ftl_rd_pause_valid(ftl_rd_pause_valid),
      .ftl_rd_pause_ready(ftl_rd_pause_ready),
      .ftl_rd_pause_tag (ftl_rd_pause_tag),
      .ftl_rd_pause_on  (ftl_rd_pause_on),
      .ftl_abort_req    (ftl_abort_req),
      .ftl_abort_ack    (ftl_abort_ack),
      .s_fw_awaddr      (fw_awaddr),
      .s_fw_awvalid     (fw_awvalid),
      .s_fw_awready     (fw_awready),
      .s_fw_wdata       (fw_wdata),
      .s_fw_wstrb       (fw_wstrb),
      .s_fw_wvalid      (fw_wvalid),
      .s_fw_wready      (fw_wready),
      .s_fw_bresp       (fw_bresp),
      .s_fw_bvalid      (fw_bvalid),
      .s_fw_bready      (fw_bready),
      .s_fw_araddr      (fw_araddr),
      .s_fw_arvalid     (fw_arvalid),
      .s_fw_arready     (fw_arready),
      .s_fw_rdata       (fw_rdata),
      .s_fw_rresp       (fw_rresp),
      .s_fw_rvalid      (fw_rvalid),
      .s_fw_rready      (fw_rready),
      .fw_irq           (fw_irq)
  );

  // MODELS
  unv_tb_bar0 bar0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (bar0_awid),
      .awaddr  (bar0_awaddr),
      .awlen   (bar0_awlen),
      .awsize  (bar0_awsize),
      .awburst (bar0_awburst),
      .awvalid (bar0_awvalid),
      .awready (bar0_awready),
      .wdata   (bar0_wdata),
      .wstrb   (bar0_wstrb),
      .wlast   (bar0_wlast),
      .wvalid  (bar0_wvalid),
      .wready  (bar0_wready),
      .bid     (bar0_bid),
      .bresp   (bar0_bresp),
      .bvalid  (bar0_bvalid),
      .bready  (bar0_bready),
      .arid    (bar0_arid),
      .araddr  (bar0_araddr),
      .arlen   (bar0_arlen),
      .arsize  (bar0_arsize),
      .arburst (bar0_arburst),
      .arvalid (bar0_arvalid),
      .arready (bar0_arready),
      .rid     (bar0_rid),
      .rdata   (bar0_rdata),
      .rresp   (bar0_rresp),
      .rlast   (bar0_rlast),
      .rvalid  (bar0_rvalid),
      .rready  (bar0_rready)
  );

  unv_tb_host_mem host (
      .clk          (clk),
      .rst_n        (rst_n),
      .max_payload  (ep_max_payload),
      .max_read_req (ep_max_read_req),
      .awid    (host_awid),
      .awaddr  (host_awaddr),
      .awlen   (host_awlen),
      .awsize  (host_awsize),
      .awburst (host_awburst),
      .awvalid (host_awvalid),
      .awready (host_awready),
      .wdata   (host_wdata),
      .wstrb   (host_wstrb),
      .wlast   (host_wlast),
      .wvalid  (host_wvalid),
      .wready  (host_wready),
      .bid     (host_bid),
      .bresp   (host_bresp),
      .bvalid  (host_bvalid),
      .bready  (host_bready),
      .arid    (host_arid),
      .araddr  (host_araddr),
      .arlen   (host_arlen),
      .arsize  (host_arsize),
      .arburst (host_arburst),
      .arvalid (host_arvalid),
      .arready (host_arready),
      .rid     (host_rid),
      .rdata   (host_rdata),
      .rresp   (host_rresp),
      .rlast   (host_rlast),
      .rvalid  (host_rvalid),
      .rready  (host_rready)
  );

  unv_tb_ftl ftl (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (ftl_cmd_valid),
      .cmd_ready  (ftl_cmd_ready),
      .cmd_tag    (ftl_cmd_tag),
      .cmd_nsid   (ftl_cmd_nsid),
      .cmd_slba   (ftl_cmd_slba),
      .cmd_nlb    (ftl_cmd_nlb),
      .cmd_opc    (ftl_cmd_opc),
      .cmd_fua    (ftl_cmd_fua),
      .cmd_pi     (ftl_cmd_pi),
      .cpl_valid  (ftl_cpl_valid),
      .cpl_ready  (ftl_cpl_ready),
      .cpl_tag    (ftl_cpl_tag),
      .cpl_status (ftl_cpl_status),
      .wr_tvalid  (ftl_wr_tvalid),
      .wr_tready  (ftl_wr_tready),
      .wr_tdata   (ftl_wr_tdata),
      .wr_tid     (ftl_wr_tid),
      .wr_tuser   (ftl_wr_tuser),
      .wr_tlast   (ftl_wr_tlast),
      .rd_tvalid  (ftl_rd_tvalid),
      .rd_tready  (ftl_rd_tready),
      .rd_tdata   (ftl_rd_tdata),
      .rd_tid     (ftl_rd_tid),
      .rd_tuser   (ftl_rd_tuser),
      .rd_tlast   (ftl_rd_tlast),
      .pause_valid(ftl_rd_pause_valid),
      .pause_ready(ftl_rd_pause_ready),
      .pause_tag  (ftl_rd_pause_tag),
      .pause_on   (ftl_rd_pause_on),
      .abort_req  (ftl_abort_req),
      .abort_ack  (ftl_abort_ack)
  );

  unv_tb_fw fw (
      .clk     (clk),
      .rst_n   (rst_n),
      .awaddr  (fw_awaddr),
      .awvalid (fw_awvalid),
      .awready (fw_awready),
      .wdata   (fw_wdata),
      .wstrb   (fw_wstrb),
      .wvalid  (fw_wvalid),
      .wready  (fw_wready),
      .bresp   (fw_bresp),
      .bvalid  (fw_bvalid),
      .bready  (fw_bready),
      .araddr  (fw_araddr),
      .arvalid (fw_arvalid),
      .arready (fw_arready),
      .rdata   (fw_rdata),
      .rresp   (fw_rresp),
      .rvalid  (fw_rvalid),
      .rready  (fw_rready),
      .irq     (fw_irq)
  );

  // EVENT MONITOR
  // Cycle stamps of the handshakes that the latency targets are measured between
  longint unsigned fetch_ar_cycles[$];
  longint unsigned ftl_cpl_cycles[$];
  longint unsigned cqe_aw_cycles[$];
  longint unsigned cqe_last_cycles[$];
  longint unsigned msix_aw_cycles[$];
  bit write_is_cqe[$];
  int unsigned host_writes_seen = 0;

  always @(posedge clk) begin
    if (rst_n && model != null) begin
      if (host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE && host_arid < ARID_LIST_BASE)
        fetch_ar_cycles.push_back(cycle);
      if (ftl_cpl_valid && ftl_cpl_ready) ftl_cpl_cycles.push_back(cycle);
      if (host_awvalid && host_awready) begin
        unv_tb_window window;
        window = model.find_window(host_awaddr);
        write_is_cqe.push_back(window != null && window.kind == WIN_CQ);
        if (window != null && window.kind == WIN_CQ) cqe_aw_cycles.push_back(cycle);
        if (window != null && window.kind == WIN_MSIX) msix_aw_cycles.push_back(cycle);
      end
      if (host_wvalid && host_wready && host_wlast) begin
        if (write_is_cqe.size() == 0) tb_fail("host W beat with WLAST before its address");
        else if (write_is_cqe.pop_front()) cqe_last_cycles.push_back(cycle);
      end
    end
  end

  // CONTROL OUTPUTS KNOWN AFTER RESET
  // Every handshake, interrupt and reset output is 0 or 1 from the first cycle after rst_n,
  // also in a netlist whose registers start unknown
  localparam int unsigned CONTROL_OUTPUTS = 25;
  logic [CONTROL_OUTPUTS-1:0] control_outputs;
  int unsigned unknown_reports = 0;

  assign control_outputs = {
    bar0_awready, bar0_wready, bar0_bvalid, bar0_arready, bar0_rvalid,
    host_awvalid, host_wvalid, host_bready, host_arvalid, host_rready,
    ep_flr_done, ep_intx, ep_subsys_reset,
    ftl_cmd_valid, ftl_cpl_ready, ftl_wr_tvalid, ftl_rd_tready, ftl_rd_pause_valid, ftl_abort_req,
    fw_awready, fw_wready, fw_bvalid, fw_arready, fw_rvalid, fw_irq
  };

  always @(posedge clk) begin
    if (rst_n === 1'b1 && $isunknown(control_outputs)) begin
      unknown_reports++;
      if (unknown_reports <= 4)
        tb_fail($sformatf("unknown control output after reset: %b", control_outputs));
    end
  end

  // HANDSHAKES WHILE RST_N IS LOW
  // Every handshake output is held low in each cycle in which rst_n is low, in every test
  localparam int unsigned GATED_HANDSHAKES = 20;
  logic [GATED_HANDSHAKES-1:0] gated_handshakes;
  int unsigned gated_reports = 0;
  longint unsigned reset_low_cycles = 0;

  assign gated_handshakes = {
    bar0_awready, bar0_wready, bar0_bvalid, bar0_arready, bar0_rvalid,
    host_awvalid, host_wvalid, host_bready, host_arvalid, host_rready,
    ftl_cmd_valid, ftl_cpl_ready, ftl_wr_tvalid, ftl_rd_tready, ftl_rd_pause_valid,
    fw_awready, fw_wready, fw_bvalid, fw_arready, fw_rvalid
  };

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_low_cycles++;
      handshakes_in_reset: assert (gated_handshakes === '0)
      else begin
        gated_reports++;
        if (gated_reports <= 4)
          tb_fail($sformatf("handshake output not low while rst_n is low: %b", gated_handshakes));
        else check_failures++;
      end
    end
  end

  // FTL commands as issued, and the tags the FTL still owes a completion
  int unsigned ftl_log_tag[$];
  int unsigned ftl_log_opc[$];
  bit [31:0] ftl_log_nsid[$];
  bit [63:0] ftl_log_slba[$];
  int unsigned ftl_log_nlb[$];
  longint unsigned ftl_log_cycle[$];
  int unsigned ftl_open = 0;
  int unsigned ftl_open_at_flush[$];  // other tags open when each shutdown flush was issued

  always @(posedge clk) begin
    if (!rst_n) ftl_open = 0;
    else begin
      if (ftl_cmd_valid && ftl_cmd_ready) begin
        ftl_log_tag.push_back(ftl_cmd_tag);
        ftl_log_opc.push_back(ftl_cmd_opc);
        ftl_log_nsid.push_back(ftl_cmd_nsid);
        ftl_log_slba.push_back(ftl_cmd_slba);
        ftl_log_nlb.push_back(ftl_cmd_nlb);
        ftl_log_cycle.push_back(cycle);
        if (ftl_cmd_nsid == 32'hFFFF_FFFF) ftl_open_at_flush.push_back(ftl_open);
        ftl_open++;
      end
      if (ftl_cpl_valid && ftl_cpl_ready && ftl_open != 0) ftl_open--;
      if (ftl_abort_ack) ftl_open = 0;
    end
  end

  // Reset pulses towards the endpoint
  int unsigned flr_done_pulses = 0;
  int unsigned subsys_reset_pulses = 0;
  longint unsigned flr_done_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && ep_flr_done) begin
      flr_done_pulses++;
      flr_done_cycle = cycle;
    end
    if (rst_n && ep_subsys_reset) subsys_reset_pulses++;
  end

  // New host requests after a given cycle: a valid that was not already waiting for ready
  longint unsigned request_watch_from = 64'hFFFF_FFFF_FFFF_FFFF;
  int unsigned late_reads = 0;
  int unsigned late_writes = 0;
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      if (host_arvalid && !ar_waiting && cycle > request_watch_from) begin
        late_reads++;
        if (late_reads <= 3)
          $display("[%0d] host read request at %h after the drain started", cycle, host_araddr);
      end
      if (host_awvalid && !aw_waiting && cycle > request_watch_from) begin
        late_writes++;
        if (late_writes <= 3)
          $display("[%0d] host write request at %h after the drain started", cycle, host_awaddr);
      end
      ar_waiting <= host_arvalid && !host_arready;
      aw_waiting <= host_awvalid && !host_awready;
    end
  end

  // Transaction trace under +trace
  bit trace = 1'b0;
  logic trace_irq = 1'b0;
  logic [1:0] trace_abort = 2'b00;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (host_arvalid && host_arready)
        $display("[%0d] host AR id %h addr %h len %0d", cycle, host_arid, host_araddr, host_arlen);
      if (host_rvalid && host_rready)
        $display("[%0d] host R  id %h resp %0d last %0d", cycle, host_rid, host_rresp, host_rlast);
      if (host_awvalid && host_awready)
        $display("[%0d] host AW addr %h len %0d", cycle, host_awaddr, host_awlen);
      if (host_wvalid && host_wready)
        $display("[%0d] host W  strb %h last %0d data %h", cycle, host_wstrb, host_wlast,
                 host_wdata[127:0]);
      if (host_bvalid && host_bready) $display("[%0d] host B  resp %0d", cycle, host_bresp);
      if (fw_irq !== trace_irq) $display("[%0d] fw_irq %b", cycle, fw_irq);
      trace_irq = fw_irq;
      if (bar0_awvalid && bar0_awready) $display("[%0d] BAR0 AW %h", cycle, bar0_awaddr);
      if (bar0_wvalid && bar0_wready) $display("[%0d] BAR0 W  %h", cycle, bar0_wdata);
      if (bar0_rvalid && bar0_rready) $display("[%0d] BAR0 R  %h", cycle, bar0_rdata);
      if (fw_awvalid && fw_awready) $display("[%0d] FW AW %h", cycle, fw_awaddr);
      if (fw_arvalid && fw_arready) $display("[%0d] FW AR %h", cycle, fw_araddr);
      if (fw_rvalid && fw_rready) $display("[%0d] FW R  %h", cycle, fw_rdata);
      if (ftl_cmd_valid && ftl_cmd_ready)
        $display("[%0d] FTL cmd tag %0d opc %0d ns %0d slba %0d nlb %0d", cycle, ftl_cmd_tag,
                 ftl_cmd_opc, ftl_cmd_nsid, ftl_cmd_slba, ftl_cmd_nlb);
      if (ftl_cpl_valid && ftl_cpl_ready)
        $display("[%0d] FTL cpl tag %0d status %h", cycle, ftl_cpl_tag, ftl_cpl_status);
      if (ftl_wr_tvalid && ftl_wr_tready && ftl_wr_tlast)
        $display("[%0d] FTL wr last tag %0d user %h", cycle, ftl_wr_tid, ftl_wr_tuser);
      if (ftl_rd_tvalid && ftl_rd_tready && ftl_rd_tlast)
        $display("[%0d] FTL rd last tag %0d", cycle, ftl_rd_tid);
      if (ftl_rd_pause_valid && ftl_rd_pause_ready)
        $display("[%0d] FTL rd pause tag %0d on %0d", cycle, ftl_rd_pause_tag, ftl_rd_pause_on);
      if (ftl_abort_req !== trace_abort[0] || ftl_abort_ack !== trace_abort[1])
        $display("[%0d] FTL abort req %b ack %b", cycle, ftl_abort_req, ftl_abort_ack);
      trace_abort = {ftl_abort_ack, ftl_abort_req};
      if (ep_flr_done) $display("[%0d] ep_flr_done", cycle);
    end
  end

  function automatic void clear_stamps();
    fetch_ar_cycles.delete();
    ftl_cpl_cycles.delete();
    cqe_aw_cycles.delete();
    cqe_last_cycles.delete();
    msix_aw_cycles.delete();
  endfunction

  // HOST: CQ REAPER
  // Consumes checked CQEs and writes the CQ head doorbell, unless a test holds the CQ
  bit reap_hold[MAX_QUEUES];
  int unsigned reap_pct = 100;

  initial begin
    for (int i = 0; i < MAX_QUEUES; i++) reap_hold[i] = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n || model == null) continue;
      for (int q = 0; q < MAX_QUEUES; q++) begin
        if (!reap_hold[q] && model.cq[q].exists && model.reaped[q].size() != 0 &&
            $urandom_range(0, 99) < reap_pct) begin
          int unsigned count;
          count = model.reaped[q].size();
          model.reaped[q].delete();
          model.cq[q].head = (model.cq[q].head + count) % model.cq[q].entries;
          // The inner fork runs in a process of its own, because Verilator's disable fork
          // copies every child its process ever had, which grew with each access.
          fork
            begin
              fork
                bar0.cq_doorbell(q, model.cq[q].head);
                @(negedge rst_n);
              join_any
              disable fork;
            end
          join
        end
      end
    end
  end

  `include "unv_tb_covers.svh"
  `include "unv_tb_host.svh"
  `include "unv_tb_tests.svh"
  `include "unv_tb_limit_tests.svh"
  `include "unv_tb_fused_tests.svh"

  // TEST GROUPS
  // A test file with its own is_<group>_test and run_<group>_test is one line of
  // unv_tb_groups.svh, and the tests of the three files above form the group "base". Verilator
  // builds tb_top once per group, because every test that one process can reach is inlined into
  // that process, and all of them together make a coroutine that takes the C++ compiler about
  // 25 minutes.
`define UNV_TB_GROUP(NAME) `include `"unv_tb_``NAME``_tests.svh`"
  `include "unv_tb_groups.svh"
`undef UNV_TB_GROUP

  // The group is compared with literals only, so that Verilator folds away every other group
  task automatic select_test(input string name, input bit run, output string group);
`define UNV_TB_GROUP(NAME) \
    if (is_``NAME``_test(name)) begin \
      group = `"NAME`"; \
      if (!run) return; \
      if (TEST_GROUP == "" || TEST_GROUP == `"NAME`") run_``NAME``_test(name); \
      else $fatal(1, "test %s belongs to group %s, which this build leaves out", name, group); \
      return; \
    end
    `include "unv_tb_groups.svh"
`undef UNV_TB_GROUP
    group = "base";
    if (!run) return;
    if (TEST_GROUP == "" || TEST_GROUP == "base") run_test(name);
    else $fatal(1, "test %s belongs to group base, which this build leaves out", name);
  endtask

  // TEST SELECTION
  // +test_group only prints the test's group, for the runner to pick the build
  initial begin
    string group;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("test=%s", test_name));
    if ($test$plusargs("test_group")) begin
      select_test(test_name, 1'b0, group);
      $display("TEST GROUP %s", group);
      $finish(0);
    end else begin
      trace = $test$plusargs("trace");
      void'($value$plusargs("enable_wait=%d", enable_wait));
      void'($urandom(seed));
      model = new();
      rst_n = 1'b0;
      repeat (10) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      $display("test %s, seed %0d", test_name, seed);
      select_test(test_name, 1'b1, group);
      finish_test();
    end
  end

endmodule
