// Issue stage: lock waits, fused Write hold, completions without the FTL and the FTL command.
module unv_cmd_issue
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned WQ_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic quiesce,
    input logic shutdown,
    input logic cmd_busy,

    // Last decode stage
    input  logic                     s3_valid,
    input  unv_cmd_dec_t             s3,
    input  unv_status_t              s3_status,
    input  logic         [LBA_W-1:0] s3_elba,
    input  unv_cand_t                s3_cand,
    output logic                     issue_accept,  // a passing command may enter
    output logic                     grant_s3,      // a failing command may complete

    // Abort slots
    input  logic      [ABORT_SLOTS-1:0]            slot_armed,
    input  logic      [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,
    input  logic      [ABORT_SLOTS-1:0][     15:0] slot_cid,
    input  unv_cand_t                              slot_mark,
    input  unv_cand_t                              slot_finish,
    output logic                                   issue_valid,
    output unv_cand_t                              issue_cand,
    output unv_cand_t                              issue_match,  // matched and aborted here
    input  logic                                   abort_cpl_valid,
    output logic                                   abort_cpl_ready,
    input  logic      [      CTX_W-1:0]            abort_cpl_ctx,
    input  unv_status_t                            abort_cpl_status,
    input  logic      [           31:0]            abort_cpl_dw0,

    // Free contexts, for the shutdown flush
    input  logic             pref_valid,
    input  logic [CTX_W-1:0] pref_head,
    input  logic             intake_idle,  // nothing can leave the intake this cycle
    output logic             flush_take,

    // Read check settings for the PI unit
    output logic                   cfg_valid,
    output logic       [CTX_W-1:0] cfg_ctx,
    output logic                   cfg_lba4k,
    output logic                   cfg_pi_en,
    output unv_picfg_t             cfg_picfg,

    // FTL command port
    output logic                 ftl_cmd_valid,
    input  logic                 ftl_cmd_ready,
    output logic [    CTX_W-1:0] ftl_cmd_tag,
    output logic [   NSID_W-1:0] ftl_cmd_nsid,
    output logic [    LBA_W-1:0] ftl_cmd_slba,
    output logic [    NLB_W-1:0] ftl_cmd_nlb,
    output logic [FTL_OPC_W-1:0] ftl_cmd_opc,
    output logic                 ftl_cmd_fua,
    output logic                 ftl_cmd_pi,

    // FTL completions taken and completion requests released
    input logic                    ftl_done_valid,
    input logic        [CTX_W-1:0] ftl_done_ctx,
    input logic                    cpl_done_valid,
    input logic        [CTX_W-1:0] cpl_done_ctx,
    input unv_status_t             cpl_done_status,

    // Commands the hardware completes without the FTL
    output logic                    fail_valid,
    input  logic                    fail_ready,
    output logic        [CTX_W-1:0] fail_ctx,
    output unv_status_t             fail_status,
    output logic        [     31:0] fail_dw0,

    // Write-direction commands to the unit generator
    output logic                                   wq_push,
    output unv_cmd_wcmd_t                          wq_cmd,
    input  logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,

    // Contexts coming back, for the flush
    input logic             ret_valid,
    input logic [CTX_W-1:0] ret_ctx,
    input logic             ret_credit,

    output logic             busy,
    output logic             flush_active,
    output logic [CTX_W-1:0] flush_ctx
);

  localparam logic [NSID_W-1:0] NsidAll = '1;
  localparam int unsigned LockBuckets = 16;
  localparam int unsigned LockRegionShift = 5;  // 32 blocks a bucket region

  typedef enum logic [1:0] {
    LOCK_IDLE,
    LOCK_DRAIN
  } lock_state_e;

  typedef enum logic [1:0] {
    HOLD_IDLE,
    HOLD_AWAIT,  // Compare issued, its Write not here yet
    HOLD_WAIT    // Write held until the Compare completes
  } hold_state_e;

  logic s3_fail;
  logic s3_move;
  logic issue_leave;

  assign s3_fail = (s3_status != STATUS_OK);
  // A command enters only an empty stage. The stage then takes a command every other cycle,
  // far above the command rate, and the backpressure into decode stays off the issue logic.
  assign issue_accept = !issue_valid;
  assign s3_move = s3_valid && (s3_fail ? grant_s3 : issue_accept);

  // ISSUE STAGE
  // Commands wait here before FTL issue, in order. A fused Compare takes its lock entry and
  // drains the earlier writes of its buckets here, and a Write that overlaps a held entry
  // waits here.
  unv_cmd_dec_t issue;
  logic issue_load;
  logic issue_hold;
  logic issue_fail;
  logic issue_abort;
  logic issue_counted;
  logic issue_go;
  unv_status_t issue_fail_status;
  logic grant_issue;
  lock_state_e lock_state;
  logic partner_failed;  // the Write of the pair at the issue stage failed in decode
  logic partner_ready;
  logic pair_broken;  // the Compare left the issue stage without FTL issue
  logic lock_overlap;
  logic lock_entry_free;
  logic lock_take;
  logic lock_cancel;
  logic lock_drained;
  logic out_valid;
  logic out_wdata;
  logic out_flush;
  logic out_free;
  logic out_move;
  logic hold_issue;
  hold_state_e hold_state;

  // The FTL command register is loaded only when empty, so the FTL's ready signal reaches
  // nothing but the register's own valid bit
  assign out_move = out_valid && ftl_cmd_ready;
  assign out_free = !out_valid;

  unv_cand_t cid_match;

  always_comb begin
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      cid_match[k] = issue_cand[k] && slot_armed[k] && (issue.cid == slot_cid[k]);
    end
  end

  assign issue_match = (issue_fail && issue_abort) ? cid_match : '0;

  assign issue_abort = issue_valid && (issue.fuse != FUSE_SECOND) && (|cid_match);
  assign issue_counted = (issue.opc == FTL_WRITE) || (issue.opc == FTL_WZEROES);
  assign partner_ready = s3_valid && (s3.fuse == FUSE_SECOND) && !s3_fail;

  assign lock_take = issue_valid && (issue.fuse == FUSE_FIRST) && !issue_abort
      && (lock_state == LOCK_IDLE) && !partner_failed && partner_ready && !lock_overlap
      && lock_entry_free && lock_drained && (hold_state == HOLD_IDLE);
  assign lock_cancel = issue_fail && (issue.fuse == FUSE_FIRST) && (lock_state == LOCK_DRAIN);

  always_comb begin
    issue_go = 1'b0;
    unique case (issue.fuse)
      FUSE_FIRST: issue_go = (lock_state == LOCK_DRAIN) && lock_drained;
      FUSE_SECOND: issue_go = 1'b0;
      default: issue_go = !(issue_counted && lock_overlap);
    endcase
  end

  assign issue_load = issue_valid && !issue_abort && issue_go && !quiesce && out_free
      && !hold_issue && (!issue.wdata || (wq_free != '0));
  assign issue_hold = issue_valid && (issue.fuse == FUSE_SECOND) && !pair_broken
      && (hold_state == HOLD_AWAIT);

  always_comb begin
    issue_fail_status = mk_status(SCT_GENERIC, SC_FUSED_FAILED);
    if (issue_abort) begin
      issue_fail_status = mk_status(SCT_GENERIC, SC_ABORT_REQUESTED);
    end
  end

  assign issue_fail = grant_issue;
  assign issue_leave = issue_load || issue_hold || issue_fail;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_valid <= 1'b0;
      issue_cand <= '0;
      cfg_valid <= 1'b0;
      lock_state <= LOCK_IDLE;
      partner_failed <= 1'b0;
      pair_broken <= 1'b0;
    end else begin
      if (s3_move && !s3_fail) begin
        issue_valid <= 1'b1;
      end else if (issue_leave) begin
        issue_valid <= 1'b0;
      end
      issue_cand <= (s3_move && !s3_fail)
          ? cand_update(s3_cand, s3.sqid, slot_mark, slot_finish, slot_sqid)
          : cand_update(issue_cand, issue.sqid, slot_mark, slot_finish, slot_sqid);
      cfg_valid <= s3_move && !s3_fail && (s3.opc == FTL_READ);

      if (lock_take) begin
        lock_state <= LOCK_DRAIN;
      end else if (issue_load || issue_fail) begin
        lock_state <= LOCK_IDLE;
      end

      if (s3_move && !s3_fail && s3.fuse == FUSE_FIRST) begin
        partner_failed <= 1'b0;
      end else if (s3_move && s3_fail && s3.fuse == FUSE_SECOND) begin
        partner_failed <= 1'b1;
      end

      if (issue_fail && issue.fuse == FUSE_FIRST) begin
        pair_broken <= 1'b1;
      end else if (issue_load && issue.fuse == FUSE_FIRST) begin
        pair_broken <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_move && !s3_fail) begin
      issue <= s3;
      issue.elba <= s3_elba;
      cfg_ctx <= s3.ctx;
      cfg_lba4k <= s3.lba4k;
      cfg_pi_en <= s3.pi_en;
      cfg_picfg <= s3.picfg;
    end
  end

  // LOCK TABLE AND WRITE EPOCHS
  logic out_load;
  logic [CTX_W-1:0] out_load_ctx;
  logic out_load_counted;
  logic [LockBuckets-1:0] lock_mask;  // buckets of the issue-stage command
  logic [LockBuckets-1:0] hold_mask;
  logic [LockBuckets-1:0] out_load_mask;

  unv_cmd_lock #(
      .NUM_CTX     (NUM_CTX),
      .BUCKETS     (LockBuckets),
      .BUCKET_SHIFT(LockRegionShift)
  ) u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .query_load   (s3_move && !s3_fail),
      .query_nsid   (s3.nsid),
      .query_slba   (s3.slba),
      .query_elba   (s3_elba),
      .query_nlb    (s3.nlb),
      .overlap      (lock_overlap),
      .query_mask   (lock_mask),
      .entry_free   (lock_entry_free),
      .take         (lock_take),
      .take_nsid    (issue.nsid),
      .take_slba    (issue.slba),
      .take_elba    (issue.elba),
      .cancel       (lock_cancel),
      .bind_valid   (issue_hold),
      .bind_ctx     (issue.ctx),
      .drained      (lock_drained),
      .issue_valid  (out_load),
      .issue_ctx    (out_load_ctx),
      .issue_counted(out_load_counted),
      .issue_mask   (out_load_mask),
      .done_valid   (ftl_done_valid),
      .done_ctx     (ftl_done_ctx),
      .release_valid(cpl_done_valid),
      .release_ctx  (cpl_done_ctx)
  );

  // FUSED WRITE HOLD
  // The pair's Write waits here, off the issue stage, for its Compare's completion.
  unv_cmd_dec_t hold;
  logic [CTX_W-1:0] hold_compare_ctx;
  logic hold_result_valid;
  logic hold_result_ok;
  logic hold_fail;
  logic grant_hold;

  assign hold_issue = (hold_state == HOLD_WAIT) && hold_result_valid && hold_result_ok
      && !quiesce && out_free && (!hold.wdata || (wq_free != '0));
  assign hold_fail = grant_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_state <= HOLD_IDLE;
      hold_result_valid <= 1'b0;
      hold_result_ok <= 1'b0;
    end else begin
      unique case (hold_state)
        HOLD_IDLE: begin
          if (issue_load && issue.fuse == FUSE_FIRST) begin
            hold_state <= HOLD_AWAIT;
            hold_result_valid <= 1'b0;
          end
        end
        HOLD_AWAIT: begin
          if (issue_hold) begin
            hold_state <= HOLD_WAIT;
          end
        end
        default: begin
          if (hold_issue || hold_fail) begin
            hold_state <= HOLD_IDLE;
          end
        end
      endcase
      if (hold_state != HOLD_IDLE && cpl_done_valid && cpl_done_ctx == hold_compare_ctx) begin
        hold_result_valid <= 1'b1;
        hold_result_ok <= (cpl_done_status == STATUS_OK);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load && issue.fuse == FUSE_FIRST) begin
      hold_compare_ctx <= issue.ctx;
    end
    if (issue_hold) begin
      hold <= issue;
      hold_mask <= lock_mask;
    end
  end

  // COMPLETIONS WITHOUT THE FTL
  // Abort answers first, then the held Write, the issue stage and decode failures.
  logic fail_free;
  logic want_hold;
  logic want_issue;

  assign fail_free = !fail_valid || fail_ready;
  assign want_hold = (hold_state == HOLD_WAIT) && hold_result_valid && !hold_result_ok;
  assign want_issue = issue_valid && (issue_abort || (issue.fuse == FUSE_SECOND && pair_broken)
      || (issue.fuse == FUSE_FIRST && lock_state == LOCK_IDLE && partner_failed));
  assign abort_cpl_ready = fail_free;
  assign grant_hold = fail_free && !abort_cpl_valid && want_hold;
  assign grant_issue = fail_free && !abort_cpl_valid && !want_hold && want_issue;
  assign grant_s3 = fail_free && !abort_cpl_valid && !want_hold && !want_issue && s3_valid
      && s3_fail;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fail_valid <= 1'b0;
    end else if ((abort_cpl_valid && fail_free) || grant_hold || grant_issue || grant_s3) begin
      fail_valid <= 1'b1;
    end else if (fail_ready) begin
      fail_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_cpl_valid && fail_free) begin
      fail_ctx <= abort_cpl_ctx;
      fail_status <= abort_cpl_status;
      fail_dw0 <= abort_cpl_dw0;
    end else if (grant_hold) begin
      fail_ctx <= hold.ctx;
      fail_status <= mk_status(SCT_GENERIC, SC_FUSED_FAILED);
      fail_dw0 <= '0;
    end else if (grant_issue) begin
      fail_ctx <= issue.ctx;
      fail_status <= issue_fail_status;
      fail_dw0 <= '0;
    end else if (grant_s3) begin
      fail_ctx <= s3.ctx;
      fail_status <= s3_status;
      fail_dw0 <= '0;
    end
  end

  // SHUTDOWN FLUSH
  // The flush uses a context of its own, taken without a fetch credit and returned without one.
  logic flush_done_seen;

  assign flush_take = shutdown && !cmd_busy && !flush_active && !flush_done_seen && !clear
      && !quiesce && !issue_valid && out_free && pref_valid && intake_idle && !hold_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flush_active <= 1'b0;
      flush_done_seen <= 1'b0;
    end else begin
      if (flush_take) begin
        flush_active <= 1'b1;
      end else if (ret_valid && !ret_credit && flush_active && ret_ctx == flush_ctx) begin
        flush_active <= 1'b0;
        flush_done_seen <= 1'b1;
      end
      if (!shutdown) begin
        flush_done_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_take) begin
      flush_ctx <= pref_head;
    end
  end

  // FTL COMMAND
  unv_cmd_dec_t out_rec;

  assign out_rec = hold_issue ? hold : issue;
  assign out_load = issue_load || hold_issue || flush_take;
  assign out_load_ctx = flush_take ? pref_head : out_rec.ctx;
  assign out_load_mask = hold_issue ? hold_mask : lock_mask;
  assign out_load_counted = !flush_take
      && ((out_rec.opc == FTL_WRITE) || (out_rec.opc == FTL_WZEROES));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (out_move) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load || hold_issue) begin
      ftl_cmd_tag <= out_rec.ctx;
      ftl_cmd_nsid <= out_rec.nsid;
      ftl_cmd_slba <= out_rec.slba;
      ftl_cmd_nlb <= out_rec.nlb;
      ftl_cmd_opc <= out_rec.opc;
      ftl_cmd_fua <= out_rec.fua;
      ftl_cmd_pi <= out_rec.pi_en;
      out_wdata <= out_rec.wdata;
      out_flush <= 1'b0;
      wq_cmd.ctx <= out_rec.ctx;
      wq_cmd.data <= out_rec.data;
      wq_cmd.pi_en <= out_rec.pi_en;
      wq_cmd.picfg <= out_rec.picfg;
    end else if (flush_take) begin
      ftl_cmd_tag <= pref_head;
      ftl_cmd_nsid <= NsidAll;
      ftl_cmd_slba <= '0;
      ftl_cmd_nlb <= '0;
      ftl_cmd_opc <= FTL_FLUSH;
      ftl_cmd_fua <= 1'b0;
      ftl_cmd_pi <= 1'b0;
      out_wdata <= 1'b0;
      out_flush <= 1'b1;
    end
  end

  assign ftl_cmd_valid = out_valid;

  // The unit generator sees a write only once the FTL has taken its command
  assign wq_push = out_move && out_wdata;


  assign busy = issue_valid || fail_valid || (out_valid && !out_flush) || (hold_state != HOLD_IDLE);

endmodule
