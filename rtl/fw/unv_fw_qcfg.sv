// Firmware commands to the core: queue create and delete, the admin queue load, and the
// completion and transfer posts.
module unv_fw_qcfg
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
           unv_ctrl_if.fw                     ctrl,
           unv_qcfg_if.fw                     qcfg,
           unv_qstate_if.reader               qstate,
    input  logic                              start,      // QCFG_CMD written
    input  logic                [        2:0] start_op,
    input  logic                [  QID_W-1:0] qid,
    input  logic                [HADDR_W-1:0] base,
    input  logic                [  QSZ_W-1:0] size,
    input  logic                [  QID_W-1:0] cqid,
    input  logic                [        1:0] prio,
    input  logic                [  VEC_W-1:0] vector,
    input  logic                              ien,
    input  logic                [       15:0] nq_sq,      // I/O SQs allocated, 0's based
    input  logic                [       15:0] nq_cq,
    output logic                              busy,
    output logic                              done,
    output logic                              error,
    output unv_qop_e                          op,
    output logic                              done_pulse, // raises the queue command interrupt

    // Completion and transfer posts
    input  logic                            write_clear,    // the post was made in the clear
    input  logic                            write_dropped,  // the post was made before the clear
    input  logic                            cpl_post,       // CPL_STATUS written
    input  logic                            xfer_start,     // XFER_CTRL written
    input  logic            [ STATUS_W-1:0] post_status,    // CPL_STATUS, or the direction in bit 0
    input  logic            [FW_DATA_W-1:0] cpl_handle,
    input  logic            [         31:0] cpl_dw0,
    input  logic            [         31:0] cpl_dw1,
    input  logic            [FW_DATA_W-1:0] xfer_handle,
    input  logic            [         31:0] xfer_offset,
    input  logic            [   XLEN_W-1:0] xfer_len,
    input  logic            [         31:0] xfer_total,
           unv_fwcpl_if.fw                  fwcpl,
           unv_fwxfer_if.fw                 fwxfer,
    output logic            [          2:0] cpl_result,
    output logic                            xfer_busy,
    output logic                            xfer_done,
    output logic                            xfer_rejected,
    output unv_status_t                     xfer_status,
    output logic                            xfer_finish,    // pulse, the transfer ended
    output logic                            stale_valid,    // pulse, a post was rejected
    output logic            [FW_DATA_W-1:0] stale_handle
);

  localparam int unsigned SETTLE_CYCLES = 16;  // a grant in flight reaches sq_busy by then

  typedef enum logic [1:0] {
    ADMIN_IDLE,
    ADMIN_SQ,
    ADMIN_CQ
  } admin_state_e;

  typedef enum logic [1:0] {
    QCFG_IDLE,
    QCFG_ISSUE,
    QCFG_SETTLE,
    QCFG_DRAIN
  } qcfg_state_e;

  admin_state_e admin_state;
  admin_state_e admin_state_d;
  qcfg_state_e state;
  logic issue_next;
  logic valid_q;
  logic [$clog2(SETTLE_CYCLES+1)-1:0] settle_count;
  logic admin_busy;
  logic valid_fw;
  logic qid_ok;
  logic args_ok;
  logic take;
  unv_qop_e new_op;
  logic [HADDR_W-1:0] admin_sq_base;  // ASQ, ACQ and AQA taken at the load pulse
  logic [HADDR_W-1:0] admin_cq_base;
  logic [QSZ_W-1:0] admin_sq_size;
  logic [QSZ_W-1:0] admin_cq_size;

  // Padded to every queue ID, so that the read of a refused ID stays in range
  logic [(1<<QID_W)-1:0] sq_busy_pad;

  assign sq_busy_pad = (1 << QID_W)'(qstate.sq_busy);
  assign admin_busy = (admin_state != ADMIN_IDLE);
  assign qid_ok = (qid != '0) && (int'(qid) < NQ);
  assign new_op = unv_qop_e'(start_op);
  assign take = start && (state == QCFG_IDLE);
  assign busy = (state != QCFG_IDLE);

  // Creates need the entry sizes of CC, a page-aligned base and a queue ID within FEAT_NQ
  always_comb begin
    args_ok = qid_ok && (new_op != QOP_NONE) && (start_op <= 3'(QOP_DELETE_CQ));
    if (new_op == QOP_CREATE_SQ) begin
      args_ok = qid_ok && (ctrl.iosqes == 4'd6) && (base[11:0] == '0)
          && ({9'd0, qid} <= {1'b0, nq_sq} + 17'd1);
    end else if (new_op == QOP_CREATE_CQ) begin
      args_ok = qid_ok && (ctrl.iocqes == 4'd4) && (base[11:0] == '0)
          && ({9'd0, qid} <= {1'b0, nq_cq} + 17'd1);
    end
  end

  assign valid_fw = valid_q && (state == QCFG_ISSUE) && !admin_busy;
  assign issue_next = !clear && (((state == QCFG_IDLE) && take && args_ok) ||
                                 ((state == QCFG_ISSUE) && !(valid_fw && qcfg.ready)));

  // The valid is a flop of the next state, low in the clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= !ctrl.clear_next && ((admin_state_d != ADMIN_IDLE) || issue_next);
    end
  end

  // QUEUE CONTEXT WRITES
  // The fields leave from registers, loaded with what the next cycle offers: the admin queue
  // being loaded, else the firmware's arguments.
  logic                   admin_take;
  logic     [HADDR_W-1:0] admin_sq_base_d;
  logic     [HADDR_W-1:0] admin_cq_base_d;
  logic     [  QSZ_W-1:0] admin_sq_size_d;
  logic     [  QSZ_W-1:0] admin_cq_size_d;
  unv_qop_e               op_d;

  assign admin_take = ctrl.admin_load && (admin_state == ADMIN_IDLE);
  assign admin_sq_base_d = admin_take ? ctrl.asq : admin_sq_base;
  assign admin_cq_base_d = admin_take ? ctrl.acq : admin_cq_base;
  assign admin_sq_size_d = admin_take ? QSZ_W'(ctrl.aqa_asqs) : admin_sq_size;
  assign admin_cq_size_d = admin_take ? QSZ_W'(ctrl.aqa_acqs) : admin_cq_size;
  assign op_d = take ? new_op : op;

  always_ff @(posedge clk) begin
    qcfg.op <= op_d;
    qcfg.qid <= qid;
    qcfg.base <= base;
    qcfg.qsize <= size;
    qcfg.cqid <= cqid;
    qcfg.prio <= prio;
    qcfg.vector <= vector;
    qcfg.ien <= ien;
    if (admin_state_d == ADMIN_SQ) begin
      qcfg.op <= QOP_CREATE_SQ;
      qcfg.qid <= '0;
      qcfg.base <= admin_sq_base_d;
      qcfg.qsize <= admin_sq_size_d;
      qcfg.cqid <= '0;
      qcfg.prio <= '0;
      qcfg.vector <= '0;
      qcfg.ien <= 1'b1;
    end else if (admin_state_d == ADMIN_CQ) begin
      qcfg.op <= QOP_CREATE_CQ;
      qcfg.qid <= '0;
      qcfg.base <= admin_cq_base_d;
      qcfg.qsize <= admin_cq_size_d;
      qcfg.cqid <= '0;
      qcfg.prio <= '0;
      qcfg.vector <= '0;
      qcfg.ien <= 1'b1;
    end
  end

  assign qcfg.valid = valid_q;

  // ADMIN LOAD
  // The admin queue registers are copied at the load pulse, so that no path runs from the
  // register unit through this one to the queue units.
  always_ff @(posedge clk) begin
    admin_sq_base <= admin_sq_base_d;
    admin_cq_base <= admin_cq_base_d;
    admin_sq_size <= admin_sq_size_d;
    admin_cq_size <= admin_cq_size_d;
  end

  always_comb begin
    admin_state_d = admin_state;
    case (admin_state)
      ADMIN_IDLE: if (ctrl.admin_load) admin_state_d = ADMIN_SQ;
      ADMIN_SQ:   if (valid_q && qcfg.ready) admin_state_d = ADMIN_CQ;
      default:    if (valid_q && qcfg.ready) admin_state_d = ADMIN_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admin_state <= ADMIN_IDLE;
      ctrl.admin_load_done <= 1'b0;
    end else begin
      admin_state <= admin_state_d;
      ctrl.admin_load_done <= (admin_state == ADMIN_CQ) && (admin_state_d == ADMIN_IDLE);
    end
  end

  // FIRMWARE COMMANDS
  // A deleted SQ finishes only when its in-flight commands have their CQEs.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= QCFG_IDLE;
      op <= QOP_NONE;
      done <= 1'b0;
      error <= 1'b0;
      settle_count <= '0;
      done_pulse <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      case (state)
        QCFG_IDLE: begin
          if (take) begin
            op <= new_op;
            done <= 1'b0;
            error <= 1'b0;
            if (!args_ok) begin
              done <= 1'b1;
              error <= 1'b1;
              done_pulse <= 1'b1;
            end else begin
              state <= QCFG_ISSUE;
            end
          end
        end
        QCFG_ISSUE: begin
          if (valid_fw && qcfg.ready) begin
            settle_count <= '0;
            if (op == QOP_DELETE_SQ) begin
              state <= QCFG_SETTLE;
            end else begin
              state <= QCFG_IDLE;
              done <= 1'b1;
              done_pulse <= 1'b1;
            end
          end
        end
        QCFG_SETTLE: begin
          settle_count <= settle_count + 1'b1;
          if (int'(settle_count) == SETTLE_CYCLES - 1) begin
            state <= QCFG_DRAIN;
          end
        end
        default: begin
          if (!sq_busy_pad[qid]) begin
            state <= QCFG_IDLE;
            done <= 1'b1;
            done_pulse <= 1'b1;
          end
        end
      endcase
    end
  end

  // POST HANDLE CHECKS
  // A post is stale from the announcement of a clear to its end, whatever it quotes, since
  // the command unit is cleared behind it. The generation has already moved on by then. A
  // post made before the announcement but written in its first cycle or later belongs to the
  // old generation, so it is dropped with no rejection and leaves the results at reset.
  unv_handle_t cpl_hdl;
  unv_handle_t xfer_hdl;
  logic        in_clear;
  logic        cpl_stale;
  logic        xfer_stale;
  logic        cpl_take;
  logic        xfer_take;
  logic        clear_begin;
  logic        post_dropped;

  assign cpl_hdl.gen = cpl_handle[19:16];
  assign cpl_hdl.ctx = cpl_handle[CTX_W-1:0];
  assign xfer_hdl.gen = xfer_handle[19:16];
  assign xfer_hdl.ctx = xfer_handle[CTX_W-1:0];
  assign in_clear = ctrl.clear_next || clear || write_clear;
  assign cpl_stale = in_clear || (cpl_hdl.gen != ctrl.gen) || (int'(cpl_hdl.ctx) >= NUM_CTX);
  assign xfer_stale = in_clear || (xfer_hdl.gen != ctrl.gen) || (int'(xfer_hdl.ctx) >= NUM_CTX);
  assign clear_begin = ctrl.clear_next && !clear;
  assign post_dropped = clear_begin || write_dropped;
  assign cpl_take = cpl_post && !post_dropped && !fwcpl.valid;
  assign xfer_take = xfer_start && !post_dropped && !xfer_busy;
  assign xfer_finish = xfer_busy && fwxfer.done_valid && (fwxfer.done_ctx == fwxfer.ctx);

  assign stale_valid = (cpl_take && cpl_stale) || (xfer_take && xfer_stale);
  assign stale_handle = cpl_post ? cpl_handle : xfer_handle;

  // COMPLETION POST
  // The announcement drops a completion the command unit has not taken and clears the
  // result. Later rejections stay readable after the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwcpl.valid <= 1'b0;
      cpl_result  <= '0;
    end else begin
      if (fwcpl.valid && fwcpl.ready) begin
        fwcpl.valid <= 1'b0;
        cpl_result  <= 3'b001;
      end
      if (cpl_post && !post_dropped) begin
        if (fwcpl.valid) begin
          cpl_result <= 3'b100;
        end else if (cpl_stale) begin
          cpl_result <= 3'b010;
        end else begin
          fwcpl.valid <= 1'b1;
          cpl_result  <= 3'b100;
        end
      end
      if (ctrl.clear_next) begin
        fwcpl.valid <= 1'b0;
      end

      // Last, so that a completion taken in the same cycle does not outlive the clear
      if (clear_begin) begin
        cpl_result <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_take) begin
      fwcpl.ctx <= cpl_hdl.ctx;
      fwcpl.status <= unv_status_t'(post_status);
      fwcpl.dw0 <= cpl_dw0;
      fwcpl.dw1 <= cpl_dw1;
    end
  end

  // FIRMWARE TRANSFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwxfer.valid <= 1'b0;
      xfer_busy <= 1'b0;
      xfer_done <= 1'b0;
      xfer_rejected <= 1'b0;
      xfer_status <= STATUS_OK;
    end else begin
      if (fwxfer.valid && fwxfer.ready) begin
        fwxfer.valid <= 1'b0;
      end
      if (xfer_finish) begin
        xfer_busy   <= 1'b0;
        xfer_done   <= 1'b1;
        xfer_status <= fwxfer.done_status;
      end
      if (xfer_take) begin
        xfer_done   <= 1'b0;
        xfer_status <= STATUS_OK;
        if (xfer_stale) begin
          xfer_rejected <= 1'b1;
        end else begin
          xfer_rejected <= 1'b0;
          xfer_busy <= 1'b1;
          fwxfer.valid <= 1'b1;
        end
      end
      if (ctrl.clear_next) begin
        fwxfer.valid <= 1'b0;
        xfer_busy <= 1'b0;
      end

      // Last, so that a transfer ending in the same cycle does not outlive the clear
      if (clear_begin) begin
        xfer_done <= 1'b0;
        xfer_rejected <= 1'b0;
        xfer_status <= STATUS_OK;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xfer_take) begin
      fwxfer.ctx <= xfer_hdl.ctx;
      fwxfer.dir <= post_status[0] ? DIR_H2C : DIR_C2H;
      fwxfer.offset <= xfer_offset;
      fwxfer.len <= xfer_len;
      fwxfer.total <= xfer_total;
    end
  end

endmodule
