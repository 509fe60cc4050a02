// Issue stage: wait list, fused pairs, completions without the FTL and the FTL command.
module unv_cmd_issue
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX  = 1024,
    parameter int unsigned WQ_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,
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
    input logic [ABORT_SLOTS-1:0] slot_armed,
    input logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,
    input logic [ABORT_SLOTS-1:0][15:0] slot_cid,
    input unv_cand_t slot_mark,
    input unv_cand_t slot_finish,
    output logic issue_valid,
    output unv_cand_t issue_cand,
    output unv_cand_t issue_match,  // matched and aborted here
    output unv_cand_t match_hold,  // a parked match awaits its answer
    output unv_cand_t wait_cand,  // candidates in the wait list
    input logic abort_cpl_valid,
    output logic abort_cpl_ready,
    input logic [CTX_W-1:0] abort_cpl_ctx,
    input unv_status_t abort_cpl_status,
    input logic [31:0] abort_cpl_dw0,

    // Free contexts, for the shutdown flush
    input  logic             pref_valid,
    input  logic [CTX_W-1:0] pref_head,
    input  logic             intake_idle,  // nothing can leave the intake this cycle
    output logic             flush_take,

    // Read check settings for the PI unit
    output logic                   cfg_valid,
    output logic       [CTX_W-1:0] cfg_ctx,
    output logic                   cfg_lba4k,
    output logic       [NLB_W-1:0] cfg_nlb,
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

  logic s3_fail;
  logic s3_move;
  logic issue_leave;

  assign s3_fail = (s3_status != STATUS_OK);
  // A command enters only an empty stage. The stage then takes a command every other cycle,
  // far above the command rate, and the backpressure into decode stays off the issue logic.
  assign issue_accept = !issue_valid;
  assign s3_move = s3_valid && (s3_fail ? grant_s3 : issue_accept);

  // ISSUE STAGE
  // The head goes to the FTL, parks in the wait list or completes here. It waits only for a
  // free list entry, the FTL command register and the write queue.
  unv_cmd_dec_t issue;
  logic issue_load;
  logic issue_fail;
  logic issue_abort;
  logic issue_counted;
  logic grant_issue;
  logic partner_failed;  // the Write of the pair at the issue stage failed in decode
  logic partner_ready;
  logic pair_broken;  // the Compare left the issue stage with an error
  logic head_blocked;
  logic head_go;
  logic park;
  logic park_write;
  logic park_first;
  logic park_second;
  logic head_take;
  unv_wait_e park_kind;
  logic out_valid;
  logic out_wdata;
  logic out_flush;
  logic out_free;
  logic out_move;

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

  assign issue_abort   = issue_valid && (issue.fuse != FUSE_SECOND) && (|cid_match);
  assign issue_counted = (issue.opc == FTL_WRITE) || (issue.opc == FTL_WZEROES);
  assign partner_ready = s3_valid && (s3.fuse == FUSE_SECOND) && !s3_fail;

  // Wait list and lock signals used here
  logic lock_entry_free;
  logic lock_drained;
  logic wait_free_one;
  logic wait_free_two;
  logic wait_take;
  logic wait_issue;
  logic wait_busy;

  assign head_go = issue_valid && !issue_abort && (issue.fuse == FUSE_NONE)
      && !(issue_counted && head_blocked);
  assign issue_load = head_go && out_free && !quiesce && !wait_issue
      && (!issue.wdata || (wq_free != '0));

  assign park_write = issue_valid && !issue_abort && (issue.fuse == FUSE_NONE) && issue_counted
      && head_blocked && wait_free_one;
  assign park_first = issue_valid && !issue_abort && (issue.fuse == FUSE_FIRST)
      && !partner_failed && partner_ready && wait_free_two;
  assign park_second = issue_valid && (issue.fuse == FUSE_SECOND) && !pair_broken && wait_free_one;
  assign park = park_write || park_first || park_second;
  assign head_take = park_first && !head_blocked && lock_entry_free && lock_drained && !wait_take;

  always_comb begin
    park_kind = WAIT_LOCK;
    if (park_write) begin
      park_kind = WAIT_WRITE;
    end else if (park_second) begin
      park_kind = WAIT_PAIR;
    end else if (head_take) begin
      park_kind = WAIT_DRAIN;
    end
  end

  assign issue_fail  = grant_issue;
  assign issue_leave = issue_load || park || issue_fail;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_valid <= 1'b0;
      issue_cand <= '0;
      partner_failed <= 1'b0;
      pair_broken <= 1'b0;
    end else begin
      if (s3_move && !s3_fail) begin
        issue_valid <= 1'b1;
      end else if (issue_leave) begin
        issue_valid <= 1'b0;
      end
      issue_cand <= (s3_move && !s3_fail) ? cand_update(
          s3_cand, s3.sqid, slot_mark, slot_finish, slot_sqid
      ) : cand_update(
          issue_cand, issue.sqid, slot_mark, slot_finish, slot_sqid
      );

      if (s3_move && !s3_fail && s3.fuse == FUSE_FIRST) begin
        partner_failed <= 1'b0;
      end else if (s3_move && s3_fail && s3.fuse == FUSE_SECOND) begin
        partner_failed <= 1'b1;
      end

      if (issue_fail && issue.fuse == FUSE_FIRST) begin
        pair_broken <= 1'b1;
      end else if (park_first) begin
        pair_broken <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      cfg_valid <= 1'b0;
    end else begin
      cfg_valid <= s3_move && !s3_fail && (s3.opc == FTL_READ);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_move && !s3_fail) begin
      issue <= s3;
      issue.elba <= s3_elba;
      cfg_ctx <= s3.ctx;
      cfg_lba4k <= s3.lba4k;
      cfg_nlb <= s3.nlb;
      cfg_pi_en <= s3.pi_en;
      cfg_picfg <= s3.picfg;
    end
  end

  // COMPARE RESULT FOR THE PAIR'S WRITE
  // Followed from the Compare's park until its Write parks right behind it.
  logic [CTX_W-1:0] compare_ctx;
  logic compare_seen;
  logic compare_ok;
  logic compare_done_now;

  assign compare_done_now = cpl_done_valid && (cpl_done_ctx == compare_ctx);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      compare_seen <= 1'b0;
      compare_ok   <= 1'b0;
    end else if (park_first) begin
      compare_seen <= 1'b0;
    end else if (compare_done_now && !compare_seen) begin
      compare_seen <= 1'b1;
      compare_ok   <= (cpl_done_status == STATUS_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (park_first) begin
      compare_ctx <= issue.ctx;
    end
  end

  // LOCK TABLE AND WRITE EPOCHS
  logic out_load;
  logic [CTX_W-1:0] out_load_ctx;
  logic out_load_counted;
  logic [LOCK_BUCKETS-1:0] lock_mask;  // buckets of the issue-stage command
  logic [LOCK_BUCKETS-1:0] out_load_mask;
  logic [LOCK_ENTRIES-1:0] lock_hits;
  logic lock_overlap_unused;
  logic lock_take;
  logic [LOCK_ENTRIES-1:0] lock_take_onehot;
  logic [LOCK_BUCKETS-1:0] lock_ready;
  logic [LOCK_ENTRIES-1:0] lock_releases;
  logic [NSID_W-1:0] wait_take_nsid;
  logic [LBA_W-1:0] wait_take_slba;
  logic [LBA_W-1:0] wait_take_elba;
  logic [LOCK_BUCKETS-1:0] wait_take_mask;
  logic [CTX_W-1:0] wait_take_write_ctx;

  assign lock_take = wait_take || head_take;

  unv_cmd_lock #(
      .NUM_CTX(NUM_CTX)
  ) u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .query_load    (s3_move && !s3_fail),
      .query_nsid    (s3.nsid),
      .query_slba    (s3.slba),
      .query_elba    (s3_elba),
      .query_nlb     (s3.nlb),
      .hits          (lock_hits),
      .overlap       (lock_overlap_unused),
      .query_mask    (lock_mask),
      .entry_free    (lock_entry_free),
      .take          (lock_take),
      .take_nsid     (wait_take ? wait_take_nsid : issue.nsid),
      .take_slba     (wait_take ? wait_take_slba : issue.slba),
      .take_elba     (wait_take ? wait_take_elba : issue.elba),
      .take_mask     (wait_take ? wait_take_mask : lock_mask),
      .take_write_ctx(wait_take ? wait_take_write_ctx : s3.ctx),
      .take_onehot   (lock_take_onehot),
      .ready         (lock_ready),
      .drained       (lock_drained),
      .releases      (lock_releases),
      .issue_valid   (out_load),
      .issue_ctx     (out_load_ctx),
      .issue_counted (out_load_counted),
      .issue_mask    (out_load_mask),
      .done_valid    (ftl_done_valid),
      .done_ctx      (ftl_done_ctx),
      .release_valid (cpl_done_valid),
      .release_ctx   (cpl_done_ctx)
  );

  // WAIT LIST
  unv_cmd_dec_t wait_rec;
  logic [LOCK_BUCKETS-1:0] wait_mask;
  logic wait_fail_req;
  logic grant_wait;
  logic [CTX_W-1:0] wait_fail_ctx;
  unv_status_t wait_fail_status;
  unv_cand_t wait_match;
  unv_cand_t head_match;

  unv_cmd_wait u_wait (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .query_load       (s3_move && !s3_fail),
      .query_nsid       (s3.nsid),
      .query_slba       (s3.slba),
      .query_elba       (s3_elba),
      .query_lock_hits  (lock_hits),
      .head_blocked     (head_blocked),
      .park             (park),
      .park_kind        (park_kind),
      .park_rec         (issue),
      .park_mask        (lock_mask),
      .park_cand        (issue_cand),
      .park_partner_ctx (s3.ctx),
      .park_cmp_ctx     (compare_ctx),
      .park_result_valid(compare_seen || compare_done_now),
      .park_result_ok   (compare_seen ? compare_ok : (cpl_done_status == STATUS_OK)),
      .free_one         (wait_free_one),
      .free_two         (wait_free_two),
      .lock_entry_free  (lock_entry_free),
      .lock_ready       (lock_ready),
      .lock_take_onehot (lock_take_onehot),
      .lock_releases    (lock_releases),
      .take_valid       (wait_take),
      .take_nsid        (wait_take_nsid),
      .take_slba        (wait_take_slba),
      .take_elba        (wait_take_elba),
      .take_mask        (wait_take_mask),
      .take_write_ctx   (wait_take_write_ctx),
      .issue_allow      (out_free && !quiesce),
      .wq_room          (wq_free != '0),
      .issue_valid      (wait_issue),
      .issue_rec        (wait_rec),
      .issue_mask       (wait_mask),
      .fail_req         (wait_fail_req),
      .fail_grant       (grant_wait),
      .fail_ctx         (wait_fail_ctx),
      .fail_status      (wait_fail_status),
      .cpl_done_valid   (cpl_done_valid),
      .cpl_done_ctx     (cpl_done_ctx),
      .cpl_done_status  (cpl_done_status),
      .slot_armed       (slot_armed),
      .slot_sqid        (slot_sqid),
      .slot_cid         (slot_cid),
      .slot_mark        (slot_mark),
      .slot_finish      (slot_finish),
      .match            (wait_match),
      .match_hold       (match_hold),
      .cand_live        (wait_cand),
      .busy             (wait_busy)
  );

  // COMPLETIONS WITHOUT THE FTL
  // Abort answers first, then the wait list, the issue stage and decode failures.
  logic fail_free;
  logic want_issue;
  unv_status_t issue_fail_status;

  always_comb begin
    issue_fail_status = mk_status(SCT_GENERIC, SC_FUSED_FAILED);
    if (issue_abort) begin
      issue_fail_status = mk_status(SCT_GENERIC, SC_ABORT_REQUESTED);
    end
  end

  assign fail_free = !fail_valid || fail_ready;
  assign want_issue = issue_valid && (issue_abort || (issue.fuse == FUSE_SECOND && pair_broken)
      || (issue.fuse == FUSE_FIRST && partner_failed));
  assign abort_cpl_ready = fail_free;
  assign grant_wait = fail_free && !abort_cpl_valid && wait_fail_req;
  assign grant_issue = fail_free && !abort_cpl_valid && !wait_fail_req && want_issue;
  assign grant_s3 = fail_free && !abort_cpl_valid && !wait_fail_req && !want_issue && s3_valid
      && s3_fail;

  assign head_match = (issue_fail && issue_abort) ? cid_match : '0;
  assign issue_match = head_match | wait_match;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fail_valid <= 1'b0;
    end else if ((abort_cpl_valid && fail_free) || grant_wait || grant_issue || grant_s3) begin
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
    end else if (grant_wait) begin
      fail_ctx <= wait_fail_ctx;
      fail_status <= wait_fail_status;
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
      && !quiesce && !issue_valid && out_free && pref_valid && intake_idle && !wait_busy;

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
  // A parked command whose condition has cleared goes ahead of the head of the issue stage.
  unv_cmd_dec_t out_rec;

  assign out_rec = wait_issue ? wait_rec : issue;
  assign out_load = issue_load || wait_issue || flush_take;
  assign out_load_ctx = flush_take ? pref_head : out_rec.ctx;
  assign out_load_mask = wait_issue ? wait_mask : lock_mask;
  assign out_load_counted = !flush_take
      && ((out_rec.opc == FTL_WRITE) || (out_rec.opc == FTL_WZEROES));

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (out_move) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load || wait_issue) begin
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


  assign busy = issue_valid || fail_valid || (out_valid && !out_flush) || wait_busy;

endmodule
