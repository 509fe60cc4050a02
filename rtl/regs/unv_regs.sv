// Register file of BAR0 and the reset and shutdown sequencer.
module unv_regs
  import unv_pkg::*;
#(
    parameter int unsigned NUM_IOQ = 128,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned DSTRD = 0,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit WRR_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic            [  BAR0_ID_W-1:0] s_bar0_awid,
    input  logic            [BAR0_ADDR_W-1:0] s_bar0_awaddr,
    input  logic            [            7:0] s_bar0_awlen,
    input  logic            [            2:0] s_bar0_awsize,
    input  logic            [            1:0] s_bar0_awburst,
    input  logic                              s_bar0_awvalid,
    output logic                              s_bar0_awready,
    input  logic            [BAR0_DATA_W-1:0] s_bar0_wdata,
    input  logic            [BAR0_STRB_W-1:0] s_bar0_wstrb,
    input  logic                              s_bar0_wlast,
    input  logic                              s_bar0_wvalid,
    output logic                              s_bar0_wready,
    output logic            [  BAR0_ID_W-1:0] s_bar0_bid,
    output logic            [            1:0] s_bar0_bresp,
    output logic                              s_bar0_bvalid,
    input  logic                              s_bar0_bready,
    input  logic            [  BAR0_ID_W-1:0] s_bar0_arid,
    input  logic            [BAR0_ADDR_W-1:0] s_bar0_araddr,
    input  logic            [            7:0] s_bar0_arlen,
    input  logic            [            2:0] s_bar0_arsize,
    input  logic            [            1:0] s_bar0_arburst,
    input  logic                              s_bar0_arvalid,
    output logic                              s_bar0_arready,
    output logic            [  BAR0_ID_W-1:0] s_bar0_rid,
    output logic            [BAR0_DATA_W-1:0] s_bar0_rdata,
    output logic            [            1:0] s_bar0_rresp,
    output logic                              s_bar0_rlast,
    output logic                              s_bar0_rvalid,
    input  logic                              s_bar0_rready,
    input  logic                              ep_flr_req,
    output logic                              ep_flr_done,
    output logic                              ep_subsys_reset,
    output logic                              ftl_abort_req,
    input  logic                              ftl_abort_ack,
           unv_ctrl_if.regs                   ctrl,
           unv_db_if.regs                     db,
           unv_msix_if.regs                   msix
);

  // CONSTANTS
  localparam int unsigned ClearCycles = NUM_CTX + 64;
  localparam int unsigned ClearWidth = $clog2(ClearCycles + 1);
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned DoorbellShift = 2 + DSTRD;
  localparam int unsigned DoorbellIndexMax = 512;  // doorbells of qid 0 to 255
  localparam logic [1:0] AxiFixed = 2'b00;
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [31:0] CcWritable = 32'h00FF_FFF1;
  localparam logic [7:0] CapTimeout = 8'd2;  // 1 s in 500 ms units
  localparam logic [16:0] MsixRegionMask = 17'h1F000;

  localparam logic [63:0] CapValue = {
    8'h00,  // CRMS, NSSS, CMBS, PMRS
    4'h0,  // MPSMAX
    4'h0,  // MPSMIN
    3'b000,  // CPS, BPS
    8'h01,  // CSS: NVM command set
    1'b1,  // NSSRS
    4'(DSTRD),
    CapTimeout,
    5'h00,
    1'b0,  // AMS vendor specific
    WRR_EN,  // AMS weighted round robin with urgent
    1'b1,  // CQR
    16'hFFFF  // MQES
  };

  // BAR0 REGIONS
  typedef enum logic [2:0] {
    DEC_NONE,
    DEC_REGS,
    DEC_DB,
    DEC_TABLE,
    DEC_PBA
  } decode_e;

  typedef enum logic [1:0] {
    W_IDLE,
    W_DATA,
    W_DRAIN,
    W_RESP
  } wstate_e;

  typedef enum logic [1:0] {
    R_IDLE,
    R_ADDR,
    R_WAIT,
    R_DATA
  } rstate_e;

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_LOAD,
    SEQ_LOAD_WAIT,
    SEQ_RUN,
    SEQ_SHUTDOWN,
    SEQ_SHUT_DONE,
    SEQ_FAULT,
    SEQ_QUIESCE,
    SEQ_ABORT,
    SEQ_CLEAR
  } seq_e;

  typedef struct packed {
    logic             take;
    logic [QID_W-1:0] qid;
    logic             is_cq;
    logic [QSZ_W-1:0] value;
  } doorbell_t;

  function automatic decode_e decode(input logic [16:0] offset);
    if (offset < 17'(BAR0_DB_BASE)) begin
      return DEC_REGS;
    end else if ((offset & MsixRegionMask) == BAR0_MSIX_TABLE) begin
      return DEC_TABLE;
    end else if ((offset & MsixRegionMask) == BAR0_MSIX_PBA) begin
      return DEC_PBA;
    end else if (offset < BAR0_MSIX_TABLE) begin
      return DEC_DB;
    end
    return DEC_NONE;
  endfunction

  // One dword of a doorbell window; the two low bytes carry the value and must be strobed
  function automatic doorbell_t doorbell_dword(
      input logic [16:0] offset, input logic [QSZ_W-1:0] data, input logic [1:0] strobe);
    doorbell_t result;
    logic [16:0] relative;
    logic [16:0] index;
    relative = offset - BAR0_DB_BASE;
    index = relative >> DoorbellShift;
    result.take  = (strobe == 2'b11) && ((relative & 17'((1 << DoorbellShift) - 1)) == '0) &&
        (int'(index) < DoorbellIndexMax);
    result.qid = index[QID_W:1];
    result.is_cq = index[0];
    result.value = data;
    return result;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [BAR0_ADDR_W-1:0] next_addr(
      input logic [BAR0_ADDR_W-1:0] addr, input logic [2:0] size, input logic [1:0] burst);
    logic [BAR0_ADDR_W-1:0] step;
    step = BAR0_ADDR_W'(1) << size;
    if (burst == AxiFixed) begin
      return addr;
    end
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  // REGISTERS
  logic      [31:0] cc_q;
  logic      [31:0] aqa_q;
  logic      [63:0] asq_q;
  logic      [63:0] acq_q;
  logic      [31:0] intm_q;
  logic             rdy_q;
  logic             cfs_q;
  unv_shst_e        shst_q;
  logic             nssro_q;
  logic      [31:0] csts;

  assign csts = {27'd0, nssro_q, shst_q, cfs_q, rdy_q};

  // WRITE ENGINE
  wstate_e                     w_state_q;
  logic      [  BAR0_ID_W-1:0] w_id_q;
  logic      [BAR0_ADDR_W-1:0] w_addr_q;
  logic      [            7:0] w_left_q;
  logic                        w_last;
  logic      [            2:0] w_size_q;
  logic      [            1:0] w_burst_q;
  logic                        w_fire;
  logic                        w_open;
  logic                        w_beat_q;  // a data beat waits in the write stage
  logic      [           16:0] w_window_q;
  logic      [BAR0_DATA_W-1:0] w_data_q;
  logic      [BAR0_STRB_W-1:0] w_strb_q;
  logic      [           16:0] w_window;
  decode_e                     w_decode;
  doorbell_t                   w_db_low;
  doorbell_t                   w_db_high;
  logic                        w_regs;

  // Doorbell and MSI-X request registers
  logic                        db_valid_q;
  doorbell_t                   db_q;
  logic                        db2_valid_q;
  doorbell_t                   db2_q;
  logic                        mx_valid_q;
  logic                        mx_write_q;
  logic                        mx_pba_q;
  logic      [           11:0] mx_offset_q;
  logic      [BAR0_DATA_W-1:0] mx_wdata_q;
  logic      [BAR0_STRB_W-1:0] mx_wstrb_q;
  logic                        outputs_free;

  // The ready signals look at rst_n itself, because the state behind them is lost in every
  // cycle that rst_n is low, the first one included.
  assign outputs_free = !w_beat_q && !db_valid_q && !db2_valid_q && !mx_valid_q;
  assign w_open = (w_state_q == W_DATA) && outputs_free;
  assign s_bar0_awready = rst_n && (w_state_q == W_IDLE);
  assign s_bar0_wready = rst_n && w_open;
  assign s_bar0_bvalid = (w_state_q == W_RESP);
  assign s_bar0_bid = w_id_q;
  assign s_bar0_bresp = AxiOkay;
  assign w_fire = s_bar0_wvalid && s_bar0_wready;
  assign w_last = s_bar0_wlast || (w_left_q == '0);

  // A data beat is registered before it is decoded, which keeps the late BAR0 inputs off the
  // register and doorbell enables. The beat's registers load whenever the channel is open and
  // the valid bit alone follows the transfer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else begin
      w_beat_q <= w_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (w_open) begin
      w_window_q <= {w_addr_q[16:3], 3'b000};
      w_data_q   <= s_bar0_wdata;
      w_strb_q   <= s_bar0_wstrb;
    end
  end

  assign w_window = w_window_q;
  assign w_decode = decode(w_window);
  assign w_db_low = doorbell_dword(w_window, w_data_q[QSZ_W-1:0], w_strb_q[1:0]);
  assign w_db_high = doorbell_dword(w_window + 17'd4, w_data_q[32+:QSZ_W], w_strb_q[5:4]);
  assign w_regs = w_beat_q && (w_decode == DEC_REGS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_state_q <= W_IDLE;
    end else begin
      unique case (w_state_q)
        W_IDLE:  if (s_bar0_awvalid) w_state_q <= W_DATA;
        W_DATA:  if (w_fire && w_last) w_state_q <= W_DRAIN;
        W_DRAIN: if (outputs_free) w_state_q <= W_RESP;
        W_RESP:  if (s_bar0_bready) w_state_q <= W_IDLE;
        default: w_state_q <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    // The address registers load in every idle cycle, which keeps the ready, and rst_n behind
    // it, off their enables
    if (w_state_q == W_IDLE) begin
      w_id_q    <= s_bar0_awid;
      w_addr_q  <= s_bar0_awaddr;
      w_left_q  <= s_bar0_awlen;
      w_size_q  <= s_bar0_awsize;
      w_burst_q <= s_bar0_awburst;
    end else if (w_fire) begin
      w_addr_q <= next_addr(w_addr_q, w_size_q, w_burst_q);
      w_left_q <= w_left_q - 1'b1;
    end
  end

  // READ ENGINE
  rstate_e                   r_state_q;
  logic    [  BAR0_ID_W-1:0] r_id_q;
  logic    [BAR0_ADDR_W-1:0] r_addr_q;
  logic    [            7:0] r_left_q;
  logic    [            2:0] r_size_q;
  logic    [            1:0] r_burst_q;
  logic    [BAR0_DATA_W-1:0] r_data_q;
  logic    [           16:0] r_window;
  decode_e                   r_decode;
  logic    [BAR0_DATA_W-1:0] r_regs_data;
  logic                      r_msix_issue;

  assign r_window = {r_addr_q[16:3], 3'b000};
  assign r_decode = decode(r_window);
  assign r_msix_issue = (r_state_q == R_ADDR) && ((r_decode == DEC_TABLE) ||
                                                  (r_decode == DEC_PBA)) && !mx_valid_q &&
      !(w_beat_q && ((w_decode == DEC_TABLE) || (w_decode == DEC_PBA)));

  assign s_bar0_arready = rst_n && (r_state_q == R_IDLE);
  assign s_bar0_rvalid = (r_state_q == R_DATA);
  assign s_bar0_rid = r_id_q;
  assign s_bar0_rdata = r_data_q;
  assign s_bar0_rresp = AxiOkay;
  assign s_bar0_rlast = (r_left_q == '0);

  always_comb begin
    r_regs_data = '0;
    case (r_window[11:0])
      12'h000: r_regs_data = CapValue;
      12'h008: r_regs_data = {intm_q, NVME_VS_2_0};
      12'h010: r_regs_data = {cc_q, intm_q};
      12'h018: r_regs_data = {csts, 32'd0};
      12'h020: r_regs_data = {aqa_q, 32'd0};
      12'h028: r_regs_data = asq_q;
      12'h030: r_regs_data = acq_q;
      default: r_regs_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_state_q <= R_IDLE;
    end else begin
      unique case (r_state_q)
        R_IDLE:  if (s_bar0_arvalid) r_state_q <= R_ADDR;
        R_ADDR: begin
          if (r_decode == DEC_TABLE || r_decode == DEC_PBA) begin
            if (r_msix_issue) r_state_q <= R_WAIT;
          end else begin
            r_state_q <= R_DATA;
          end
        end
        R_WAIT:  if (msix.rsp_valid) r_state_q <= R_DATA;
        R_DATA: begin
          if (s_bar0_rready) r_state_q <= (r_left_q == '0) ? R_IDLE : R_ADDR;
        end
        default: r_state_q <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (r_state_q == R_IDLE) begin
      r_id_q    <= s_bar0_arid;
      r_addr_q  <= s_bar0_araddr;
      r_left_q  <= s_bar0_arlen;
      r_size_q  <= s_bar0_arsize;
      r_burst_q <= s_bar0_arburst;
    end else if (s_bar0_rvalid && s_bar0_rready) begin
      r_addr_q <= next_addr(r_addr_q, r_size_q, r_burst_q);
      r_left_q <= r_left_q - 1'b1;
    end

    if (r_state_q == R_ADDR && r_decode != DEC_TABLE && r_decode != DEC_PBA) begin
      r_data_q <= (r_decode == DEC_REGS) ? r_regs_data : '0;
    end else if (r_state_q == R_WAIT && msix.rsp_valid) begin
      r_data_q <= msix.rsp_rdata;
    end
  end

  // DOORBELL TRANSFERS
  // A window with two doorbells gives the lower one first. Doorbells written while the
  // units are cleared are dropped, since no queue exists after a clear.
  assign db.valid = db_valid_q;
  assign db.qid   = db_q.qid;
  assign db.is_cq = db_q.is_cq;
  assign db.value = db_q.value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_valid_q  <= 1'b0;
      db2_valid_q <= 1'b0;
    end else begin
      if (w_beat_q && w_decode == DEC_DB) begin
        db_valid_q  <= (w_db_low.take || w_db_high.take) && !ctrl.clear;
        db2_valid_q <= w_db_low.take && w_db_high.take && !ctrl.clear;
      end else if (db_valid_q && db.ready) begin
        db_valid_q  <= db2_valid_q;
        db2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_beat_q && w_decode == DEC_DB) begin
      db_q  <= w_db_low.take ? w_db_low : w_db_high;
      db2_q <= w_db_high;
    end else if (db_valid_q && db.ready && db2_valid_q) begin
      db_q <= db2_q;
    end
  end

  // MSI-X REQUESTS
  assign msix.req_valid  = mx_valid_q;
  assign msix.req_write  = mx_write_q;
  assign msix.req_pba    = mx_pba_q;
  assign msix.req_offset = mx_offset_q;
  assign msix.req_wdata  = mx_wdata_q;
  assign msix.req_wstrb  = mx_wstrb_q;
  assign msix.intm       = intm_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mx_valid_q <= 1'b0;
    end else if (w_beat_q && (w_decode == DEC_TABLE || w_decode == DEC_PBA)) begin
      mx_valid_q <= (w_decode == DEC_TABLE) && (w_strb_q != '0);
    end else if (r_msix_issue) begin
      mx_valid_q <= 1'b1;
    end else if (msix.req_ready) begin
      mx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_beat_q && (w_decode == DEC_TABLE || w_decode == DEC_PBA)) begin
      mx_write_q  <= 1'b1;
      mx_pba_q    <= (w_decode == DEC_PBA);
      mx_offset_q <= w_window[11:0];
      mx_wdata_q  <= w_data_q;
      mx_wstrb_q  <= w_strb_q;
    end else if (r_msix_issue) begin
      mx_write_q  <= 1'b0;
      mx_pba_q    <= (r_decode == DEC_PBA);
      mx_offset_q <= r_window[11:0];
      mx_wstrb_q  <= '0;
    end
  end

  // REGISTER WRITES
  logic [31:0] w_low;
  logic [31:0] w_high;
  logic [31:0] w_low_mask;
  logic [31:0] w_high_mask;
  logic        wr_intms;
  logic        wr_intmc;
  logic        wr_cc;
  logic        wr_csts;
  logic        wr_nssr_magic;
  logic        wr_aqa;
  logic        wr_asq;
  logic        wr_acq;
  logic [31:0] cc_written;

  assign w_low = w_data_q[31:0];
  assign w_high = w_data_q[63:32];
  assign w_low_mask = byte_mask(w_strb_q[3:0]);
  assign w_high_mask = byte_mask(w_strb_q[7:4]);
  assign wr_intms = w_regs && (w_window[11:0] == 12'h008);
  assign wr_intmc = w_regs && (w_window[11:0] == 12'h010);
  assign wr_cc = w_regs && (w_window[11:0] == 12'h010) && (w_strb_q[7:4] != '0);
  assign wr_csts = w_regs && (w_window[11:0] == 12'h018);
  assign wr_nssr_magic = w_regs && (w_window[11:0] == 12'h020) && (w_strb_q[3:0] == 4'hF) &&
      (w_low == NSSR_MAGIC);
  assign wr_aqa = w_regs && (w_window[11:0] == 12'h020);
  assign wr_asq = w_regs && (w_window[11:0] == 12'h028);
  assign wr_acq = w_regs && (w_window[11:0] == 12'h030);
  assign cc_written = (cc_q & ~(w_high_mask & CcWritable)) | (w_high & w_high_mask & CcWritable);

  // SEQUENCER
  seq_e                  seq_q;
  seq_e                  seq_d;
  logic [ClearWidth-1:0] count_q;
  logic                  func_q;  // FLR or NSSR: clear function state too
  logic                  flr_q;  // answer with ep_flr_done
  logic                  flr_req_q;
  logic                  flr_pend_q;
  logic                  nssr_pend_q;
  logic                  func_pend;
  logic                  cc_en;
  logic [           1:0] cc_shn;
  logic                  cc_bad;
  logic                  aqa_bad;
  logic                  clear_end;
  logic                  reset_request;
  logic                  clear_start;

  assign cc_en = cc_q[CC_EN];
  assign cc_shn = cc_q[CC_SHN_LSB+:2];
  assign func_pend = flr_pend_q || nssr_pend_q;
  assign clear_end = (seq_q == SEQ_CLEAR) && (int'(count_q) == ClearCycles - 1) && !func_pend;
  assign reset_request = !cc_en || func_pend;
  assign clear_start = (seq_d == SEQ_CLEAR) && ((seq_q != SEQ_CLEAR) || func_pend);

  always_comb begin
    cc_bad = (cc_q[CC_CSS_LSB+:3] != 3'b000) || (cc_q[CC_MPS_LSB+:4] != 4'd0);
    unique case (cc_q[CC_AMS_LSB+:3])
      AMS_RR:  ;
      AMS_WRR: if (!WRR_EN) cc_bad = 1'b1;
      default: cc_bad = 1'b1;
    endcase
    aqa_bad = (aqa_q[11:0] == '0) || (aqa_q[27:16] == '0);
  end

  always_comb begin
    seq_d = seq_q;
    unique case (seq_q)
      SEQ_IDLE: begin
        if (func_pend) begin
          seq_d = SEQ_QUIESCE;
        end else if (cc_en) begin
          seq_d = (cc_bad || aqa_bad) ? SEQ_FAULT : SEQ_LOAD;
        end
      end
      SEQ_LOAD:                 seq_d = SEQ_LOAD_WAIT;
      SEQ_LOAD_WAIT: begin
        if (reset_request) begin
          seq_d = SEQ_QUIESCE;
        end else if (ctrl.admin_load_done) begin
          seq_d = SEQ_RUN;
        end
      end
      SEQ_RUN: begin
        if (reset_request) begin
          seq_d = SEQ_QUIESCE;
        end else if (cc_shn != 2'b00) begin
          seq_d = SEQ_SHUTDOWN;
        end
      end
      SEQ_SHUTDOWN: begin
        if (reset_request) begin
          seq_d = SEQ_QUIESCE;
        end else if (ctrl.flush_done) begin
          seq_d = SEQ_SHUT_DONE;
        end
      end
      SEQ_SHUT_DONE, SEQ_FAULT: if (reset_request) seq_d = SEQ_QUIESCE;
      SEQ_QUIESCE: begin
        if (int'(count_q) >= SettleCycles && !ctrl.dma_busy && !ctrl.pi_busy) begin
          seq_d = SEQ_ABORT;
        end
      end
      SEQ_ABORT:                if (ftl_abort_ack) seq_d = SEQ_CLEAR;
      SEQ_CLEAR:                if (clear_end) seq_d = SEQ_IDLE;
      default:                  seq_d = SEQ_IDLE;
    endcase
  end

  // The sequencer starts in the clear state, so rst_n clears every unit like an FLR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q            <= SEQ_CLEAR;
      count_q          <= '0;
      func_q           <= 1'b1;
      flr_q            <= 1'b0;
      flr_req_q        <= 1'b0;
      flr_pend_q       <= 1'b0;
      nssr_pend_q      <= 1'b0;
      ep_flr_done      <= 1'b0;
      ep_subsys_reset  <= 1'b0;
      ftl_abort_req    <= 1'b0;
      ctrl.run         <= 1'b0;
      ctrl.quiesce     <= 1'b1;
      ctrl.ftl_discard <= 1'b0;
      ctrl.clear       <= 1'b1;
      ctrl.clear_start <= 1'b1;
      ctrl.clear_func  <= 1'b1;
      ctrl.shutdown    <= 1'b0;
      ctrl.admin_load  <= 1'b0;
      ctrl.gen         <= '0;
    end else begin
      seq_q     <= seq_d;
      flr_req_q <= ep_flr_req;

      // Reset requests
      if (ep_flr_req && !flr_req_q) begin
        flr_pend_q <= 1'b1;
      end
      if (wr_nssr_magic) begin
        nssr_pend_q <= 1'b1;
      end
      ep_subsys_reset <= wr_nssr_magic;

      // A function reset joins a drain in progress, and restarts a clear in progress
      if (seq_d == SEQ_QUIESCE || seq_q == SEQ_QUIESCE || seq_q == SEQ_ABORT ||
          seq_q == SEQ_CLEAR) begin
        if (func_pend) begin
          func_q      <= 1'b1;
          flr_q       <= flr_q || flr_pend_q;
          flr_pend_q  <= 1'b0;
          nssr_pend_q <= 1'b0;
        end
      end

      if (seq_d != seq_q || (seq_q == SEQ_CLEAR && func_pend)) begin
        count_q <= '0;
      end else if (int'(count_q) < ClearCycles) begin
        count_q <= count_q + 1'b1;
      end

      if (clear_end) begin
        func_q   <= 1'b0;
        flr_q    <= 1'b0;
        ctrl.gen <= ctrl.gen + 1'b1;
      end
      ep_flr_done      <= clear_end && flr_q;

      ftl_abort_req    <= (seq_d == SEQ_ABORT);
      ctrl.ftl_discard <= (seq_d == SEQ_ABORT);
      ctrl.quiesce     <= (seq_d == SEQ_QUIESCE) || (seq_d == SEQ_ABORT) || (seq_d == SEQ_CLEAR);
      ctrl.clear       <= (seq_d == SEQ_CLEAR);
      ctrl.clear_start <= clear_start;
      ctrl.clear_func  <= (seq_d == SEQ_CLEAR) && (func_q || func_pend);
      ctrl.run         <= (seq_d == SEQ_RUN) || (seq_d == SEQ_SHUTDOWN) || (seq_d == SEQ_SHUT_DONE);
      ctrl.shutdown    <= (seq_d == SEQ_SHUTDOWN) || (seq_d == SEQ_SHUT_DONE);
      ctrl.admin_load  <= (seq_d == SEQ_LOAD);
    end
  end

  // REGISTER STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cc_q    <= '0;
      aqa_q   <= '0;
      asq_q   <= '0;
      acq_q   <= '0;
      intm_q  <= '0;
      rdy_q   <= 1'b0;
      cfs_q   <= 1'b0;
      shst_q  <= SHST_NORMAL;
      nssro_q <= 1'b0;
    end else begin
      // A function-level reset clears the registers in the first cycle of its clear, so the
      // host can write CC and the admin queue registers while the tables are still being
      // cleared. The registered clear start keeps the FTL acknowledge out of these paths, and
      // a write in the same cycle lands after the clear.
      if (ctrl.clear_start && ctrl.clear_func) begin
        cc_q   <= '0;
        aqa_q  <= '0;
        asq_q  <= '0;
        acq_q  <= '0;
        intm_q <= '0;
      end
      if (wr_intms) begin
        intm_q <= intm_q | (w_high & w_high_mask);
      end
      if (wr_intmc) begin
        intm_q <= intm_q & ~(w_low & w_low_mask);
      end
      if (wr_cc) begin
        cc_q <= cc_written;
      end
      if (wr_aqa) begin
        aqa_q <= (aqa_q & ~w_high_mask) | (w_high & w_high_mask & 32'h0FFF_0FFF);
      end
      if (wr_asq) begin
        asq_q <= (asq_q & ~{w_high_mask, w_low_mask}) |
            ({w_high, w_low} & {w_high_mask, w_low_mask} & 64'hFFFF_FFFF_FFFF_F000);
      end
      if (wr_acq) begin
        acq_q <= (acq_q & ~{w_high_mask, w_low_mask}) |
            ({w_high, w_low} & {w_high_mask, w_low_mask} & 64'hFFFF_FFFF_FFFF_F000);
      end
      if (wr_csts && w_strb_q[4] && w_high[CSTS_NSSRO]) begin
        nssro_q <= 1'b0;
      end
      if (wr_nssr_magic) begin
        nssro_q <= 1'b1;
      end

      // Status
      if (seq_q == SEQ_LOAD_WAIT && seq_d == SEQ_RUN) begin
        rdy_q <= 1'b1;
      end
      if (seq_q == SEQ_IDLE && seq_d == SEQ_FAULT) begin
        cfs_q <= 1'b1;
      end
      if (seq_q != SEQ_CLEAR && (ctrl.fetch_cfs || ctrl.fw_cfs)) begin
        cfs_q <= 1'b1;
      end
      if (seq_q == SEQ_IDLE && cc_shn != 2'b00 && !cc_en) begin
        shst_q <= SHST_COMPLETE;
      end
      if (seq_d == SEQ_SHUTDOWN && seq_q != SEQ_SHUTDOWN) begin
        shst_q <= SHST_OCCURING;
      end
      if (seq_q == SEQ_SHUTDOWN && seq_d == SEQ_SHUT_DONE) begin
        shst_q <= SHST_COMPLETE;
      end

      // End of a reset
      if (clear_end) begin
        rdy_q  <= 1'b0;
        cfs_q  <= 1'b0;
        shst_q <= SHST_NORMAL;
      end
    end
  end

  // CONTROLLER STATE TO THE UNITS
  assign ctrl.iosqes   = cc_q[CC_IOSQES_LSB+:4];
  assign ctrl.iocqes   = cc_q[CC_IOCQES_LSB+:4];
  assign ctrl.ams      = cc_q[CC_AMS_LSB+:3];
  assign ctrl.aqa_asqs = aqa_q[11:0];
  assign ctrl.aqa_acqs = aqa_q[27:16];
  assign ctrl.asq      = asq_q;
  assign ctrl.acq      = acq_q;
  assign ctrl.cc       = cc_q;
  assign ctrl.csts     = csts;

  // SGL and PI support is reported by firmware in Identify, and the doorbell space is
  // decoded for every qid, so these inputs have no use here
  logic unused_inputs;
  assign unused_inputs = SGL_EN ^ PI_EN ^ (NUM_IOQ == 0) ^ db_q.take;

endmodule
