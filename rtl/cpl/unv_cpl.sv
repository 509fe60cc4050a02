// CQE assembly, CQ slot allocation and per-CQ wait lists.
module unv_cpl
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024
) (
    input logic               clk,
    input logic               rst_n,
          unv_ctrl_if.unit    ctrl,
          unv_qstate_if.cpl   qstate,
          unv_qbase_if.client cq_base,
          unv_cplreq_if.cpl   cplreq,
          unv_hwr_if.client   cqe_wr,
          unv_irqev_if.cpl    irqev
);

  localparam int unsigned CtxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CqW = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned InDepth = 4;
  localparam int unsigned BaseDepth = 4;

  typedef logic [QSZ_W-1:0] ptr_t;

  typedef struct packed {
    logic [HADDR_W-1:12] page;
    logic [HADDR_W-1:20] upper_inc;  // page bits above the tail's reach, plus one
  } base_t;

  // Completion on its way to a slot
  typedef struct packed {
    unv_cplreq_t    req;
    logic [CqW-1:0] cq;
    logic           resumed;  // popped from the CQ wait list
  } entry_t;

  // CLEAR
  logic clear;
  logic clear_start_unused;
  logic clear_func_unused;
  logic soft_reset;

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (clear),
      .clear_start     (clear_start_unused),
      .clear_func      (clear_func_unused)
  );

  assign soft_reset = clear;

  function automatic logic [CqW-1:0] cq_index(input logic [QID_W-1:0] qid);
    return (int'(qid) < NQ) ? CqW'(qid) : '0;
  endfunction

  function automatic ptr_t ring_next(input ptr_t value, input ptr_t size);
    return (value == size) ? '0 : value + ptr_t'(1);
  endfunction

  // CQ STATE
  ptr_t [NQ-1:0] tail;
  logic [NQ-1:0] phase;
  logic [NQ-1:0] waiters;  // the CQ wait list is not empty
  logic [NQ-1:0] inflight;  // an entry popped from the list has not taken its slot yet
  logic [NQ-1:0][CtxW-1:0] list_head;
  logic [NQ-1:0][CtxW-1:0] list_tail;
  logic [NQ-1:0] cq_valid_q;

  // CQ state read by the CQ of each stage
  logic s2_waiting;
  logic s2_inflight;
  ptr_t s2_head;
  logic [CtxW-1:0] s2_list_head;
  ptr_t s1_tail_stored;
  logic s1_phase_stored;
  ptr_t s1_size;
  logic [CtxW-1:0] s1_list_tail_stored;
  logic [CtxW-1:0] pop_list_tail;
  logic cache_cq_valid;
  logic cache_cq_valid_q;

  // INPUT FIFO
  // A request that finds the FIFO empty and stage 1 free goes straight to stage 1.
  logic [$clog2(InDepth+1)-1:0] in_count;
  logic in_push;
  logic in_pop;
  logic in_direct;
  logic in_empty;
  logic in_full_unused;
  entry_t in_entry;
  entry_t in_head;

  always_comb begin
    in_entry.req = cplreq.req;
    in_entry.cq = (int'(cplreq.req.sqid) < NQ) ? cq_index(qstate.sq_cqid[cplreq.req.sqid]) : '0;
    in_entry.resumed = 1'b0;
  end

  assign in_push = cplreq.valid && cplreq.ready && !in_direct;

  unv_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(InDepth)
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (soft_reset),
      .push       (in_push),
      .push_data  (in_entry),
      .pop        (in_pop),
      .head       (in_head),
      .empty      (in_empty),
      .full       (in_full_unused),
      .count      (in_count),
      .entries    (),
      .entry_valid()
  );

  // The FIFO is empty by the last cycle of a clear, so the ready rises for the first cycle after
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cplreq.ready <= 1'b0;
    end else begin
      cplreq.ready <= !ctrl.clear_next &&
          ((int'(in_count) + (in_push ? 1 : 0) - (in_pop ? 1 : 0)) < InDepth);
    end
  end

  // WAIT LISTS
  // One CQ is popped at a time, and a popped entry waits in the resume register for stage 1.
  logic        [  NQ-1:0] full_q;
  logic                   pop_start;
  logic        [ CqW-1:0] pick_cq;
  logic                   pop_valid;  // pointer and record being read
  logic        [ CqW-1:0] pop_cq;
  logic        [CtxW-1:0] pop_ctx;
  logic        [CtxW-1:0] pop_next;
  logic                   resume_valid;
  entry_t                 resume_entry;
  unv_cplreq_t            resume_req;
  logic        [ CqW-1:0] resume_cq;
  logic        [CtxW-1:0] link_waddr;
  logic        [CtxW-1:0] link_wdata;
  logic        [CtxW-1:0] park_ctx;
  logic                   link_write;
  logic                   head_load;
  logic                   s1_load;
  logic                   s1_from_resume;

  logic                   s1_valid;
  entry_t                 s1;
  logic                   s2_valid;
  entry_t                 s2;
  ptr_t                   s2_tail;
  logic        [CtxW-1:0] s2_list_tail;  // tail of the CQ's wait list
  ptr_t                   s2_tail_next;
  logic                   s2_phase;
  logic                   s2_take;
  logic                   s2_park;
  logic                   s2_repark;
  logic                   s2_advance;

  // A parked entry goes to its list's tail, a re-parked one back to its head. A link is written
  // only for an entry that parks or re-parks, so the resumed flag alone tells the two apart.
  assign park_ctx   = s2.req.ctx[CtxW-1:0];
  assign link_write = s2_advance && (s2_park || s2_repark) && s2_waiting;
  assign link_waddr = s2.resumed ? park_ctx : s2_list_tail;
  assign link_wdata = s2.resumed ? s2_list_head : park_ctx;
  assign head_load  = s2_advance && ((s2_park && !s2_waiting) || s2_repark);

  unv_cpl_wait #(
      .NQ     (NQ),
      .NUM_CTX(NUM_CTX)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (soft_reset),
      .waiters     (waiters),
      .inflight    (inflight),
      .full        (full_q),
      .list_head   (list_head),
      .head_load   (head_load),
      .head_load_cq(s2.cq),
      .link_write  (link_write),
      .link_waddr  (link_waddr),
      .link_wdata  (link_wdata),
      .park_write  (s2_park && s2_advance),
      .park_ctx    (park_ctx),
      .park_req    (s2.req),
      .pop_start   (pop_start),
      .pick_cq     (pick_cq),
      .pop_valid   (pop_valid),
      .pop_cq      (pop_cq),
      .pop_ctx     (pop_ctx),
      .pop_next    (pop_next),
      .resume_valid(resume_valid),
      .resume_take (s1_load && s1_from_resume),
      .resume_req  (resume_req),
      .resume_cq   (resume_cq)
  );

  assign resume_entry = '{req: resume_req, cq: resume_cq, resumed: 1'b1};

  // BASE CACHE
  // The base of the CQ last read stays here, so a run of CQEs to one CQ, or a CQ that the gate
  // named at a read's FTL completion, needs no base read. A CQ created or deleted since
  // invalidates it.
  logic cache_valid;
  logic [CqW-1:0] cache_cq;
  base_t cache_base;

  // A hint is dropped when the cache has its CQ, and a newer one replaces an older one. The
  // cache is checked a cycle after the hint is taken, against the registered CQ, which keeps
  // the compare off the hint's path from the gate and the CQ table.
  logic prep_pending;
  logic prep_cached;
  logic [CqW-1:0] prep_cq;
  logic [CqW-1:0] pre_cq;
  logic prep_fire;
  logic req_prep;  // the request on the port is a hint

  assign pre_cq = (int'(cplreq.pre_sqid) < NQ) ? cq_index(qstate.sq_cqid[cplreq.pre_sqid]) : '0;

  logic prep_take;

  // A hint offered on the port is kept there until taken
  assign prep_take = cplreq.pre_valid && !(cq_base.req_valid && req_prep);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      prep_pending <= 1'b0;
    end else if (prep_take) begin
      prep_pending <= 1'b1;
    end else if (prep_fire || prep_cached) begin
      prep_pending <= 1'b0;
    end
  end

  assign prep_cached = cache_valid && (cache_cq == prep_cq);

  always_ff @(posedge clk) begin
    if (prep_take) begin
      prep_cq <= pre_cq;
    end
  end

  // STAGE 1: CQ STATE READ
  // The base address is requested here for every entry, taken or parked, whose CQ misses the
  // cache, and the answers are matched in order with the slot decisions. A hint uses the port
  // when stage 1 does not, and its answer only fills the cache.
  logic                             s1_base_sent;
  logic                             s1_known;
  base_t                            s1_base;
  logic                             s1_advance;
  logic   [$clog2(BaseDepth+1)-1:0] base_owed;  // requested and not yet consumed
  logic                             base_pop;
  logic                             base_req_fire;
  logic                             s1_fire;
  entry_t                           s1_next;
  logic                             s1_hit;
  logic                             s1_fill;

  assign s1_from_resume = resume_valid;
  assign base_req_fire = cq_base.req_valid && cq_base.req_ready;
  assign s1_fire = base_req_fire && !req_prep;
  assign prep_fire = base_req_fire && req_prep;
  assign s1_advance = s1_valid && (s1_known || s1_base_sent || s1_fire) &&
      (!s2_valid || s2_advance);
  assign s1_fill = (!s1_valid || s1_advance) && !soft_reset;
  assign s1_load = s1_fill && (resume_valid || !in_empty || (cplreq.valid && cplreq.ready));
  assign in_direct = s1_fill && !resume_valid && in_empty;
  assign in_pop = s1_load && !s1_from_resume && !in_empty;
  assign s1_next = s1_from_resume ? resume_entry : (in_empty ? in_entry : in_head);
  assign s1_hit = cache_valid && (cache_cq == s1_next.cq);
  assign cq_base.req_qid = QID_W'(req_prep ? prep_cq : s1.cq);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || ctrl.clear_next) begin
      s1_valid <= 1'b0;
      s1_base_sent <= 1'b0;
      s1_known <= 1'b0;
      cq_base.req_valid <= 1'b0;
      req_prep <= 1'b0;
    end else begin
      logic owed_room;
      logic sent_next;
      logic want;
      owed_room = (int'(base_owed) + (base_req_fire ? 1 : 0)) < BaseDepth;
      sent_next = s1_base_sent || s1_fire;
      if (s1_load) begin
        s1_valid <= 1'b1;
        s1_base_sent <= 1'b0;
        s1_known <= s1_hit;
        want = !s1_hit;
      end else if (s1_advance) begin
        s1_valid <= 1'b0;
        s1_base_sent <= 1'b0;
        s1_known <= 1'b0;
        want = 1'b0;
      end else begin
        s1_base_sent <= sent_next;
        want = s1_valid && !s1_known && !sent_next;
      end
      // A request on the port stays until taken
      if (!cq_base.req_valid || base_req_fire) begin
        cq_base.req_valid <= owed_room && (want || (prep_pending && !prep_fire && !prep_cached));
        req_prep <= !want;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1 <= s1_next;
      s1_base <= cache_base;
    end
  end

  // Answers arrive in request order; a hint's answer is not queued
  logic owed_prep;
  logic [CqW-1:0] owed_cq;
  logic owed_empty_unused;
  logic owed_full_unused;

  unv_fifo #(
      .WIDTH(1 + CqW),
      .DEPTH(BaseDepth)
  ) u_owed (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (soft_reset),
      .push       (base_req_fire),
      .push_data  ({req_prep, CqW'(cq_base.req_qid)}),
      .pop        (cq_base.rsp_valid),
      .head       ({owed_prep, owed_cq}),
      .empty      (owed_empty_unused),
      .full       (owed_full_unused),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      base_owed <= '0;
    end else begin
      base_owed <= base_owed + $bits(base_owed)'(base_req_fire) - $bits(base_owed)'(base_pop) -
          $bits(base_owed)'(cq_base.rsp_valid && owed_prep);
    end
  end

  // CQ LOOKUPS
  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_s2_waiting (
      .words(waiters),
      .cq   (s2.cq),
      .word (s2_waiting)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_s2_inflight (
      .words(inflight),
      .cq   (s2.cq),
      .word (s2_inflight)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(QSZ_W)
  ) u_s2_head (
      .words(qstate.cq_head),
      .cq   (s2.cq),
      .word (s2_head)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(CtxW)
  ) u_s2_list_head (
      .words(list_head),
      .cq   (s2.cq),
      .word (s2_list_head)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(QSZ_W)
  ) u_s1_tail (
      .words(tail),
      .cq   (s1.cq),
      .word (s1_tail_stored)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_s1_phase (
      .words(phase),
      .cq   (s1.cq),
      .word (s1_phase_stored)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(QSZ_W)
  ) u_s1_size (
      .words(qstate.cq_size),
      .cq   (s1.cq),
      .word (s1_size)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(CtxW)
  ) u_s1_list_tail (
      .words(list_tail),
      .cq   (s1.cq),
      .word (s1_list_tail_stored)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(CtxW)
  ) u_pop_list_tail (
      .words(list_tail),
      .cq   (pop_cq),
      .word (pop_list_tail)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_cache_valid (
      .words(qstate.cq_valid),
      .cq   (cache_cq),
      .word (cache_cq_valid)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_cache_valid_q (
      .words(cq_valid_q),
      .cq   (cache_cq),
      .word (cache_cq_valid_q)
  );

  // STAGE 2: SLOT
  // Tail and phase advance here, and a completion that meets a full CQ, a CQ with waiters or
  // a CQ whose popped entry is still on its way joins the back of that CQ's list.
  ptr_t  s1_tail;
  logic  s1_phase;
  logic  s2_full;
  logic  s2_known;
  base_t s2_base;
  logic  park_blocked;
  logic  out_room;

  always_comb begin
    s1_tail  = s1_tail_stored;
    s1_phase = s1_phase_stored;
    if (s2_valid && s2_take && s2_advance && (s2.cq == s1.cq)) begin
      s1_tail  = s2_tail_next;
      s1_phase = (s2_tail_next == '0) ? !s2_phase : s2_phase;
    end
  end

  // The list tail is read a stage early for the link write address. Only stage 2 writes list
  // tails, so a write to the same CQ as it hands over is the one to forward.
  logic [CtxW-1:0] s1_list_tail;

  always_comb begin
    s1_list_tail = s1_list_tail_stored;
    if (s2_advance && (s2.cq == s1.cq) && (s2_park || (s2_repark && !s2_waiting))) begin
      s1_list_tail = park_ctx;
    end
  end

  assign s2_full = (s2_tail_next == s2_head);
  assign s2_take = s2.resumed ? !s2_full : (!s2_full && !s2_waiting && !s2_inflight);
  assign s2_park = !s2.resumed && !s2_take;
  assign s2_repark = s2.resumed && !s2_take;
  assign park_blocked = s2_park && pop_valid && (pop_cq == s2.cq);
  assign s2_advance = s2_valid && out_room && !park_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      s2_valid <= 1'b0;
    end else if (s1_advance) begin
      s2_valid <= 1'b1;
    end else if (s2_advance) begin
      s2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2 <= s1;
      s2_known <= s1_known;
      s2_base <= s1_base;
      s2_tail <= s1_tail;
      s2_tail_next <= ring_next(s1_tail, s1_size);
      s2_list_tail <= s1_list_tail;
      s2_phase <= s1_phase;
    end
  end

  // CQ POINTERS AND WAIT LISTS
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      tail       <= '0;
      phase      <= '1;
      waiters    <= '0;
      inflight   <= '0;
      list_head  <= '0;
      list_tail  <= '0;
      cq_valid_q <= '0;
    end else begin
      cq_valid_q <= qstate.cq_valid;

      if (s2_advance && s2_take) begin
        tail[s2.cq] <= s2_tail_next;
        if (s2_tail_next == '0) begin
          phase[s2.cq] <= !s2_phase;
        end
        if (s2.resumed) begin
          inflight[s2.cq] <= 1'b0;
        end
      end

      if (s2_advance && s2_park) begin
        list_tail[s2.cq] <= park_ctx;
        waiters[s2.cq]   <= 1'b1;
        if (!s2_waiting) begin
          list_head[s2.cq] <= park_ctx;
        end
      end

      if (s2_advance && s2_repark) begin
        list_head[s2.cq] <= park_ctx;
        waiters[s2.cq]   <= 1'b1;
        inflight[s2.cq]  <= 1'b0;
        if (!s2_waiting) begin
          list_tail[s2.cq] <= park_ctx;
        end
      end

      if (pop_start) begin
        inflight[pick_cq] <= 1'b1;
      end

      if (pop_valid) begin
        if (pop_ctx == pop_list_tail) begin
          waiters[pop_cq] <= 1'b0;
        end else begin
          list_head[pop_cq] <= pop_next;
        end
      end

      // A created CQ starts empty with phase 1
      for (int c = 0; c < NQ; c++) begin
        if (qstate.cq_valid[c] && !cq_valid_q[c]) begin
          tail[c]     <= '0;
          phase[c]    <= 1'b1;
          waiters[c]  <= 1'b0;
          inflight[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      full_q <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        full_q[c] <= (ring_next(tail[c], qstate.cq_size[c]) == qstate.cq_head[c]);
      end
    end
  end

  assign qstate.cq_tail  = tail;
  assign qstate.cq_phase = phase;

  // CQE WRITE AND INTERRUPT EVENTS
  base_t base_in;
  logic cqe_accept;
  logic [QID_W-1:0] cqe_sqid;
  logic write_busy;

  assign base_in.page = cq_base.rsp_base[HADDR_W-1:12];
  assign base_in.upper_inc = cq_base.rsp_base[HADDR_W-1:20] + 1'b1;
  assign cqe_accept = cqe_wr.valid && cqe_wr.ready;

  unv_cpl_write #(
      .NQ        (NQ),
      .NUM_CTX   (NUM_CTX),
      .BASE_DEPTH(BaseDepth)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (soft_reset),
      .clear_next    (ctrl.clear_next),
      .slot_valid    (s2_advance),
      .slot_room     (out_room),
      .slot_take     (s2_take),
      .slot_known    (s2_known),
      .slot_page     (s2_base.page),
      .slot_upper_inc(s2_base.upper_inc),
      .slot_req      (s2.req),
      .slot_cq       (s2.cq),
      .slot_tail     (s2_tail),
      .slot_phase    (s2_phase),
      .base_push     (cq_base.rsp_valid && !owed_prep),
      .base_page     (base_in.page),
      .base_upper_inc(base_in.upper_inc),
      .base_pop      (base_pop),
      .sq_head       (qstate.sq_head),
      .cq_vector     (qstate.cq_vector),
      .cq_ien        (qstate.cq_ien),
      .cqe_wr        (cqe_wr),
      .irqev         (irqev),
      .cqe_sqid      (cqe_sqid),
      .done_valid    (cplreq.done_valid),
      .done_ctx      (cplreq.done_ctx),
      .busy          (write_busy)
  );

  // TAKEN COMPLETIONS
  // A completion counts from the cycle it is taken until its CQE beat has left, after which
  // dma_busy holds until the write response. One in a wait list waits only for a slot in a
  // full CQ and is not counted.
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      cplreq.busy <= 1'b0;
    end else begin
      cplreq.busy <= (cplreq.valid && cplreq.ready) || !in_empty || s1_valid || s2_valid
          || write_busy;
    end
  end

  // BASE CACHE FILL
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      cache_valid <= 1'b0;
    end else if (cq_base.rsp_valid) begin
      cache_valid <= 1'b1;
    end else if (cache_cq_valid != cache_cq_valid_q) begin
      cache_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_base.rsp_valid) begin
      cache_cq   <= owed_cq;
      cache_base <= base_in;
    end
  end

  // CREDITS AND BUSY COUNTS
  logic [CqW-1:0] grant_cq;
  logic [ NQ-1:0] created;

  // Fetch names the grant's CQ, so the credits need no lookup of the SQ's CQ
  assign grant_cq = cq_index(qstate.grant_cqid);
  assign created  = qstate.cq_valid & ~cq_valid_q;

  unv_cpl_credit #(
      .NQ(NQ)
  ) u_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (soft_reset),
      .grant_valid(qstate.grant_valid),
      .grant_sqid (qstate.grant_sqid),
      .grant_cq   (grant_cq),
      .grant_count(qstate.grant_count),
      .cqe_valid  (cqe_accept),
      .cqe_sqid   (cqe_sqid),
      .created    (created),
      .cq_head    (qstate.cq_head),
      .cq_size    (qstate.cq_size),
      .credit     (qstate.cq_credit),
      .sq_busy    (qstate.sq_busy)
  );

endmodule
