// Queue create and delete commands from firmware, and the admin queue load.
module unv_fw_qcfg
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input  logic                   clk,
    input  logic                   rst_n,
           unv_ctrl_if.fw          ctrl,
           unv_qcfg_if.fw          qcfg,
           unv_qstate_if.reader    qstate,
    input  logic                   start,      // QCFG_CMD written
    input  logic       [      2:0] start_op,
    input  logic       [QID_W-1:0] qid,
    input  logic       [HADDR_W-1:0] base,
    input  logic       [QSZ_W-1:0] size,
    input  logic       [QID_W-1:0] cqid,
    input  logic       [      1:0] prio,
    input  logic       [VEC_W-1:0] vector,
    input  logic                   ien,
    input  logic       [     15:0] nq_sq,      // I/O SQs allocated, 0's based
    input  logic       [     15:0] nq_cq,
    output logic                   busy,
    output logic                   done,
    output logic                   error,
    output unv_qop_e               op,
    output logic                   done_pulse  // raises the queue command interrupt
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
  qcfg_state_e state;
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

  assign valid_fw = (state == QCFG_ISSUE) && !admin_busy;

  // QUEUE CONTEXT WRITES
  always_comb begin
    qcfg.valid = admin_busy || valid_fw;
    qcfg.op = op;
    qcfg.qid = qid;
    qcfg.base = base;
    qcfg.qsize = size;
    qcfg.cqid = cqid;
    qcfg.prio = prio;
    qcfg.vector = vector;
    qcfg.ien = ien;
    if (admin_state == ADMIN_SQ) begin
      qcfg.op = QOP_CREATE_SQ;
      qcfg.qid = '0;
      qcfg.base = admin_sq_base;
      qcfg.qsize = admin_sq_size;
      qcfg.cqid = '0;
      qcfg.prio = '0;
      qcfg.vector = '0;
      qcfg.ien = 1'b1;
    end else if (admin_state == ADMIN_CQ) begin
      qcfg.op = QOP_CREATE_CQ;
      qcfg.qid = '0;
      qcfg.base = admin_cq_base;
      qcfg.qsize = admin_cq_size;
      qcfg.cqid = '0;
      qcfg.prio = '0;
      qcfg.vector = '0;
      qcfg.ien = 1'b1;
    end
  end

  // ADMIN LOAD
  // The admin queue registers are copied at the load pulse, so that no path runs from the
  // register unit through this one to the queue units.
  always_ff @(posedge clk) begin
    if (ctrl.admin_load && admin_state == ADMIN_IDLE) begin
      admin_sq_base <= ctrl.asq;
      admin_cq_base <= ctrl.acq;
      admin_sq_size <= QSZ_W'(ctrl.aqa_asqs);
      admin_cq_size <= QSZ_W'(ctrl.aqa_acqs);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admin_state <= ADMIN_IDLE;
      ctrl.admin_load_done <= 1'b0;
    end else begin
      ctrl.admin_load_done <= 1'b0;
      case (admin_state)
        ADMIN_IDLE: begin
          if (ctrl.admin_load) begin
            admin_state <= ADMIN_SQ;
          end
        end
        ADMIN_SQ: begin
          if (qcfg.ready) begin
            admin_state <= ADMIN_CQ;
          end
        end
        default: begin
          if (qcfg.ready) begin
            admin_state <= ADMIN_IDLE;
            ctrl.admin_load_done <= 1'b1;
          end
        end
      endcase
    end
  end

  // FIRMWARE COMMANDS
  // A deleted SQ finishes only when its in-flight commands have their CQEs.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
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

endmodule
