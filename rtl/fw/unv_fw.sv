// Firmware register file, admin mailbox, queue configuration and events.
module unv_fw
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_IOQ = 128,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned NUM_NS = 32,
    parameter int unsigned BUF_KIB = 128,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit WRR_EN = 1'b1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                [FW_ADDR_W-1:0] s_fw_awaddr,
    input  logic                                s_fw_awvalid,
    output logic                                s_fw_awready,
    input  logic                [FW_DATA_W-1:0] s_fw_wdata,
    input  logic                [FW_STRB_W-1:0] s_fw_wstrb,
    input  logic                                s_fw_wvalid,
    output logic                                s_fw_wready,
    output logic                [          1:0] s_fw_bresp,
    output logic                                s_fw_bvalid,
    input  logic                                s_fw_bready,
    input  logic                [FW_ADDR_W-1:0] s_fw_araddr,
    input  logic                                s_fw_arvalid,
    output logic                                s_fw_arready,
    output logic                [FW_DATA_W-1:0] s_fw_rdata,
    output logic                [          1:0] s_fw_rresp,
    output logic                                s_fw_rvalid,
    input  logic                                s_fw_rready,
    output logic                                fw_irq,
           unv_ctrl_if.fw                       ctrl,
           unv_fwcfg_if.fw                      fwcfg,
           unv_qcfg_if.fw                       qcfg,
           unv_qstate_if.reader                 qstate,
           unv_mbox_if.fw                       mbox,
           unv_fwcpl_if.fw                      fwcpl,
           unv_fwxfer_if.fw                     fwxfer,
           unv_bufwin_if.fw                     win,
           unv_event_if.fw                      db_evt,
           unv_event_if.fw                      fetch_evt,
           unv_event_if.fw                      dma_evt,
           unv_errlog_if.fw                     errlog
);

  localparam int unsigned CHUNKS = BUF_KIB / 4;
  localparam logic [CHUNK_W:0] WR_QUOTA_RESET = (CHUNK_W + 1)'((CHUNKS - 1) / 2);
  localparam logic [CHUNK_W:0] RD_QUOTA_RESET = (CHUNK_W + 1)'(CHUNKS - 1) - WR_QUOTA_RESET;
  localparam int unsigned CD_WORDS = 5;
  localparam int unsigned IRQ_BITS = 6;
  localparam logic [15:0] NQ_RESET = 16'(NUM_IOQ - 1);

  // OWN CLEAR
  logic unit_clear;
  logic unit_clear_start;
  logic unit_clear_func;
  logic unit_clear_flr;
  logic unit_clear_nssr;

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (unit_clear),
      .clear_start     (unit_clear_start),
      .clear_func      (unit_clear_func)
  );

  // Reset causes for the firmware's events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_clear_flr  <= 1'b0;
      unit_clear_nssr <= 1'b0;
    end else begin
      unit_clear_flr  <= ctrl.clear_flr_next;
      unit_clear_nssr <= ctrl.clear_nssr_next;
    end
  end

  // AXI4-LITE SLAVE
  logic [FW_ADDR_W-1:2] aw_addr;
  logic [FW_DATA_W-1:0] w_data;
  logic [FW_STRB_W-1:0] w_strb;
  logic [FW_ADDR_W-1:0] ar_addr;
  logic [FW_DATA_W-1:0] reg_rdata;
  logic reg_write;
  logic write_clear;
  logic write_dropped;

  // REGISTER STATE
  logic [IRQ_BITS-1:0] irq_sticky;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [IRQ_BITS-1:0] irq_status;
  logic cfs_set;
  logic [FW_DATA_W-1:0] cpl_handle;
  logic [31:0] cpl_dw0;
  logic [31:0] cpl_dw1;
  logic [2:0] cpl_result;
  logic [FW_DATA_W-1:0] xfer_handle;
  logic [31:0] xfer_offset;
  logic [XLEN_W-1:0] xfer_len;
  logic [31:0] xfer_total;
  logic xfer_dir;
  logic xfer_busy;
  logic xfer_done;
  logic xfer_rejected;
  unv_status_t xfer_status;
  logic [QID_W-1:0] qcfg_qid;
  logic [HADDR_W-1:0] qcfg_base;
  logic [QSZ_W-1:0] qcfg_size;
  logic [31:0] qcfg_attr;
  unv_qop_e qcfg_op;
  logic qcfg_busy;
  logic qcfg_done;
  logic qcfg_error;
  logic qcfg_done_pulse;
  logic [15:0] nq_sq;
  logic [15:0] nq_cq;
  logic [31:0] aec;
  logic [2:0] aen_pending;
  logic [15:0] stale_count;
  logic [15:0] hwrite_err_count;
  logic [HADDR_W-1:0] err_addr;
  logic [2:0] arb_burst;
  logic [7:0] arb_lpw;
  logic [7:0] arb_mpw;
  logic [7:0] arb_hpw;
  logic [3:0] mdts;
  logic [7:0] coal_thr;
  logic [7:0] coal_time;
  logic [CD_WORDS-1:0][31:0] coal_dis;
  logic [CHUNK_W:0] wr_quota;
  logic [CHUNK_W:0] rd_quota;
  logic [NUM_NS-1:0][63:0] ns_size;
  logic [NUM_NS-1:0][5:0] ns_format;

  // ERROR LOG STATE
  logic errlog_pop;
  logic [4:0] errlog_count;
  logic errlog_overflow;
  logic [31:0] errlog_total;
  logic errlog_head_valid;
  logic [QID_W-1:0] errlog_head_sqid;
  logic [15:0] errlog_head_cid;
  unv_status_t errlog_head_status;
  logic [15:0] errlog_head_location;
  logic [NSID_W-1:0] errlog_head_nsid;
  logic [LBA_W-1:0] errlog_head_slba;

  logic [31:0] aen_dw0;

  // EVENT STATE
  logic evt_pop;
  logic [15:0] evt_count;
  logic evt_overflow;
  logic [14:0] evt_dropped;
  logic evt_head_valid;
  unv_evt_e evt_head_kind;
  logic [QID_W-1:0] evt_head_qid;
  logic [31:0] evt_head_data;

  // MAILBOX STATE
  logic mbox_pop;
  logic [15:0] mbox_count;
  logic mbox_head_valid;
  unv_handle_t mbox_head_handle;
  logic [QID_W-1:0] mbox_head_sqid;
  unv_sqe_t mbox_head_sqe;

  // LBA formats: metadata size in 15:0 and the log2 of the block size in 23:16
  function automatic logic [31:0] lbaf_word(input logic [1:0] index);
    return {8'd0, index[1] ? 8'd12 : 8'd9, 8'd0, index[0] ? 8'd8 : 8'd0};
  endfunction

  unv_fw_bus u_bus (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (unit_clear),
      .clear_next   (ctrl.clear_next),
      .s_fw_awaddr  (s_fw_awaddr),
      .s_fw_awvalid (s_fw_awvalid),
      .s_fw_awready (s_fw_awready),
      .s_fw_wdata   (s_fw_wdata),
      .s_fw_wstrb   (s_fw_wstrb),
      .s_fw_wvalid  (s_fw_wvalid),
      .s_fw_wready  (s_fw_wready),
      .s_fw_bresp   (s_fw_bresp),
      .s_fw_bvalid  (s_fw_bvalid),
      .s_fw_bready  (s_fw_bready),
      .s_fw_araddr  (s_fw_araddr),
      .s_fw_arvalid (s_fw_arvalid),
      .s_fw_arready (s_fw_arready),
      .s_fw_rdata   (s_fw_rdata),
      .s_fw_rresp   (s_fw_rresp),
      .s_fw_rvalid  (s_fw_rvalid),
      .s_fw_rready  (s_fw_rready),
      .win          (win),
      .reg_rdata    (reg_rdata),
      .ar_addr      (ar_addr),
      .aw_addr      (aw_addr),
      .w_data       (w_data),
      .w_strb       (w_strb),
      .reg_write    (reg_write),
      .write_clear  (write_clear),
      .write_dropped(write_dropped)
  );

  // Word of the coalescing-disable bits, counted from FEAT_CD
  logic [2:0] cd_read_word;
  logic [2:0] cd_write_word;
  logic [7:0][31:0] cd_words;  // padded to every word index, the spare words read zero

  assign cd_read_word = ar_addr[4:2] - FW_FEAT_CD[4:2];
  assign cd_write_word = aw_addr[4:2] - FW_FEAT_CD[4:2];
  assign cd_words = 256'(coal_dis);

  // REGISTER READS
  always_comb begin
    reg_rdata = '0;
    if (ar_addr[FW_ADDR_W-1:9] == FW_NS_TABLE[FW_ADDR_W-1:9]) begin
      if (int'(ar_addr[8:4]) < NUM_NS) begin
        case (ar_addr[3:2])
          2'd0: reg_rdata = ns_size[ar_addr[8:4]][31:0];
          2'd1: reg_rdata = ns_size[ar_addr[8:4]][63:32];
          2'd2: reg_rdata = 32'(ns_format[ar_addr[8:4]]);
          2'd3: reg_rdata = {30'd0, ns_format[ar_addr[8:4]][1], ns_format[ar_addr[8:4]][2]};
          default: reg_rdata = '0;
        endcase
      end
    end else if ((ar_addr >= FW_MBOX_SQE) && (ar_addr < FW_CPL_HANDLE)) begin
      reg_rdata = mbox_head_sqe[ar_addr[5:2]*32+:32];
    end else if (ar_addr[FW_ADDR_W-1:4] == FW_LBAF[FW_ADDR_W-1:4]) begin
      reg_rdata = lbaf_word(ar_addr[3:2]);
    end else if ((ar_addr >= FW_FEAT_CD) && (ar_addr < FW_FEAT_CD + 16'(CD_WORDS * 4))) begin
      reg_rdata = cd_words[cd_read_word];
    end else begin
      case ({
        ar_addr[FW_ADDR_W-1:2], 2'b00
      })
        FW_VERSION: reg_rdata = FW_VERSION_VALUE;
        FW_IRQ_STATUS: reg_rdata = 32'(irq_status);
        FW_IRQ_ENABLE: reg_rdata = 32'(irq_enable);
        FW_CTRL: reg_rdata = 32'(cfs_set);
        FW_CC_MIRROR: reg_rdata = ctrl.cc;
        FW_CSTS_MIRROR: reg_rdata = ctrl.csts;
        FW_GEN: reg_rdata = 32'(ctrl.gen);
        FW_MBOX_STATUS: reg_rdata = 32'(mbox_count);
        FW_MBOX_HANDLE: begin
          reg_rdata = {mbox_head_valid, 11'd0, mbox_head_handle.gen, 6'd0, mbox_head_handle.ctx};
        end
        FW_MBOX_SQID: reg_rdata = 32'(mbox_head_sqid);
        FW_CPL_HANDLE: reg_rdata = cpl_handle;
        FW_CPL_DW0: reg_rdata = cpl_dw0;
        FW_CPL_DW1: reg_rdata = cpl_dw1;
        FW_CPL_RESULT: reg_rdata = 32'(cpl_result);
        FW_XFER_HANDLE: reg_rdata = xfer_handle;
        FW_XFER_OFFSET: reg_rdata = xfer_offset;
        FW_XFER_LEN: reg_rdata = 32'(xfer_len);
        FW_XFER_TOTAL: reg_rdata = xfer_total;
        FW_XFER_CTRL: reg_rdata = 32'(xfer_dir);
        FW_XFER_STATUS: begin
          reg_rdata = {1'b0, xfer_status, 13'd0, xfer_rejected, xfer_done, xfer_busy};
        end
        FW_QCFG_QID: reg_rdata = 32'(qcfg_qid);
        FW_QCFG_BASE_LO: reg_rdata = qcfg_base[31:0];
        FW_QCFG_BASE_HI: reg_rdata = qcfg_base[63:32];
        FW_QCFG_SIZE: reg_rdata = 32'(qcfg_size);
        FW_QCFG_ATTR: reg_rdata = qcfg_attr;
        FW_QCFG_CMD: reg_rdata = 32'(qcfg_op);
        FW_QCFG_STATUS: reg_rdata = {29'd0, qcfg_error, qcfg_done, qcfg_busy};
        FW_EVT_STATUS: reg_rdata = {evt_overflow, evt_dropped, evt_count};
        FW_EVT_DATA0: reg_rdata = {evt_head_valid, 15'd0, evt_head_qid, evt_head_kind};
        FW_EVT_DATA1: reg_rdata = evt_head_data;
        FW_FEAT_ARB: reg_rdata = {arb_hpw, arb_mpw, arb_lpw, 5'd0, arb_burst};
        FW_FEAT_MDTS: reg_rdata = 32'(mdts);
        FW_FEAT_COAL: reg_rdata = {16'd0, coal_time, coal_thr};
        FW_BUF_QUOTA: reg_rdata = {16'd0, 8'(rd_quota), 8'(wr_quota)};
        FW_ERR_COUNT: reg_rdata = {hwrite_err_count, stale_count};
        FW_ERR_ADDR_LO: reg_rdata = err_addr[31:0];
        FW_ERR_ADDR_HI: reg_rdata = err_addr[HADDR_W-1:32];
        FW_BUILD: begin
          reg_rdata = {16'(NUM_CTX), 8'(NUM_IOQ), 5'd0, WRR_EN, PI_EN, SGL_EN};
        end
        FW_FEAT_NQ: reg_rdata = {nq_cq, nq_sq};
        FW_FEAT_AEC: reg_rdata = aec;
        FW_ERRLOG_STATUS: reg_rdata = {errlog_overflow, 26'd0, errlog_count};
        FW_ERRLOG_ID: reg_rdata = {errlog_head_valid, 7'd0, errlog_head_sqid, errlog_head_cid};
        FW_ERRLOG_STATUS_LOC: reg_rdata = {errlog_head_location, 1'b0, errlog_head_status};
        FW_ERRLOG_LBA_LO: reg_rdata = errlog_head_slba[31:0];
        FW_ERRLOG_LBA_HI: reg_rdata = errlog_head_slba[63:32];
        FW_ERRLOG_NSID: reg_rdata = errlog_head_nsid;
        FW_ERRLOG_TOTAL: reg_rdata = errlog_total;
        FW_AEN_PENDING: reg_rdata = 32'(aen_pending);
        FW_AEN_DW0: reg_rdata = aen_dw0;
        default: reg_rdata = '0;
      endcase
    end
  end

  // REGISTER WRITES
  logic write_hit;
  logic [FW_ADDR_W-1:0] write_word;
  logic cpl_post;
  logic xfer_start;
  logic qcfg_start;

  assign write_word = {aw_addr, 2'b00};
  assign write_hit = reg_write && (w_strb != '0);
  assign cpl_post = write_hit && (write_word == FW_CPL_STATUS);
  assign xfer_start = write_hit && (write_word == FW_XFER_CTRL);
  assign qcfg_start = write_hit && (write_word == FW_QCFG_CMD);
  assign mbox_pop = write_hit && (write_word == FW_MBOX_POP) && w_data[0];
  assign evt_pop = write_hit && (write_word == FW_EVT_POP) && w_data[0];

  // Features return to their reset values when a function-level reset or NSSR starts its
  // clear, also one that a later function reset restarts. Only the first cycle counts, so
  // firmware can set them while the tables clear.
  logic func_clear_start;

  assign func_clear_start = unit_clear_start && unit_clear_func;

  always_ff @(posedge clk) begin
    if (!rst_n || func_clear_start) begin
      arb_burst <= '0;
      arb_lpw <= '0;
      arb_mpw <= '0;
      arb_hpw <= '0;
      mdts <= '0;
      coal_thr <= '0;
      coal_time <= '0;
      coal_dis <= '0;
      wr_quota <= WR_QUOTA_RESET;
      rd_quota <= RD_QUOTA_RESET;
      nq_sq <= NQ_RESET;
      nq_cq <= NQ_RESET;
      aec <= '0;
    end else if (write_hit) begin
      if (write_word == FW_FEAT_ARB) begin
        arb_burst <= w_strb[0] ? w_data[2:0] : arb_burst;
        arb_lpw   <= w_strb[1] ? w_data[15:8] : arb_lpw;
        arb_mpw   <= w_strb[2] ? w_data[23:16] : arb_mpw;
        arb_hpw   <= w_strb[3] ? w_data[31:24] : arb_hpw;
      end
      if (write_word == FW_FEAT_MDTS && w_strb[0]) begin
        mdts <= w_data[3:0];
      end
      if (write_word == FW_FEAT_COAL) begin
        coal_thr  <= w_strb[0] ? w_data[7:0] : coal_thr;
        coal_time <= w_strb[1] ? w_data[15:8] : coal_time;
      end
      if ((write_word >= FW_FEAT_CD) && (write_word < FW_FEAT_CD + 16'(CD_WORDS * 4))) begin
        for (int word = 0; word < CD_WORDS; word++) begin
          if (cd_write_word == 3'(word)) begin
            coal_dis[word] <= merge_bytes(coal_dis[word], w_data, w_strb);
          end
        end
      end
      if (write_word == FW_FEAT_NQ) begin
        nq_sq <= 16'(merge_bytes({16'd0, nq_sq}, w_data, w_strb));
        nq_cq <= 16'(merge_bytes({16'd0, nq_cq}, {16'd0, w_data[31:16]}, {2'b00, w_strb[3:2]}));
      end
      if (write_word == FW_FEAT_AEC) begin
        aec <= merge_bytes(aec, w_data, w_strb);
      end
      if (write_word == FW_BUF_QUOTA) begin
        wr_quota <= w_strb[0] ? w_data[CHUNK_W:0] : wr_quota;
        rd_quota <= w_strb[1] ? w_data[8+:CHUNK_W+1] : rd_quota;
      end
    end
  end

  // The firmware CPU is not part of the function, so its interrupt enables see only rst_n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_hit && (write_word == FW_IRQ_ENABLE) && w_strb[0]) begin
      irq_enable <= w_data[IRQ_BITS-1:0];
    end
  end

  // Namespace formats survive every reset but rst_n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ns_size   <= '0;
      ns_format <= '0;
    end else if (write_hit && (write_word[FW_ADDR_W-1:9] == FW_NS_TABLE[FW_ADDR_W-1:9])) begin
      if (int'(write_word[8:4]) < NUM_NS) begin
        case (write_word[3:2])
          2'd0: begin
            ns_size[write_word[8:4]][31:0] <=
                merge_bytes(ns_size[write_word[8:4]][31:0], w_data, w_strb);
          end
          2'd1: begin
            ns_size[write_word[8:4]][63:32] <=
                merge_bytes(ns_size[write_word[8:4]][63:32], w_data, w_strb);
          end
          2'd2: begin
            if (w_strb[0]) begin
              ns_format[write_word[8:4]] <= w_data[5:0];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Plain data registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_handle <= '0;
      cpl_dw0 <= '0;
      cpl_dw1 <= '0;
      xfer_handle <= '0;
      xfer_offset <= '0;
      xfer_len <= '0;
      xfer_total <= '0;
      xfer_dir <= 1'b0;
      qcfg_qid <= '0;
      qcfg_base <= '0;
      qcfg_size <= '0;
      qcfg_attr <= '0;
    end else if (write_hit) begin
      case (write_word)
        FW_CPL_HANDLE: cpl_handle <= merge_bytes(cpl_handle, w_data, w_strb);
        FW_CPL_DW0: cpl_dw0 <= merge_bytes(cpl_dw0, w_data, w_strb);
        FW_CPL_DW1: cpl_dw1 <= merge_bytes(cpl_dw1, w_data, w_strb);
        FW_XFER_HANDLE: xfer_handle <= merge_bytes(xfer_handle, w_data, w_strb);
        FW_XFER_OFFSET: xfer_offset <= merge_bytes(xfer_offset, w_data, w_strb);
        FW_XFER_LEN: xfer_len <= XLEN_W'(merge_bytes(32'(xfer_len), w_data, w_strb));
        FW_XFER_TOTAL: xfer_total <= merge_bytes(xfer_total, w_data, w_strb);
        FW_XFER_CTRL: begin
          if (!xfer_busy) begin
            xfer_dir <= w_data[0];
          end
        end
        FW_QCFG_QID: qcfg_qid <= QID_W'(merge_bytes(32'(qcfg_qid), w_data, w_strb));
        FW_QCFG_BASE_LO: qcfg_base[31:0] <= merge_bytes(qcfg_base[31:0], w_data, w_strb);
        FW_QCFG_BASE_HI: qcfg_base[63:32] <= merge_bytes(qcfg_base[63:32], w_data, w_strb);
        FW_QCFG_SIZE: qcfg_size <= QSZ_W'(merge_bytes(32'(qcfg_size), w_data, w_strb));
        FW_QCFG_ATTR: qcfg_attr <= merge_bytes(qcfg_attr, w_data, w_strb);
        default: begin
        end
      endcase
    end
  end

  // QUEUE COMMANDS, ADMIN LOAD, COMPLETION AND TRANSFER POSTS
  logic xfer_finish;
  logic stale_valid;
  logic [FW_DATA_W-1:0] stale_handle;

  unv_fw_qcfg #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX)
  ) u_qcfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (unit_clear),
      .ctrl         (ctrl),
      .qcfg         (qcfg),
      .qstate       (qstate),
      .start        (qcfg_start),
      .start_op     (w_data[2:0]),
      .qid          (qcfg_qid),
      .base         (qcfg_base),
      .size         (qcfg_size),
      .cqid         (qcfg_attr[7:0]),
      .prio         (qcfg_attr[9:8]),
      .vector       (qcfg_attr[23:16]),
      .ien          (qcfg_attr[24]),
      .nq_sq        (nq_sq),
      .nq_cq        (nq_cq),
      .busy         (qcfg_busy),
      .done         (qcfg_done),
      .error        (qcfg_error),
      .op           (qcfg_op),
      .done_pulse   (qcfg_done_pulse),
      .write_clear  (write_clear),
      .write_dropped(write_dropped),
      .cpl_post     (cpl_post),
      .xfer_start   (xfer_start),
      .post_status  (w_data[STATUS_W-1:0]),
      .cpl_handle   (cpl_handle),
      .cpl_dw0      (cpl_dw0),
      .cpl_dw1      (cpl_dw1),
      .xfer_handle  (xfer_handle),
      .xfer_offset  (xfer_offset),
      .xfer_len     (xfer_len),
      .xfer_total   (xfer_total),
      .fwcpl        (fwcpl),
      .fwxfer       (fwxfer),
      .cpl_result   (cpl_result),
      .xfer_busy    (xfer_busy),
      .xfer_done    (xfer_done),
      .xfer_rejected(xfer_rejected),
      .xfer_status  (xfer_status),
      .xfer_finish  (xfer_finish),
      .stale_valid  (stale_valid),
      .stale_handle (stale_handle)
  );

  // ERROR LOG
  assign errlog_pop = write_hit && (write_word == FW_ERRLOG_POP) && w_data[0];

  unv_fw_errlog #(
      .DEPTH(16)
  ) u_errlog (
      .clk           (clk),
      .rst_n         (rst_n),
      .errlog        (errlog),
      .pop           (errlog_pop),
      .overflow_clear(write_hit && (write_word == FW_ERRLOG_STATUS) && w_strb[3] && w_data[31]),
      .count         (errlog_count),
      .overflow      (errlog_overflow),
      .total         (errlog_total),
      .head_valid    (errlog_head_valid),
      .head_sqid     (errlog_head_sqid),
      .head_cid      (errlog_head_cid),
      .head_status   (errlog_head_status),
      .head_location (errlog_head_location),
      .head_nsid     (errlog_head_nsid),
      .head_slba     (errlog_head_slba)
  );

  // MAILBOX
  unv_fw_mbox #(
      .DEPTH(64)
  ) u_mbox (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (unit_clear),
      .clear_next (ctrl.clear_next),
      .gen        (ctrl.gen),
      .mbox       (mbox),
      .pop        (mbox_pop),
      .count      (mbox_count),
      .head_valid (mbox_head_valid),
      .head_handle(mbox_head_handle),
      .head_sqid  (mbox_head_sqid),
      .head_sqe   (mbox_head_sqe)
  );

  // EVENTS
  unv_fw_events #(
      .DEPTH(16)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .run(ctrl.run),
      .shutdown(ctrl.shutdown),
      .csts(ctrl.csts),
      .reset_start(func_clear_start && (unit_clear_flr || unit_clear_nssr)),
      .reset_nssr(unit_clear_nssr),
      .stale_valid(stale_valid),
      .stale_handle(stale_handle),
      .db_evt(db_evt),
      .fetch_evt(fetch_evt),
      .dma_evt(dma_evt),
      .pop(evt_pop),
      .overflow_clear(write_hit && (write_word == FW_EVT_STATUS) && w_strb[3] && w_data[31]),
      .aen_clear((write_hit && (write_word == FW_AEN_PENDING) && w_strb[0]) ? w_data[2:0] : '0),
      .count(evt_count),
      .overflow(evt_overflow),
      .dropped(evt_dropped),
      .head_valid(evt_head_valid),
      .head_kind(evt_head_kind),
      .head_qid(evt_head_qid),
      .head_data(evt_head_data),
      .aen_pending(aen_pending),
      .aen_dw0(aen_dw0),
      .stale_count(stale_count),
      .hwrite_err_count(hwrite_err_count),
      .err_addr(err_addr)
  );

  // INTERRUPT AND CFS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky <= '0;
      cfs_set <= 1'b0;
      fw_irq <= 1'b0;
    end else begin
      if (write_hit && (write_word == FW_IRQ_STATUS) && w_strb[0]) begin
        irq_sticky <= irq_sticky & ~w_data[IRQ_BITS-1:0];
      end
      if (xfer_finish) begin
        irq_sticky[FW_IRQ_XFER] <= 1'b1;
      end
      if (qcfg_done_pulse) begin
        irq_sticky[FW_IRQ_QCFG] <= 1'b1;
      end
      if (unit_clear) begin
        cfs_set <= 1'b0;
      end else if (write_hit && (write_word == FW_CTRL) && w_strb[0] && w_data[0]) begin
        cfs_set <= 1'b1;
      end
      fw_irq <= |(irq_status & irq_enable);
    end
  end

  always_comb begin
    irq_status = irq_sticky;
    irq_status[FW_IRQ_MBOX] = (mbox_count != '0);
    irq_status[FW_IRQ_EVENT] = (evt_count != '0);
    irq_status[FW_IRQ_ERRLOG] = (errlog_count != '0);
    irq_status[FW_IRQ_AEN] = (aen_pending != '0);
  end

  assign ctrl.fw_cfs = cfs_set;

  // FIRMWARE SETTINGS
  always_comb begin
    fwcfg.arb_burst = arb_burst;
    fwcfg.arb_lpw = arb_lpw;
    fwcfg.arb_mpw = arb_mpw;
    fwcfg.arb_hpw = arb_hpw;
    fwcfg.mdts = mdts;
    fwcfg.coal_thr = coal_thr;
    fwcfg.coal_time = coal_time;
    fwcfg.coal_dis = NQ'(coal_dis);
    fwcfg.wr_quota = wr_quota;
    fwcfg.rd_quota = rd_quota;
    fwcfg.ns = '0;
    for (int index = 0; index < NUM_NS; index++) begin
      fwcfg.ns[index].active = ns_format[index][0];
      fwcfg.ns[index].lba4k = ns_format[index][1];
      fwcfg.ns[index].ms8 = ns_format[index][2];
      fwcfg.ns[index].ext = ns_format[index][3];
      fwcfg.ns[index].pit = ns_format[index][5:4];
      fwcfg.ns[index].nsze = ns_size[index];
    end
  end

endmodule
