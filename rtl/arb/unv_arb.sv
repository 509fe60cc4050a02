// Submission queue arbiter: round robin, or admin, urgent and weighted round robin.
module unv_arb
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter bit WRR_EN = 1'b1,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned NUM_TAGS = FTAG_NUM,
    parameter int unsigned LAND_SQES = 128
) (
    input logic                clk,
    input logic                rst_n,
          unv_ctrl_if.unit     ctrl,
          unv_fwcfg_if.unit    fwcfg,
          unv_qstate_if.reader qstate,
          unv_grant_if.arb     grant
);

  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = (NQ + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Slots = Groups * GroupSize;
  localparam int unsigned Classes = 5;
  localparam int unsigned HoldDepth = 8;  // grants in flight, at most one a CQ
  localparam int unsigned LoadGap = 4;  // cycles from one grant to the next

  // Class order is also the priority order under weighted round robin
  typedef enum logic [2:0] {
    CLS_ADMIN  = 3'd0,
    CLS_URGENT = 3'd1,
    CLS_HIGH   = 3'd2,
    CLS_MEDIUM = 3'd3,
    CLS_LOW    = 3'd4
  } class_e;

  typedef struct packed {
    logic [GroupW-1:0] group;
    logic [3:0]        index;
  } position_t;

  logic clear;
  logic soft_reset;
  logic allowed;
  logic wrr_mode;
  logic accept;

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
  assign allowed = ctrl.run && !ctrl.quiesce && !ctrl.shutdown && !ctrl.clear_next;
  // CC.AMS changes only while the controller is disabled, so the mode is taken from a register
  // to keep its fan-out to every SQ's class off the register unit's path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrr_mode <= 1'b0;
    end else begin
      wrr_mode <= WRR_EN && (ctrl.ams == AMS_WRR);
    end
  end
  assign accept = grant.valid && grant.ready;

  function automatic class_e sq_class(input int unsigned s, input logic [1:0] prio,
                                      input logic weighted);
    if (!weighted) begin
      return CLS_HIGH;
    end
    if (s == 0) begin
      return CLS_ADMIN;
    end
    case (prio)
      2'd0: return CLS_URGENT;
      2'd1: return CLS_HIGH;
      2'd2: return CLS_MEDIUM;
      default: return CLS_LOW;
    endcase
  endfunction

  // GRANT PACING
  // A grant is loaded at most every LoadGap cycles. By then the SQ mask, the CQ hold, the
  // round-robin positions and the class credits written by the last grant have reached the
  // group winners.
  logic                       load_grant;
  logic                       load_q;
  logic [$clog2(LoadGap)-1:0] gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      load_q <= 1'b0;
      gap_q  <= '0;
    end else begin
      load_q <= load_grant;
      if (load_grant) begin
        gap_q <= $bits(gap_q)'(LoadGap - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // SQ MASK
  // An SQ is masked from the cycle after its grant until fetch reports its new fetch head.
  logic [   NQ-1:0] mask;
  logic [   NQ-1:0] mask_next;
  logic             done_q;
  logic [QID_W-1:0] done_qid_q;

  always_comb begin
    mask_next = mask;
    for (int s = 0; s < NQ; s++) begin
      if (done_q && (int'(done_qid_q) == s)) begin
        mask_next[s] = 1'b0;
      end
      if (load_q && (int'(grant.qid) == s)) begin
        mask_next[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      mask       <= '0;
      done_q     <= 1'b0;
      done_qid_q <= '0;
    end else begin
      mask       <= mask_next;
      done_q     <= grant.done_valid;
      done_qid_q <= grant.done_qid;
    end
  end

  // CQ HOLD
  // The CQ credit flag shows a grant's burst four cycles after fetch commits it, so every SQ
  // of the granted SQ's CQ waits until then instead of reading a credit that is too high.
  logic [   NQ-1:0] hold;
  logic [QID_W-1:0] hold_cq;
  logic             hold_push;
  logic             hold_pop;
  logic             release_q;
  logic [QID_W-1:0] hold_head;
  logic             hold_empty;

  assign hold_push = load_q;
  assign hold_cq   = (int'(grant.qid) < NQ) ? qstate.sq_cqid[grant.qid] : QID_W'(NQ);
  assign hold_pop  = release_q && !hold_empty;

  unv_fifo #(
      .WIDTH(QID_W),
      .DEPTH(HoldDepth)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (soft_reset),
      .push       (hold_push),
      .push_data  (hold_cq),
      .pop        (hold_pop),
      .head       (hold_head),
      .empty      (hold_empty),
      .full       (),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      hold      <= '0;
      release_q <= 1'b0;
    end else begin
      release_q <= done_q;
      for (int c = 0; c < NQ; c++) begin
        if (hold_pop && (int'(hold_head) == c)) begin
          hold[c] <= 1'b0;
        end
        if (hold_push && (int'(hold_cq) == c)) begin
          hold[c] <= 1'b1;
        end
      end
    end
  end

  // FETCH RESOURCES
  // Free fetch tags, landing space and contexts are kept here, so that a grant checks and
  // debits them in one unit. A grant takes its whole size, and fetch returns what the burst
  // left unused and, later, what a delivered or dropped burst releases. Weighted grants
  // leave a reserve of one full burst for admin and urgent grants.
  localparam int unsigned MaxBurst = 64;
  localparam int unsigned TagCntW = $clog2(NUM_TAGS + 1);
  localparam int unsigned LandCntW = $clog2(LAND_SQES + 1);
  localparam int unsigned CtxCntW = $clog2(NUM_CTX + 1);
  localparam int unsigned LandReserve = (LAND_SQES >= 2 * MaxBurst) ? MaxBurst : LAND_SQES / 2;
  localparam int unsigned TagReserve = (NUM_TAGS >= 8) ? 2 : 1;
  localparam int unsigned CtxReserveAdmin = (NUM_CTX >= 128) ? NUM_CTX / 64 : 1;
  localparam int unsigned CtxReserveAll = CtxReserveAdmin + ((NUM_CTX >= 32) ? NUM_CTX / 16 : 1);

  logic [ TagCntW-1:0] tags_free;
  logic [LandCntW-1:0] land_free;
  logic [ CtxCntW-1:0] ctx_free;
  logic [         6:0] size_admin_q;  // SQEs a grant of each class may take now
  logic [         6:0] size_urgent_q;
  logic [         6:0] size_normal_q;
  logic                room_admin_q;
  logic                room_urgent_q;
  logic                room_normal_q;
  logic [         6:0] win_size;  // size of the grant being loaded

  function automatic logic [6:0] room_size(input logic [6:0] burst, input int unsigned land,
                                           input int unsigned ctx);
    int unsigned size;
    size = (burst > 7'(MaxBurst)) ? MaxBurst : int'(burst);
    size = (land < size) ? land : size;
    size = (ctx < size) ? ctx : size;
    return 7'(size);
  endfunction

  function automatic int unsigned over_reserve(input int unsigned free, input int unsigned reserve);
    return (free > reserve) ? free - reserve : 0;
  endfunction

  // The sizes are found from the counts a cycle late, to keep the debit adders off their
  // path. A grant is loaded at most every LoadGap cycles, so the sizes always include the
  // debit of the grant before, and returns only show later.
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      tags_free     <= TagCntW'(NUM_TAGS);
      land_free     <= LandCntW'(LAND_SQES);
      ctx_free      <= CtxCntW'(NUM_CTX);
      size_admin_q  <= '0;
      size_urgent_q <= '0;
      size_normal_q <= '0;
      room_admin_q  <= 1'b0;
      room_urgent_q <= 1'b0;
      room_normal_q <= 1'b0;
    end else begin
      logic [6:0] admin;
      logic [6:0] urgent;
      logic [6:0] normal;
      admin = (tags_free != '0) ? room_size(grant.burst, int'(land_free), int'(ctx_free)) : '0;
      urgent = (tags_free != '0) ? room_size(grant.burst, int'(land_free),
                                             over_reserve(int'(ctx_free), CtxReserveAdmin)) : '0;
      normal = (int'(tags_free) > TagReserve) ? room_size(
        grant.burst,
        over_reserve(
          int'(land_free), LandReserve
        ),
        over_reserve(
          int'(ctx_free), CtxReserveAll)
      ) : '0;
      tags_free <= tags_free - TagCntW'(load_grant) + TagCntW'(grant.free_tags);
      land_free <= land_free - (load_grant ? LandCntW'(win_size) : '0) + LandCntW'(grant.free_land);
      ctx_free <= ctx_free - (load_grant ? CtxCntW'(win_size) : '0) + CtxCntW'(grant.free_ctx);
      size_admin_q <= admin;
      size_urgent_q <= urgent;
      size_normal_q <= normal;
      room_admin_q <= (admin != '0);
      room_urgent_q <= (urgent != '0);
      room_normal_q <= (normal != '0);
    end
  end

  // STAGE 1: NON-EMPTY AND CQ CREDIT
  logic [NQ-1:0] nonempty_q;
  logic [NQ-1:0] credit_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      nonempty_q  <= '0;
      credit_ok_q <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        nonempty_q[s]  <= qstate.sq_valid[s] && (qstate.sq_tail[s] != qstate.sq_fhead[s]);
        credit_ok_q[s] <= qstate.cq_valid[s] && (qstate.cq_credit[s] != '0);
      end
    end
  end

  // STAGE 2: REQUESTS BY CLASS
  // Room here only steers the class choice. The grant itself checks the room flags of the
  // cycle it is loaded.
  logic [     Classes-1:0][Slots-1:0] class_req_q;
  logic [     Classes-1:0]            class_any_q;
  logic [CLS_LOW:CLS_HIGH]            class_pending_q;  // some SQ has SQEs and a CQ slot
  logic [          NQ-1:0]            cq_open;

  assign cq_open = credit_ok_q & ~hold;

  function automatic logic class_room(input class_e cls, input logic admin, input logic room_admin,
                                      input logic room_urgent, input logic room_normal);
    if (cls == CLS_ADMIN || admin) begin
      return room_admin;
    end
    if (cls == CLS_URGENT) begin
      return room_urgent;
    end
    return room_normal;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      class_req_q <= '0;
      class_any_q <= '0;
      class_pending_q <= '0;
    end else begin
      logic [Classes-1:0][Slots-1:0] req;
      logic [Classes-1:0][Slots-1:0] pending;
      req = '0;
      pending = '0;
      for (int s = 0; s < NQ; s++) begin
        class_e cls;
        logic   cq_ok;
        logic   cq_free;
        cls = sq_class(s, qstate.sq_prio[s], wrr_mode);
        cq_ok = (int'(qstate.sq_cqid[s]) < NQ) ? credit_ok_q[qstate.sq_cqid[s]] : 1'b0;
        cq_free = (int'(qstate.sq_cqid[s]) < NQ) ? cq_open[qstate.sq_cqid[s]] : 1'b0;
        pending[cls][s] = nonempty_q[s] && cq_ok;
        req[cls][s] = nonempty_q[s] && cq_free && !mask_next[s] &&
            class_room(cls, s == 0, room_admin_q, room_urgent_q, room_normal_q);
      end
      class_req_q <= req;
      for (int k = 0; k < Classes; k++) begin
        class_any_q[k] <= |req[k];
      end
      for (int k = int'(CLS_HIGH); k <= int'(CLS_LOW); k++) begin
        class_pending_q[k] <= |pending[k];
      end
    end
  end

  // CLASS CHOICE
  // High, medium and low spend a credit a grant and reload together once no class with SQEs
  // to fetch has credit left. A class with credit whose SQs all wait for a grant in flight
  // is waited for, which takes a few cycles, so its weight holds even with one SQ.
  logic   [8:0] credit        [CLS_HIGH:CLS_LOW];
  class_e       chosen;
  logic         chosen_reload;
  logic         chosen_wait;

  function automatic logic [8:0] class_weight(input class_e cls, input logic [7:0] hpw,
                                              input logic [7:0] mpw, input logic [7:0] lpw);
    case (cls)
      CLS_HIGH: return {1'b0, hpw} + 9'd1;
      CLS_MEDIUM: return {1'b0, mpw} + 9'd1;
      default: return {1'b0, lpw} + 9'd1;
    endcase
  endfunction

  always_comb begin
    logic high_ok;
    logic medium_ok;
    logic low_ok;
    high_ok = class_any_q[CLS_HIGH] && (credit[CLS_HIGH] != '0);
    medium_ok = class_any_q[CLS_MEDIUM] && (credit[CLS_MEDIUM] != '0);
    low_ok = class_any_q[CLS_LOW] && (credit[CLS_LOW] != '0);
    chosen_reload = 1'b0;
    chosen_wait = 1'b0;
    if (!wrr_mode) begin
      chosen = CLS_HIGH;
    end else if (class_any_q[CLS_ADMIN]) begin
      chosen = CLS_ADMIN;
    end else if (class_any_q[CLS_URGENT]) begin
      chosen = CLS_URGENT;
    end else if (high_ok) begin
      chosen = CLS_HIGH;
    end else if (medium_ok) begin
      chosen = CLS_MEDIUM;
    end else if (low_ok) begin
      chosen = CLS_LOW;
    end else if ((class_pending_q[CLS_HIGH] && (credit[CLS_HIGH] != '0))
                 || (class_pending_q[CLS_MEDIUM] && (credit[CLS_MEDIUM] != '0))
                 || (class_pending_q[CLS_LOW] && (credit[CLS_LOW] != '0))) begin
      chosen = CLS_HIGH;
      chosen_wait = 1'b1;
    end else begin
      chosen_reload = 1'b1;
      if (class_any_q[CLS_HIGH]) begin
        chosen = CLS_HIGH;
      end else if (class_any_q[CLS_MEDIUM]) begin
        chosen = CLS_MEDIUM;
      end else begin
        chosen = CLS_LOW;
      end
    end
  end

  // STAGE 3: GROUP WINNERS
  // Each group gives its lowest request and its lowest request above the class position.
  // Only the group that holds the position uses the second. Whether SQ 0 wins is found here
  // too, so that the room check of stage 4 waits on no group choice. The winners of every
  // class are found side by side and the class choice only selects among them, so the credit
  // compares and the group search run in parallel.
  position_t [Classes-1:0]                  last;
  logic      [ GroupW-1:0]                  chosen_group;
  logic      [Classes-1:0][Groups-1:0]      class_group_any;
  logic      [Classes-1:0][Groups-1:0][3:0] class_low;
  logic      [Classes-1:0][Groups-1:0]      class_above_any;
  logic      [Classes-1:0][Groups-1:0][3:0] class_above;
  logic      [Classes-1:0]                  class_sq0_wins;
  logic      [ Groups-1:0]                  any_q;
  logic      [ Groups-1:0][       3:0]      low_q;
  logic      [ Groups-1:0]                  above_any_q;
  logic      [ Groups-1:0][       3:0]      above_q;
  class_e                                   class_q;
  logic                                     reload_q;
  logic      [ GroupW-1:0]                  last_group_q;
  logic                                     sq0_wins_q;

  function automatic logic [4:0] first_set(input logic [15:0] req);
    logic [4:0] pick;
    pick = '0;
    for (int i = 15; i >= 0; i--) begin
      if (req[i]) begin
        pick = {1'b1, 4'(i)};
      end
    end
    return pick;
  endfunction

  // Winners by class. SQ 0 wins when it requests and no request lies above the position.
  always_comb begin
    for (int k = 0; k < Classes; k++) begin
      logic [15:0] above_mask;
      logic [Slots-1:0] above_position;
      above_mask = ~(16'h0001 << last[k].index) & ~((16'h0001 << last[k].index) - 1'b1);
      for (int g = 0; g < Groups; g++) begin
        logic [15:0] req;
        logic [ 4:0] above;
        req = class_req_q[k][g*GroupSize+:GroupSize];
        above = first_set(req & above_mask);
        class_group_any[k][g] = |req;
        class_low[k][g] = 4'(first_set(req));
        class_above_any[k][g] = above[4];
        class_above[k][g] = above[3:0];
      end
      for (int s = 0; s < Slots; s++) begin
        above_position[s] = (s > int'(last[k].group) * GroupSize + int'(last[k].index));
      end
      class_sq0_wins[k] = class_req_q[k][0] && !(|(class_req_q[k] & above_position));
    end
  end

  always_comb begin
    chosen_group = '0;
    for (int k = 0; k < Classes; k++) begin
      if (int'(chosen) == k) begin
        chosen_group = last[k].group;
      end
    end
  end

  // Only the group flags are reset; the picks, class and position are read under them
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      any_q <= '0;
    end else begin
      any_q <= '0;
      for (int k = 0; k < Classes; k++) begin
        if ((int'(chosen) == k) && !chosen_wait) begin
          any_q <= class_group_any[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    sq0_wins_q <= 1'b0;
    for (int k = 0; k < Classes; k++) begin
      if (int'(chosen) == k) begin
        low_q <= class_low[k];
        above_any_q <= class_above_any[k];
        above_q <= class_above[k];
        sq0_wins_q <= class_sq0_wins[k] && !chosen_wait;
      end
    end
    class_q <= chosen;
    reload_q <= chosen_reload;
    last_group_q <= chosen_group;
  end

  // STAGE 4: GRANT
  // Round robin by SQ ID: the rest of the position's group first, then the next group with
  // a request, wrapping to the position's own group last.
  logic [GroupW-1:0] next_group;
  logic              next_found;
  logic              stay;
  logic [GroupW-1:0] win_group;
  logic [       3:0] win_index;
  logic [ QID_W-1:0] win_qid;
  logic              win_room;

  always_comb begin
    next_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (any_q[g]) begin
        next_group = GroupW'(g);
      end
    end
    for (int g = Groups - 1; g >= 0; g--) begin
      if (any_q[g] && (g > int'(last_group_q))) begin
        next_group = GroupW'(g);
      end
    end
  end

  always_comb begin
    stay = 1'b0;
    win_index = '0;
    for (int g = 0; g < Groups; g++) begin
      if (int'(last_group_q) == g && above_any_q[g]) begin
        stay = 1'b1;
      end
    end
    for (int g = 0; g < Groups; g++) begin
      if (stay ? (int'(last_group_q) == g) : (int'(next_group) == g)) begin
        win_index = stay ? above_q[g] : low_q[g];
      end
    end
  end

  assign next_found = |any_q;
  assign win_group = stay ? last_group_q : next_group;
  assign win_qid = QID_W'(int'(win_group) * GroupSize + int'(win_index));
  assign win_room = class_room(class_q, sq0_wins_q, room_admin_q, room_urgent_q, room_normal_q);

  always_comb begin
    if ((class_q == CLS_ADMIN) || sq0_wins_q) begin
      win_size = size_admin_q;
    end else if (class_q == CLS_URGENT) begin
      win_size = size_urgent_q;
    end else begin
      win_size = size_normal_q;
    end
  end

  // Requests exist only below NQ, so the winner needs no range check here
  assign load_grant = allowed && next_found && win_room && !grant.valid && (gap_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      grant.valid   <= 1'b0;
      grant.qid     <= '0;
      grant.reserve <= 1'b0;
      grant.count   <= '0;
    end else if (ctrl.clear_next) begin
      grant.valid <= 1'b0;
    end else if (load_grant) begin
      grant.valid   <= 1'b1;
      grant.qid     <= win_qid;
      grant.reserve <= (class_q == CLS_ADMIN) || (class_q == CLS_URGENT);
      grant.count   <= win_size;
    end else if (accept) begin
      grant.valid <= 1'b0;
    end
  end

  // POSITIONS AND CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      last <= '0;
      for (int k = int'(CLS_HIGH); k <= int'(CLS_LOW); k++) begin
        credit[k] <= '0;
      end
    end else if (load_grant) begin
      last[class_q] <= '{group: win_group, index: win_index};
      if (wrr_mode && (class_q != CLS_ADMIN) && (class_q != CLS_URGENT)) begin
        for (int k = int'(CLS_HIGH); k <= int'(CLS_LOW); k++) begin
          if (reload_q) begin
            credit[k] <= class_weight(class_e'(k), fwcfg.arb_hpw, fwcfg.arb_mpw, fwcfg.arb_lpw) -
                ((k == int'(class_q)) ? 9'd1 : 9'd0);
          end else if (k == int'(class_q)) begin
            credit[k] <= credit[k] - 9'd1;
          end
        end
      end
    end
  end

endmodule
