// Wait list beside the issue stage, for commands that must wait before FTL issue.
module unv_cmd_wait
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Command entering the issue stage
    input  logic                    query_load,
    input  logic [      NSID_W-1:0] query_nsid,
    input  logic [       LBA_W-1:0] query_slba,
    input  logic [       LBA_W-1:0] query_elba,
    input  logic [LOCK_ENTRIES-1:0] query_lock_hits,  // held entries it overlaps, from the lock
    output logic                    head_blocked,     // it overlaps a held entry or a parked one

    // Command parked from the head of the issue stage
    input logic park,
    input unv_wait_e park_kind,
    input unv_cmd_dec_t park_rec,
    input logic [LOCK_BUCKETS-1:0] park_mask,
    input unv_cand_t park_cand,
    input logic [CTX_W-1:0] park_partner_ctx,  // Compare: its Write
    input logic [CTX_W-1:0] park_cmp_ctx,  // pair's Write: its Compare
    input logic park_result_valid,  // that Compare's completion was seen
    input logic park_result_ok,
    output logic free_one,
    output logic free_two,

    // Lock entries taken from the list
    input  logic                    lock_entry_free,
    input  logic [LOCK_BUCKETS-1:0] lock_ready,
    input  logic [LOCK_ENTRIES-1:0] lock_take_onehot,
    input  logic [LOCK_ENTRIES-1:0] lock_releases,
    output logic                    take_valid,
    output logic [      NSID_W-1:0] take_nsid,
    output logic [       LBA_W-1:0] take_slba,
    output logic [       LBA_W-1:0] take_elba,
    output logic [LOCK_BUCKETS-1:0] take_mask,
    output logic [       CTX_W-1:0] take_write_ctx,

    // FTL issue from the list
    input  logic                            issue_allow,  // FTL command register free, no quiesce
    input  logic                            wq_room,
    output logic                            issue_valid,
    output unv_cmd_dec_t                    issue_rec,
    output logic         [LOCK_BUCKETS-1:0] issue_mask,

    // Completions without the FTL
    output logic                    fail_req,
    input  logic                    fail_grant,
    output logic        [CTX_W-1:0] fail_ctx,
    output unv_status_t             fail_status,

    // Completion requests released, for the pair's Write
    input logic                    cpl_done_valid,
    input logic        [CTX_W-1:0] cpl_done_ctx,
    input unv_status_t             cpl_done_status,

    // Abort slots
    input  logic      [ABORT_SLOTS-1:0]            slot_armed,
    input  logic      [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,
    input  logic      [ABORT_SLOTS-1:0][     15:0] slot_cid,
    input  unv_cand_t                              slot_mark,
    input  unv_cand_t                              slot_finish,
    output unv_cand_t                              match,        // matched and aborted here
    output unv_cand_t                              match_hold,   // a match waits for its answer
    output unv_cand_t                              cand_live,

    output logic busy
);

  localparam int unsigned IndexW = $clog2(WAIT_ENTRIES);

  // Partial compares of one entry against the entering command
  typedef struct packed {
    logic nsid_eq;
    logic query_hi_lt;
    logic query_hi_eq;
    logic query_lo_lt;
    logic entry_hi_lt;
    logic entry_hi_eq;
    logic entry_lo_lt;
  } partial_t;

  logic [WAIT_ENTRIES-1:0] valid;
  unv_wait_e [WAIT_ENTRIES-1:0] kind;
  unv_cmd_dec_t [WAIT_ENTRIES-1:0] rec;
  logic [WAIT_ENTRIES-1:0][LOCK_BUCKETS-1:0] mask;
  logic [WAIT_ENTRIES-1:0][LOCK_BUCKETS-1:0] pending;  // buckets whose old epoch is not empty
  logic [WAIT_ENTRIES-1:0][WAIT_ENTRIES-1:0] hits_entry;  // older entries it overlaps
  logic [WAIT_ENTRIES-1:0][LOCK_ENTRIES-1:0] hits_lock;  // held entries it overlaps
  logic [WAIT_ENTRIES-1:0][CTX_W-1:0] partner_ctx;
  logic [WAIT_ENTRIES-1:0] result_valid;
  logic [WAIT_ENTRIES-1:0] result_ok;
  unv_cand_t [WAIT_ENTRIES-1:0] cand;
  unv_cand_t [WAIT_ENTRIES-1:0] cid_eq;

  // FREE ENTRIES
  logic [IndexW-1:0] park_index;
  localparam int unsigned UsedW = $clog2(WAIT_ENTRIES + 1);

  logic [UsedW-1:0] used;

  always_comb begin
    park_index = '0;
    used = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        park_index = IndexW'(i);
      end
      used += UsedW'(valid[i]);
    end
  end

  assign free_one = (used < UsedW'(WAIT_ENTRIES));
  assign free_two = (used < UsedW'(WAIT_ENTRIES - 1));
  assign busy = |valid;

  // HEAD OVERLAP, TWO STAGES
  partial_t [WAIT_ENTRIES-1:0] partial;
  logic [WAIT_ENTRIES-1:0] head_hits_entry;
  logic [LOCK_ENTRIES-1:0] head_xfer;  // entries taken from the list after the head's load
  logic [LOCK_ENTRIES-1:0] head_hits_lock;

  always_ff @(posedge clk) begin
    if (query_load) begin
      for (int i = 0; i < WAIT_ENTRIES; i++) begin
        partial[i].nsid_eq <= (query_nsid == rec[i].nsid);
        partial[i].query_hi_lt <= (query_elba[63:32] < rec[i].slba[63:32]);
        partial[i].query_hi_eq <= (query_elba[63:32] == rec[i].slba[63:32]);
        partial[i].query_lo_lt <= (query_elba[31:0] < rec[i].slba[31:0]);
        partial[i].entry_hi_lt <= (rec[i].elba[63:32] < query_slba[63:32]);
        partial[i].entry_hi_eq <= (rec[i].elba[63:32] == query_slba[63:32]);
        partial[i].entry_lo_lt <= (rec[i].elba[31:0] < query_slba[31:0]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      head_hits_entry[i] = valid[i] && partial[i].nsid_eq
          && !(partial[i].query_hi_lt || (partial[i].query_hi_eq && partial[i].query_lo_lt))
          && !(partial[i].entry_hi_lt || (partial[i].entry_hi_eq && partial[i].entry_lo_lt));
    end
  end

  assign head_hits_lock = query_lock_hits | head_xfer;
  assign head_blocked   = (|head_hits_entry) || (|head_hits_lock);

  // ABORT MATCHES
  logic [WAIT_ENTRIES-1:0] matched;

  always_comb begin
    match_hold = '0;
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      matched[i] = valid[i] && (kind[i] != WAIT_PAIR) && (|(cand[i] & slot_armed & cid_eq[i]));
      match_hold |= (valid[i] && kind[i] != WAIT_PAIR) ? (cand[i] & slot_armed & cid_eq[i]) : '0;
    end
  end

  // LOCK TAKE
  // A Compare takes its entry once nothing older overlaps it. Never in the cycle the issue
  // stage loads a command, whose compare against the new entry would be stale.
  logic [WAIT_ENTRIES-1:0] take_want;
  logic [WAIT_ENTRIES-1:0] take_sel;
  logic [IndexW-1:0] take_index;

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      take_want[i] = valid[i] && (kind[i] == WAIT_LOCK) && !matched[i] && (hits_entry[i] == '0)
          && (hits_lock[i] == '0) && (&(lock_ready | ~mask[i]));
    end
    take_index = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (take_want[i]) begin
        take_index = IndexW'(i);
      end
    end
  end

  assign take_valid = (|take_want) && lock_entry_free && !query_load;

  always_comb begin
    take_sel = '0;
    take_sel[take_index] = take_valid;
  end

  assign take_nsid = rec[take_index].nsid;
  assign take_slba = rec[take_index].slba;
  assign take_elba = rec[take_index].elba;
  assign take_mask = mask[take_index];
  assign take_write_ctx = partner_ctx[take_index];

  // Whoever overlaps the Compare now also overlaps its lock entry, which outlives it here
  function automatic logic [LOCK_ENTRIES-1:0] xfer(input logic [WAIT_ENTRIES-1:0] hits);
    return (take_valid && hits[take_index]) ? lock_take_onehot : '0;
  endfunction

  // FTL ISSUE
  logic [WAIT_ENTRIES-1:0] issue_want;
  logic [IndexW-1:0] issue_index;
  logic [WAIT_ENTRIES-1:0] issue_sel;

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      unique case (kind[i])
        WAIT_WRITE: issue_want[i] = (hits_entry[i] == '0) && (hits_lock[i] == '0);
        WAIT_DRAIN: issue_want[i] = (pending[i] == '0);
        WAIT_PAIR: issue_want[i] = result_valid[i] && result_ok[i];
        default: issue_want[i] = 1'b0;
      endcase
      issue_want[i] = issue_want[i] && valid[i] && !matched[i] && (!rec[i].wdata || wq_room);
    end
    issue_index = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (issue_want[i]) begin
        issue_index = IndexW'(i);
      end
    end
  end

  assign issue_valid = (|issue_want) && issue_allow;
  assign issue_rec   = rec[issue_index];
  assign issue_mask  = mask[issue_index];

  always_comb begin
    issue_sel = '0;
    issue_sel[issue_index] = issue_valid;
  end

  // COMPLETIONS WITHOUT THE FTL
  logic [WAIT_ENTRIES-1:0] fail_want;
  logic [IndexW-1:0] fail_index;
  logic [WAIT_ENTRIES-1:0] fail_sel;

  always_comb begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      fail_want[i] = matched[i]
          || (valid[i] && kind[i] == WAIT_PAIR && result_valid[i] && !result_ok[i]);
    end
    fail_index = '0;
    for (int i = WAIT_ENTRIES - 1; i >= 0; i--) begin
      if (fail_want[i]) begin
        fail_index = IndexW'(i);
      end
    end
  end

  assign fail_req = |fail_want;
  assign fail_ctx = rec[fail_index].ctx;
  assign fail_status = matched[fail_index] ? mk_status(
      SCT_GENERIC, SC_ABORT_REQUESTED
  ) : mk_status(
      SCT_GENERIC, SC_FUSED_FAILED
  );
  // The match reaches the slot a cycle after the answer is taken, which keeps the slot state
  // off the answer's choice. The entry has left by then, and its slot has been held meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      match <= '0;
    end else begin
      match <= (fail_grant && matched[fail_index])
          ? (cand[fail_index] & slot_armed & cid_eq[fail_index]) : '0;
    end
  end

  always_comb begin
    fail_sel = '0;
    fail_sel[fail_index] = fail_grant;
  end

  // ENTRIES
  // Decode-only fields are not kept
  unv_cmd_dec_t park_kept;

  always_comb begin
    park_kept = park_rec;
    park_kept.status = STATUS_OK;
    park_kept.range_check = 1'b0;
    park_kept.nsze = '0;
    park_kept.lba4k = 1'b0;
  end

  logic [WAIT_ENTRIES-1:0] leave;
  logic [WAIT_ENTRIES-1:0] park_sel;

  assign leave = issue_sel | fail_sel;

  always_comb begin
    park_sel = '0;
    park_sel[park_index] = park;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      head_xfer <= '0;
      cand <= '0;
    end else begin
      valid <= (valid & ~leave) | park_sel;
      if (query_load) begin
        head_xfer <= '0;
      end else begin
        head_xfer <= (head_xfer | xfer(head_hits_entry)) & ~lock_releases;
      end
      for (int i = 0; i < WAIT_ENTRIES; i++) begin
        cand[i] <= park_sel[i] ?
            cand_update(park_cand, park_rec.sqid, slot_mark, slot_finish, slot_sqid) :
            cand_update(cand[i], rec[i].sqid, slot_mark, slot_finish, slot_sqid);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      if (park_sel[i]) begin
        kind[i] <= park_kind;
        rec[i] <= park_kept;
        mask[i] <= park_mask;
        pending[i] <= park_mask;
        hits_entry[i] <= (park_kind == WAIT_WRITE || park_kind == WAIT_LOCK)
            ? (head_hits_entry & ~leave) : '0;
        hits_lock[i] <= (park_kind == WAIT_WRITE || park_kind == WAIT_LOCK)
            ? ((head_hits_lock | xfer(
            head_hits_entry
        )) & ~lock_releases) : '0;
        partner_ctx[i] <= (park_kind == WAIT_PAIR) ? park_cmp_ctx : park_partner_ctx;
        result_valid[i] <= park_result_valid;
        result_ok[i] <= park_result_ok;
        for (int k = 0; k < ABORT_SLOTS; k++) begin
          cid_eq[i][k] <= (park_rec.cid == slot_cid[k]);
        end
      end else begin
        if (take_sel[i]) begin
          kind[i] <= WAIT_DRAIN;
          pending[i] <= mask[i];
        end else begin
          pending[i] <= pending[i] & ~lock_ready;
        end
        hits_entry[i] <= hits_entry[i] & ~leave;
        hits_lock[i]  <= (hits_lock[i] | xfer(hits_entry[i])) & ~lock_releases;
        if (kind[i] == WAIT_PAIR && !result_valid[i] && cpl_done_valid
            && cpl_done_ctx == partner_ctx[i]) begin
          result_valid[i] <= 1'b1;
          result_ok[i] <= (cpl_done_status == STATUS_OK);
        end
        for (int k = 0; k < ABORT_SLOTS; k++) begin
          cid_eq[i][k] <= (rec[i].cid == slot_cid[k]);
        end
      end
    end
  end

  always_comb begin
    cand_live = '0;
    for (int i = 0; i < WAIT_ENTRIES; i++) begin
      cand_live |= valid[i] ? cand[i] : '0;
    end
  end

endmodule
