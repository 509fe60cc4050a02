// Abort slots: commands of one SQ before the tail seen at arming, matched by CID.
module unv_cmd_abort
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Abort command at the intake
    input  logic             arm_valid,
    output logic             arm_ready,
    input  logic [CTX_W-1:0] arm_ctx,
    input  logic [     15:0] arm_sqid,
    input  logic [     15:0] arm_cid,
    input  logic [      1:0] arm_queued,  // SQEs of that SQ waiting in the intake FIFO
    output logic             arming,      // intake pops must wait

    // Queue pointers
    input logic [NQ-1:0]            sq_valid,
    input logic [NQ-1:0][QSZ_W-1:0] sq_tail,
    input logic [NQ-1:0][QSZ_W-1:0] sq_head,
    input logic [NQ-1:0][QSZ_W-1:0] sq_size,

    // SQEs taken from the intake
    input  logic                   pop_valid,
    input  logic [      QID_W-1:0] pop_sqid,
    output logic [ABORT_SLOTS-1:0] pop_cand,

    // Slots as the decode stages see them
    output logic [ABORT_SLOTS-1:0]            armed,
    output logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,
    output logic [ABORT_SLOTS-1:0][     15:0] slot_cid,
    output logic [ABORT_SLOTS-1:0]            mark,       // pulse, candidates in flight join
    input  logic [ABORT_SLOTS-1:0]            match,
    input  logic [ABORT_SLOTS-1:0]            cand_live,
    input  logic [ABORT_SLOTS-1:0]            hold,       // a match waits for its answer
    output logic [ABORT_SLOTS-1:0]            finish,     // pulse, the slot takes no more matches

    // Abort completions
    output logic                    cpl_valid,
    input  logic                    cpl_ready,
    output logic        [CTX_W-1:0] cpl_ctx,
    output unv_status_t             cpl_status,
    output logic        [     31:0] cpl_dw0
);

  localparam int unsigned SlotW = $clog2(ABORT_SLOTS);
  localparam int unsigned QidSpan = 1 << QID_W;
  localparam int unsigned TargetW = QSZ_W + 2;
  localparam logic [7:0] SC_ABORT_LIMIT = 8'h03;
  localparam int unsigned TimerW = $clog2(ABORT_TIMEOUT + 1);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ARMING,
    SLOT_ACTIVE,
    SLOT_DONE
  } slot_state_e;

  slot_state_e [ABORT_SLOTS-1:0] state;
  logic [ABORT_SLOTS-1:0][CTX_W-1:0] ctx;
  logic [ABORT_SLOTS-1:0][TargetW-1:0] target;
  logic [ABORT_SLOTS-1:0][TargetW-1:0] delivered;
  logic [ABORT_SLOTS-1:0] aborted;
  logic [ABORT_SLOTS-1:0] counting;
  logic [ABORT_SLOTS-1:0] resolve;
  logic [ABORT_SLOTS-1:0][TimerW-1:0] timer;
  logic [ABORT_SLOTS-1:0] expired;

  // Queue fields padded to every queue ID, so an ID past NQ reads an SQ that does not exist
  logic [QidSpan-1:0] valid_pad;
  logic [QidSpan-1:0][QSZ_W-1:0] tail_pad;
  logic [QidSpan-1:0][QSZ_W-1:0] head_pad;
  logic [QidSpan-1:0][QSZ_W-1:0] size_pad;

  assign valid_pad = QidSpan'(sq_valid);
  assign tail_pad  = (QidSpan * QSZ_W)'(sq_tail);
  assign head_pad  = (QidSpan * QSZ_W)'(sq_head);
  assign size_pad  = (QidSpan * QSZ_W)'(sq_size);

  // SLOT CHOICE
  logic [SlotW-1:0] free_slot;
  logic any_free;
  logic sq_ok;
  logic [QID_W-1:0] arm_qid;
  logic arm_take;

  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int k = ABORT_SLOTS - 1; k >= 0; k--) begin
      if (state[k] == SLOT_FREE) begin
        free_slot = SlotW'(k);
        any_free  = 1'b1;
      end
    end
  end

  assign arm_qid = QID_W'(arm_sqid);
  assign sq_ok   = (arm_sqid != '0) && (arm_sqid < 16'(NQ)) && valid_pad[arm_qid];

  // ARMING PIPELINE
  // Tail minus head, wrapped, plus the SQEs already in the intake FIFO, over three stages.
  logic [2:0] arm_stage;
  logic [SlotW-1:0] arm_slot;
  logic [QSZ_W-1:0] arm_tail;
  logic [QSZ_W-1:0] arm_head;
  logic [QSZ_W-1:0] arm_size;
  logic [1:0] arm_queued_q;
  logic [TargetW-1:0] arm_diff;
  logic [TargetW-1:0] arm_entries;
  logic [TargetW-1:0] arm_wrap;

  assign arming = (arm_stage != '0);

  // Immediate answers wait in one register
  logic imm_valid;
  logic [CTX_W-1:0] imm_ctx;
  unv_status_t imm_status;
  logic [31:0] imm_dw0;

  assign arm_ready = !arming && !imm_valid;
  assign arm_take  = arm_valid && arm_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arm_stage <= '0;
    end else begin
      arm_stage <= {arm_stage[1:0], arm_take && sq_ok && any_free};
    end
  end

  always_ff @(posedge clk) begin
    if (arm_take) begin
      arm_slot <= free_slot;
      arm_tail <= tail_pad[arm_qid];
      arm_head <= head_pad[arm_qid];
      arm_size <= size_pad[arm_qid];
      arm_queued_q <= arm_queued;
    end
    if (arm_stage[0]) begin
      arm_diff <= TargetW'({1'b0, arm_tail}) - TargetW'({1'b0, arm_head});
      arm_entries <= TargetW'({1'b0, arm_size}) + TargetW'(1);
    end
    if (arm_stage[1]) begin
      arm_wrap <= arm_diff[TargetW-1] ? arm_diff + arm_entries : arm_diff;
    end
  end

  // SLOTS
  always_comb begin
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      counting[k] = (delivered[k] != target[k]);
      armed[k] = (state[k] == SLOT_ACTIVE) || (state[k] == SLOT_ARMING);
      pop_cand[k] = (state[k] == SLOT_ACTIVE) && counting[k] && (pop_sqid == slot_sqid[k]);
      resolve[k] = ((state[k] == SLOT_ARMING) && match[k]) || ((state[k] == SLOT_ACTIVE)
          && (match[k] || !valid_pad[slot_sqid[k]] || (!counting[k] && !cand_live[k])
          || (counting[k] && expired[k] && !hold[k])));
      mark[k] = arm_stage[0] && (arm_slot == SlotW'(k));
    end
  end

  // TIME-OUT
  // Counted from the Abort's intake. Only a slot still waiting for commands to be fetched
  // gives up, and a parked match waiting for its answer holds it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expired <= '0;
      timer   <= '0;
    end else begin
      for (int k = 0; k < ABORT_SLOTS; k++) begin
        if (arm_take && sq_ok && any_free && (free_slot == SlotW'(k))) begin
          expired[k] <= 1'b0;
          timer[k]   <= '0;
        end else if (!expired[k]) begin
          expired[k] <= (timer[k] == TimerW'(ABORT_TIMEOUT - 2));
          timer[k]   <= timer[k] + TimerW'(1);
        end
      end
    end
  end

  // Completions: the immediate answer first, then the lowest finished slot
  logic [SlotW-1:0] done_slot;
  logic any_done;

  always_comb begin
    done_slot = '0;
    any_done  = 1'b0;
    for (int k = ABORT_SLOTS - 1; k >= 0; k--) begin
      if (state[k] == SLOT_DONE) begin
        done_slot = SlotW'(k);
        any_done  = 1'b1;
      end
    end
  end

  assign cpl_valid = imm_valid || any_done;
  assign cpl_ctx = imm_valid ? imm_ctx : ctx[done_slot];
  assign cpl_status = imm_valid ? imm_status : STATUS_OK;
  assign cpl_dw0 = imm_valid ? imm_dw0 : {31'd0, !aborted[done_slot]};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= '{default: SLOT_FREE};
      imm_valid <= 1'b0;
      finish <= '0;
    end else begin
      finish <= '0;
      if (cpl_valid && cpl_ready) begin
        if (imm_valid) begin
          imm_valid <= 1'b0;
        end else begin
          state[done_slot] <= SLOT_FREE;
        end
      end
      if (arm_take) begin
        if (sq_ok && any_free) begin
          state[free_slot] <= SLOT_ARMING;
        end else begin
          imm_valid <= 1'b1;
        end
      end
      if (arm_stage[2] && (state[arm_slot] == SLOT_ARMING)) begin
        state[arm_slot] <= SLOT_ACTIVE;
      end
      for (int k = 0; k < ABORT_SLOTS; k++) begin
        if (resolve[k]) begin
          state[k]  <= SLOT_DONE;
          finish[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm_take) begin
      imm_ctx <= arm_ctx;
      imm_status <= STATUS_OK;
      imm_dw0 <= 32'd1;
      if (sq_ok && !any_free) begin
        imm_status <= mk_status(SCT_CMD_SPECIFIC, SC_ABORT_LIMIT);
        imm_dw0 <= '0;
      end
      if (sq_ok && any_free) begin
        ctx[free_slot] <= arm_ctx;
        slot_sqid[free_slot] <= arm_qid;
        slot_cid[free_slot] <= arm_cid;
      end
    end
    if (arm_stage[2]) begin
      target[arm_slot] <= arm_wrap + TargetW'(arm_queued_q);
      delivered[arm_slot] <= '0;
    end
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      if (pop_valid && pop_cand[k]) begin
        delivered[k] <= delivered[k] + TargetW'(1);
      end
      if (resolve[k]) begin
        aborted[k] <= match[k];
      end
    end
  end

endmodule
