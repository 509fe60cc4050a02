// SQE fetch with in-order delivery per submission queue.
module unv_fetch
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_CTX = 1024,  // contexts are counted by the arbiter
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_TAGS = FTAG_NUM,
    parameter int unsigned LAND_SQES = 128
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic               [MPS_W-1:0] ep_max_read_req,
          unv_ctrl_if.fetch               ctrl,
          unv_fwcfg_if.unit               fwcfg,
          unv_qstate_if.fetch             qstate,
          unv_grant_if.fetch              grant,
          unv_qbase_if.client             sq_base,
          unv_rd_if.client                rd,
          unv_sqe_if.fetch                sqe,
          unv_event_if.src                evt
);

  // SIZES AND RESERVES
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned TagW = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam int unsigned MaxBurst = 64;  // SQEs in 4 KiB
  localparam int unsigned CountW = 7;  // 0 to MaxBurst
  localparam int unsigned BaseDepth = 4;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CreditLag = 3;  // cycles until cq_credit shows a grant

  typedef logic [QSZ_W-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic            empty;  // burst came out empty, only its base answer is dropped
    logic [TagW-1:0] tag;
    ptr_t            fhead;
    count_t          count;
  } issue_t;

  typedef struct packed {
    logic [HADDR_W-1:12] page;
    logic [HADDR_W-1:22] upper_inc;  // page bits above the fetch head's reach, plus one
  } base_t;

  // CLEAR
  logic clear;
  logic soft_reset;
  logic closing;  // the clear starts or goes on next cycle

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (clear),
      .clear_start     (),
      .clear_func      ()
  );

  assign soft_reset = clear;
  assign closing = ctrl.clear_next;

  function automatic count_t cap(input logic [QSZ_W:0] value);
    return (value > (QSZ_W + 1)'(MaxBurst)) ? count_t'(MaxBurst) : count_t'(value);
  endfunction

  function automatic count_t min2(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  // SQ POINTERS
  ptr_t [NQ-1:0] fhead;
  ptr_t [NQ-1:0] head;
  logic [NQ-1:0] stopped;  // a fetch of the SQ failed
  logic [NQ-1:0] sq_valid_q;

  assign qstate.sq_fhead = fhead;
  assign qstate.sq_head  = head;

  logic   [               TagW-1:0] alloc_tag;

  // STAGE 1: GRANT AND BASE REQUEST
  logic                             grant_accept;
  logic                             p1_valid;
  logic   [                 QW-1:0] p1_qid;
  count_t                           p1_granted;
  logic                             p1_base_sent;
  logic                             p1_advance;
  logic                             base_fire;
  logic   [$clog2(BaseDepth+1)-1:0] base_owed;
  logic                             base_pop;
  logic                             p2_valid;
  logic                             p2_advance;

  assign grant_accept = grant.valid && grant.ready;
  assign base_fire = sq_base.req_valid && sq_base.req_ready;
  assign p1_advance = p1_valid && (p1_base_sent || base_fire) && (!p2_valid || p2_advance);
  assign sq_base.req_qid = QID_W'(p1_qid);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      p1_valid <= 1'b0;
      p1_base_sent <= 1'b0;
      sq_base.req_valid <= 1'b0;
      grant.ready <= 1'b0;
    end else begin
      logic owed_room;
      logic sent_next;
      logic p1_next;
      owed_room = (int'(base_owed) + (base_fire ? 1 : 0)) < BaseDepth;
      sent_next = p1_base_sent || base_fire;
      p1_next   = grant_accept || (p1_valid && !p1_advance);
      if (grant_accept) begin
        p1_valid <= 1'b1;
        p1_base_sent <= 1'b0;
        sq_base.req_valid <= owed_room && !closing;
      end else if (p1_advance) begin
        p1_valid <= 1'b0;
        p1_base_sent <= 1'b0;
        sq_base.req_valid <= 1'b0;
      end else begin
        p1_base_sent <= sent_next;
        sq_base.req_valid <= p1_valid && !sent_next && owed_room && !closing;
      end
      grant.ready <= ctrl.run && !ctrl.quiesce && !ctrl.shutdown && !closing && !p1_next;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_accept) begin
      p1_qid     <= (int'(grant.qid) < NQ) ? QW'(grant.qid) : '0;
      p1_granted <= grant.count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      base_owed <= '0;
    end else begin
      base_owed <= base_owed + $bits(base_owed)'(base_fire) - $bits(base_owed)'(base_pop);
    end
  end

  // STAGE 2: QUEUE STATE
  logic   [       QW-1:0]         p2_qid;
  count_t                         p2_granted;
  ptr_t                           p2_tail;
  ptr_t                           p2_fhead;
  ptr_t                           p2_size;
  logic   [       QW-1:0]         p2_cqid;
  logic   [       NQ-1:0]         p2_cq_select;  // one-hot p2_cqid, for the credit lookup
  logic                           p2_stopped;
  logic                           p2_hazard;
  logic                           p3_valid;
  logic                           p3_advance;
  logic                           commit;
  logic   [       QW-1:0]         p3_cqid;
  logic   [CreditLag-2:0]         commit_hist;
  logic   [CreditLag-2:0][QW-1:0] commit_cq_hist;

  // The CQ credit lags a grant by a few cycles, so a burst for a CQ granted just before
  // waits here instead of reading a credit that does not count it yet.
  always_comb begin
    p2_hazard = commit && (p3_cqid == p2_cqid);
    for (int i = 0; i < CreditLag - 1; i++) begin
      if (commit_hist[i] && (commit_cq_hist[i] == p2_cqid)) begin
        p2_hazard = 1'b1;
      end
    end
  end

  assign p2_advance = p2_valid && !p2_hazard && (!p3_valid || p3_advance);

  // Queue IDs are range-checked before every read of a per-queue array
  logic [QID_W-1:0] p1_cqid;

  assign p1_cqid = (int'(p1_qid) < NQ) ? qstate.sq_cqid[p1_qid] : QID_W'(NQ);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      p2_valid <= 1'b0;
    end else if (p1_advance) begin
      p2_valid <= 1'b1;
    end else if (p2_advance) begin
      p2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_advance) begin
      p2_qid     <= p1_qid;
      p2_granted <= p1_granted;
      p2_tail    <= (int'(p1_qid) < NQ) ? qstate.sq_tail[p1_qid] : '0;
      p2_fhead   <= (int'(p1_qid) < NQ) ? fhead[p1_qid] : '0;
      p2_size    <= (int'(p1_qid) < NQ) ? qstate.sq_size[p1_qid] : '0;
      p2_cqid    <= (int'(p1_cqid) < NQ) ? QW'(p1_cqid) : '0;
      p2_stopped <= (int'(p1_qid) < NQ) ? (stopped[p1_qid] || !qstate.sq_valid[p1_qid]) : 1'b1;
      for (int c = 0; c < NQ; c++) begin
        p2_cq_select[c] <= (int'(p1_cqid) == c);
      end
    end
  end

  // STAGE 3: BURST LIMITS
  logic   [QW-1:0] p3_qid;
  count_t          p3_granted;
  ptr_t            p3_fhead;
  ptr_t            p3_size;
  count_t          p3_avail;
  logic            p3_wrapped;  // the tail is behind the fetch head
  count_t          p3_wrap;
  logic            p3_wrap_exact;  // p3_wrap is not capped
  count_t          p3_limit;  // page, grant and CQ credit
  logic            p3_limit_any;
  logic            p3_avail_any;
  logic            p3_wrap_any;
  count_t          burst_max;

  count_t          burst_arb;
  count_t          burst_mrrs;

  // One grant is one read request: 128 << n bytes hold 2 << n SQEs
  assign burst_arb = (fwcfg.arb_burst >= 3'd6) ? count_t'(MaxBurst)
                                               : count_t'(1 << fwcfg.arb_burst);
  assign burst_mrrs = (ep_max_read_req >= 3'd5) ? count_t'(MaxBurst)
                                                : count_t'(2 << ep_max_read_req);
  assign burst_max = (burst_arb < burst_mrrs) ? burst_arb : burst_mrrs;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      p3_valid <= 1'b0;
    end else if (p2_advance) begin
      p3_valid <= 1'b1;
    end else if (p3_advance) begin
      p3_valid <= 1'b0;
    end
  end

  // The CQ credit is read through the registered one-hot select, an AND-OR tree with no
  // decode in front of it
  ptr_t p2_credit;

  always_comb begin
    p2_credit = '0;
    for (int c = 0; c < NQ; c++) begin
      p2_credit = p2_credit | (qstate.cq_credit[c] & {QSZ_W{p2_cq_select[c]}});
    end
  end

  // A tail never passes the queue's end, so the tail is the nearer bound before a wrap and
  // the queue's end after one. The commit stage picks one of the two, and the other limits
  // are folded here, so that it takes the minimum of four.
  always_ff @(posedge clk) begin
    if (p2_advance) begin
      logic [QSZ_W:0] ahead;
      logic [QSZ_W:0] to_end;
      count_t page;
      ahead  = {1'b0, p2_tail} - {1'b0, p2_fhead};
      to_end = {1'b0, p2_size} + 1'b1 - {1'b0, p2_fhead};
      page   = count_t'(MaxBurst) - count_t'(p2_fhead[5:0]);
      p3_qid        <= p2_qid;
      p3_granted    <= p2_granted;
      p3_fhead      <= p2_fhead;
      p3_size       <= p2_size;
      p3_cqid       <= p2_cqid;
      p3_avail      <= p2_stopped ? '0 : cap(ahead);
      p3_avail_any  <= !p2_stopped && (ahead != '0);
      p3_wrapped    <= !p2_stopped && ahead[QSZ_W];
      p3_wrap       <= cap(to_end);
      p3_wrap_any   <= (to_end != '0);
      p3_wrap_exact <= (to_end <= (QSZ_W + 1)'(MaxBurst));
      p3_limit      <= min2(min2(page, p2_granted), min2(burst_max, cap({1'b0, p2_credit})));
      p3_limit_any  <= (p2_granted != '0) && (p2_credit != '0);
    end
  end

  // STAGE 3: COMMIT
  // Tags, landing space and contexts were taken by the arbiter with the grant. The burst
  // takes what its SQ allows within the grant, and the rest goes back.
  count_t p3_count;
  logic   p3_any;
  logic   issue_room;

  assign p3_count = min2(p3_wrapped ? p3_wrap : p3_avail, p3_limit);
  assign p3_any = (p3_wrapped ? p3_wrap_any : p3_avail_any) && p3_limit_any;

  assign p3_advance = p3_valid && issue_room;
  assign commit = p3_advance && p3_any;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      commit_hist <= '0;
      commit_cq_hist <= '0;
    end else begin
      commit_hist <= $bits(commit_hist)'({commit_hist, commit});
      commit_cq_hist <= $bits(commit_cq_hist)'({commit_cq_hist, p3_cqid});
    end
  end

  // GRANT FEEDBACK
  // The new fetch head is written a cycle after the commit, so done follows a cycle later too
  logic          done_wait;
  logic [QW-1:0] done_wait_qid;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      done_wait          <= 1'b0;
      done_wait_qid      <= '0;
      grant.done_valid   <= 1'b0;
      grant.done_qid     <= '0;
      qstate.grant_valid <= 1'b0;
      qstate.grant_sqid  <= '0;
      qstate.grant_cqid  <= '0;
      qstate.grant_count <= '0;
    end else begin
      done_wait          <= p3_advance;
      done_wait_qid      <= p3_qid;
      grant.done_valid   <= done_wait && !closing;
      grant.done_qid     <= QID_W'(done_wait_qid);
      qstate.grant_valid <= commit && !closing;
      qstate.grant_sqid  <= QID_W'(p3_qid);
      qstate.grant_cqid  <= QID_W'(p3_cqid);
      qstate.grant_count <= QSZ_W'(p3_count);
    end
  end

  // ISSUE AND BASE FIFOS
  issue_t                            issue_in;
  issue_t                            issue_head;
  logic   [$clog2(IssueDepth+1)-1:0] issue_count;
  logic                              issue_empty;
  base_t                             base_in;
  base_t                             base_head;
  logic                              base_empty;
  logic                              issue_pop;

  assign issue_room = int'(issue_count) < IssueDepth;
  assign base_pop   = issue_pop;

  always_comb begin
    issue_in.empty = !commit;
    issue_in.tag = alloc_tag;
    issue_in.fhead = p3_fhead;
    issue_in.count = p3_count;
    base_in.page = sq_base.rsp_base[HADDR_W-1:12];
    base_in.upper_inc = sq_base.rsp_base[HADDR_W-1:22] + 1'b1;
  end

  unv_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(IssueDepth)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (soft_reset),
      .push       (p3_advance),
      .push_data  (issue_in),
      .pop        (issue_pop),
      .head       (issue_head),
      .empty      (issue_empty),
      .full       (),
      .count      (issue_count),
      .entries    (),
      .entry_valid()
  );

  // Base answers come in request order, at most BaseDepth owed, so the FIFO never overflows
  unv_fifo #(
      .WIDTH($bits(base_t)),
      .DEPTH(BaseDepth)
  ) u_base (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (soft_reset),
      .push       (sq_base.rsp_valid),
      .push_data  (base_in),
      .pop        (base_pop),
      .head       (base_head),
      .empty      (base_empty),
      .full       (),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  // READ REQUEST
  // SQ bases are 4 KiB aligned, so the page number takes the fetch head's high bits and
  // the low bits of the address are the slot within the page.
  logic rd_accept;

  assign rd_accept = rd.req_valid && rd.req_ready;
  assign issue_pop = !issue_empty && !base_empty
      && (issue_head.empty || ((!rd.req_valid || rd_accept) && !ctrl.quiesce));

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      rd.req_valid <= 1'b0;
    end else if (closing) begin
      rd.req_valid <= 1'b0;
    end else if (issue_pop && !issue_head.empty) begin
      rd.req_valid <= 1'b1;
    end else if (rd_accept) begin
      rd.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pop && !issue_head.empty) begin
      logic [10:0] page_low;
      page_low = {1'b0, base_head.page[21:12]} + {1'b0, issue_head.fhead[15:6]};
      rd.req_addr <= {
        page_low[10] ? base_head.upper_inc : base_head.page[HADDR_W-1:22],
        page_low[9:0],
        issue_head.fhead[5:0],
        6'h0
      };
      rd.req_len <= XLEN_W'({issue_head.count, 6'h0});
      rd.req_tag <= FTAG_W'(issue_head.tag);
    end
  end

  // LANDING BUFFER AND DELIVERY
  logic               drop;
  logic               drop_err;
  logic   [   QW-1:0] drop_qid;
  logic   [QSZ_W-1:0] drop_fhead;
  count_t             drop_count;
  logic               evt_busy;
  logic               out_pop;
  logic   [   QW-1:0] out_qid;
  logic               release_q;
  count_t             release_count_q;
  logic               land_busy;

  unv_fetch_land #(
      .NQ       (NQ),
      .NUM_TAGS (NUM_TAGS),
      .LAND_SQES(LAND_SQES),
      .OUT_DEPTH(OutDepth)
  ) u_deliver (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (soft_reset),
      .clear_next   (closing),
      .commit       (commit),
      .commit_qid   (p3_qid),
      .commit_fhead (p3_fhead),
      .commit_count (p3_count),
      .alloc_tag    (alloc_tag),
      .release_tag  (release_q),
      .release_count(release_count_q),
      .rsp_valid    (rd.rsp_valid),
      .rsp_tag      (rd.rsp_tag[TagW-1:0]),
      .rsp_data     (rd.rsp_data),
      .rsp_last     (rd.rsp_last),
      .rsp_err      (rd.rsp_err),
      .stopped      (stopped),
      .evt_busy     (evt_busy),
      .drop         (drop),
      .drop_err     (drop_err),
      .drop_qid     (drop_qid),
      .drop_fhead   (drop_fhead),
      .drop_count   (drop_count),
      .sqe_valid    (sqe.valid),
      .sqe_ready    (sqe.ready),
      .sqe_qid      (out_qid),
      .sqe_entry    (sqe.entry),
      .busy         (land_busy)
  );

  assign out_pop  = sqe.valid && sqe.ready;
  assign sqe.sqid = QID_W'(out_qid);

  // SQES STILL TO COME
  // Each term holds from a cycle that the one before it still covers, from the open grant
  // port through the pipeline and the tag table to the output FIFO, so the flag has no gap
  // between a grant and the delivery of its last SQE.
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      sqe.pending <= 1'b0;
    end else begin
      sqe.pending <= grant.ready || p1_valid || p2_valid || p3_valid || land_busy;
    end
  end

  // CREDITS BACK TO THE ARBITER
  // A grant's unused SQEs and its tag, when the burst came out empty, go back at the commit.
  // A released burst returns its tag and landing space, a dropped one its contexts too.
  count_t grant_left;

  assign grant_left = p3_granted - (commit ? p3_count : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || closing) begin
      grant.free_tags <= '0;
      grant.free_land <= '0;
      grant.free_ctx  <= '0;
    end else begin
      grant.free_tags <= 2'(release_q) + 2'(p3_advance && !commit);
      grant.free_land <= (release_q ? 8'(release_count_q) : 8'd0)
          + (p3_advance ? 8'(grant_left) : 8'd0);
      grant.free_ctx <= (p3_advance ? 8'(grant_left) : 8'd0) + (drop ? 8'(drop_count) : 8'd0)
          + 8'(sqe.ctx_free);
    end
  end

  // SQ POINTER UPDATES
  // The fetch head is written from registers a cycle after the commit, which keeps the burst
  // size off the write enables of every SQ. The SQ stays masked in the arbiter until then.
  logic            head_write;
  logic   [QW-1:0] head_write_qid;
  ptr_t            head_write_base;
  count_t          head_write_count;
  count_t          head_write_wrap;
  logic            head_write_exact;
  ptr_t            out_head_slot;
  ptr_t            out_size;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      head_write <= 1'b0;
    end else begin
      head_write <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      head_write_qid   <= p3_qid;
      head_write_base  <= p3_fhead;
      head_write_count <= p3_count;
      head_write_wrap  <= p3_wrap;
      head_write_exact <= p3_wrap_exact;
    end
  end

  assign out_head_slot = (int'(out_qid) < NQ) ? head[out_qid] : '0;
  assign out_size = (int'(out_qid) < NQ) ? qstate.sq_size[out_qid] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      fhead <= '0;
      head <= '0;
      stopped <= '0;
      sq_valid_q <= '0;
    end else begin
      sq_valid_q <= qstate.sq_valid;
      // A burst never passes the queue's end, so it wraps exactly when it reaches it
      if (head_write) begin
        fhead[head_write_qid] <= (head_write_exact && (head_write_count == head_write_wrap)) ? '0
            : head_write_base + ptr_t'(head_write_count);
      end
      if (out_pop && (int'(out_qid) < NQ)) begin
        head[out_qid] <= (out_head_slot == out_size) ? '0 : out_head_slot + 1'b1;
      end
      if (drop && drop_err) begin
        stopped[drop_qid] <= 1'b1;
      end
      for (int s = 0; s < NQ; s++) begin
        if (qstate.sq_valid[s] && !sq_valid_q[s]) begin
          fhead[s] <= '0;
          head[s] <= '0;
          stopped[s] <= 1'b0;
        end
      end
    end
  end

  // FETCH ERRORS
  assign evt_busy = evt.valid && !evt.ready;
  assign evt.data_hi = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      evt.valid <= 1'b0;
      evt.kind <= EVT_NONE;
      evt.qid <= '0;
      evt.data <= '0;
      ctrl.fetch_cfs <= 1'b0;
    end else if (closing) begin
      evt.valid <= 1'b0;
    end else begin
      if (drop && drop_err) begin
        evt.valid <= 1'b1;
        evt.kind <= EVT_FETCH_ERR;
        evt.qid <= QID_W'(drop_qid);
        evt.data <= {9'h0, drop_count, drop_fhead};
        ctrl.fetch_cfs <= 1'b1;
      end else if (evt.ready) begin
        evt.valid <= 1'b0;
      end
    end
  end

  // LARGEST BURST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant.burst <= 7'd1;
    end else begin
      grant.burst <= burst_max;
    end
  end

endmodule
