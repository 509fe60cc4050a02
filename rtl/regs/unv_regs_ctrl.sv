// Controller registers of BAR0 and the reset and shutdown sequencer.
module unv_regs_ctrl
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned DSTRD = 0,
    parameter bit WRR_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              clear_start,
    input  logic                              clear_func,
    input  logic                              reg_write,
    input  logic            [           11:0] write_offset,
    input  logic            [BAR0_DATA_W-1:0] write_data,
    input  logic            [BAR0_STRB_W-1:0] write_strobe,
    input  logic            [           11:0] read_offset,
    output logic            [BAR0_DATA_W-1:0] read_data,
    output logic            [           31:0] intm,
    input  logic                              ep_flr_req,
    output logic                              ep_flr_done,
    output logic                              ep_subsys_reset,
    output logic                              ftl_abort_req,
    input  logic                              ftl_abort_ack,
           unv_ctrl_if.regs                   ctrl
);

  // CONSTANTS
  localparam int unsigned ClearCycles = NUM_CTX + 64;
  localparam int unsigned ClearWidth = $clog2(ClearCycles + 1);
  localparam int unsigned SettleCycles = 8;
  localparam logic [31:0] CcWritable = 32'h00FF_FFF1;
  localparam logic [7:0] CapTimeout = 8'd2;  // 1 s in 500 ms units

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

  function automatic logic [31:0] byte_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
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
  assign intm = intm_q;

  // REGISTER READS
  always_comb begin
    read_data = '0;
    case (read_offset)
      12'h000: read_data = CapValue;
      12'h008: read_data = {intm_q, NVME_VS_2_0};
      12'h010: read_data = {cc_q, intm_q};
      12'h018: read_data = {csts, 32'd0};
      12'h020: read_data = {aqa_q, 32'd0};
      12'h028: read_data = asq_q;
      12'h030: read_data = acq_q;
      default: read_data = '0;
    endcase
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

  assign w_low = write_data[31:0];
  assign w_high = write_data[63:32];
  assign w_low_mask = byte_mask(write_strobe[3:0]);
  assign w_high_mask = byte_mask(write_strobe[7:4]);
  assign wr_intms = reg_write && (write_offset == 12'h008);
  assign wr_intmc = reg_write && (write_offset == 12'h010);
  assign wr_cc = reg_write && (write_offset == 12'h010) && (write_strobe[7:4] != '0);
  assign wr_csts = reg_write && (write_offset == 12'h018);
  assign wr_nssr_magic = reg_write && (write_offset == 12'h020) && (write_strobe[3:0] == 4'hF) &&
      (w_low == NSSR_MAGIC);
  assign wr_aqa = reg_write && (write_offset == 12'h020);
  assign wr_asq = reg_write && (write_offset == 12'h028);
  assign wr_acq = reg_write && (write_offset == 12'h030);
  assign cc_written = (cc_q & ~(w_high_mask & CcWritable)) | (w_high & w_high_mask & CcWritable);

  // SEQUENCER
  seq_e                  seq_q;
  seq_e                  seq_d;
  logic [ClearWidth-1:0] count_q;
  logic                  func_q;  // FLR or NSSR: clear function state too
  logic                  flr_q;  // answer with ep_flr_done
  logic                  nssr_q;  // an NSSR joined this clear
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
  logic                  clear_begin;
  logic                  clear_end_q;
  logic                  flr_end_q;

  assign cc_en = cc_q[CC_EN];
  assign cc_shn = cc_q[CC_SHN_LSB+:2];
  assign func_pend = flr_pend_q || nssr_pend_q;
  assign clear_end = (seq_q == SEQ_CLEAR) && (int'(count_q) == ClearCycles - 1) && !func_pend;
  assign reset_request = !cc_en || func_pend;
  assign clear_begin = (seq_d == SEQ_CLEAR) && ((seq_q != SEQ_CLEAR) || func_pend);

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
      seq_q                 <= SEQ_CLEAR;
      count_q               <= '0;
      func_q                <= 1'b1;
      flr_q                 <= 1'b0;
      nssr_q                <= 1'b0;
      flr_req_q             <= 1'b0;
      flr_pend_q            <= 1'b0;
      nssr_pend_q           <= 1'b0;
      ep_flr_done           <= 1'b0;
      ep_subsys_reset       <= 1'b0;
      ftl_abort_req         <= 1'b0;
      ctrl.run              <= 1'b0;
      ctrl.quiesce          <= 1'b1;
      ctrl.ftl_discard      <= 1'b0;
      ctrl.clear_next       <= 1'b1;
      ctrl.clear_start_next <= 1'b1;
      ctrl.clear_func_next  <= 1'b1;
      ctrl.clear_flr_next   <= 1'b0;
      ctrl.clear_nssr_next  <= 1'b0;
      clear_end_q           <= 1'b0;
      flr_end_q             <= 1'b0;
      ctrl.shutdown         <= 1'b0;
      ctrl.admin_load       <= 1'b0;
      ctrl.gen              <= '0;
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
          nssr_q      <= nssr_q || nssr_pend_q;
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
        func_q <= 1'b0;
        flr_q  <= 1'b0;
        nssr_q <= 1'b0;
      end

      // The units clear a cycle after the announcement, so the end is reported a cycle late
      clear_end_q <= clear_end;
      flr_end_q   <= clear_end && flr_q;
      ep_flr_done <= flr_end_q;

      // A handle quoted before the clear is stale from the announcement on
      if (clear_begin) begin
        ctrl.gen <= ctrl.gen + 1'b1;
      end

      ftl_abort_req <= (seq_d == SEQ_ABORT);
      ctrl.ftl_discard <= (seq_d == SEQ_ABORT);
      ctrl.quiesce <= (seq_d == SEQ_QUIESCE) || (seq_d == SEQ_ABORT) || (seq_d == SEQ_CLEAR);
      ctrl.clear_next <= (seq_d == SEQ_CLEAR);
      ctrl.clear_start_next <= clear_begin;
      ctrl.clear_func_next <= (seq_d == SEQ_CLEAR) && (func_q || func_pend);
      ctrl.clear_flr_next <= (seq_d == SEQ_CLEAR) && (flr_q || flr_pend_q);
      ctrl.clear_nssr_next <= (seq_d == SEQ_CLEAR) && (nssr_q || nssr_pend_q);
      ctrl.run <= (seq_d == SEQ_RUN) || (seq_d == SEQ_SHUTDOWN) || (seq_d == SEQ_SHUT_DONE);
      ctrl.shutdown <= (seq_d == SEQ_SHUTDOWN) || (seq_d == SEQ_SHUT_DONE);
      ctrl.admin_load <= (seq_d == SEQ_LOAD);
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
      if (clear_start && clear_func) begin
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
      // End of a reset, ahead of the status it lets change
      if (clear_end_q) begin
        rdy_q  <= 1'b0;
        cfs_q  <= 1'b0;
        shst_q <= SHST_NORMAL;
      end

      if (wr_csts && write_strobe[4] && w_high[CSTS_NSSRO]) begin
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
      if (seq_q != SEQ_CLEAR && !clear && (ctrl.fetch_cfs || ctrl.fw_cfs)) begin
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

endmodule
