// Submission queue arbiter: round robin, or admin, urgent and weighted round robin.
module unv_arb
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter bit WRR_EN = 1'b1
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

  // Class order is also the priority order under weighted round robin
  typedef enum logic [2:0] {
    CLS_ADMIN  = 3'd0,
    CLS_URGENT = 3'd1,
    CLS_HIGH   = 3'd2,
    CLS_MEDIUM = 3'd3,
    CLS_LOW    = 3'd4
  } class_e;

  logic          soft_reset;
  logic          allowed;
  logic          wrr_mode;
  logic          accept;
  logic [NQ-1:0] mask;
  logic [NQ-1:0] mask_next;

  assign soft_reset = ctrl.clear;
  assign allowed = ctrl.run && !ctrl.quiesce && !ctrl.shutdown && !ctrl.clear;
  assign wrr_mode = WRR_EN && (ctrl.ams == AMS_WRR);
  assign accept = grant.valid && grant.ready;

  // GRANT MASK
  // An SQ stays masked from its grant until the non-empty flag computed from its new fetch
  // head is registered, which is one cycle after fetch reports the head visible.
  logic             done_q;
  logic [QID_W-1:0] done_qid_q;

  always_comb begin
    mask_next = mask;
    for (int s = 0; s < NQ; s++) begin
      if (done_q && (int'(done_qid_q) == s)) begin
        mask_next[s] = 1'b0;
      end
      if (accept && (int'(grant.qid) == s)) begin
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

  // STAGE 1: NON-EMPTY AND CREDIT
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

  // STAGE 2: ELIGIBLE BY CLASS
  logic [Classes-1:0][Slots-1:0] class_req_q;

  function automatic class_e sq_class(input int unsigned s, input logic [1:0] prio,
                                      input logic weighted);
    if (s == 0) begin
      return CLS_ADMIN;
    end
    if (!weighted) begin
      return CLS_HIGH;
    end
    case (prio)
      2'd0: return CLS_URGENT;
      2'd1: return CLS_HIGH;
      2'd2: return CLS_MEDIUM;
      default: return CLS_LOW;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      class_req_q <= '0;
    end else begin
      class_req_q <= '0;
      for (int s = 0; s < NQ; s++) begin
        logic   has_credit;
        logic   room;
        class_e cls;
        has_credit = (int'(qstate.sq_cqid[s]) < NQ) && credit_ok_q[qstate.sq_cqid[s]];
        cls = sq_class(s, qstate.sq_prio[s], wrr_mode);
        room = (cls == CLS_ADMIN || cls == CLS_URGENT) ? grant.res_reserve : grant.res_normal;
        if (!wrr_mode && s == 0) begin
          // Under plain round robin the admin SQ competes with the I/O SQs
          class_req_q[CLS_HIGH][s] <= nonempty_q[s] && has_credit && !mask_next[s] && room;
        end else begin
          class_req_q[cls][s] <= nonempty_q[s] && has_credit && !mask_next[s] && room;
        end
      end
    end
  end

  // CLASS CHOICE
  // The class is chosen from the previous cycle's request flags, so a class that has just
  // emptied costs one idle cycle and nothing else.
  logic   [Classes-1:0] class_any_q;
  logic   [        1:0] wrr_turn;  // 0 high, 1 medium, 2 low
  logic   [        7:0] wrr_count;
  class_e               chosen;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      class_any_q <= '0;
    end else begin
      for (int k = 0; k < Classes; k++) begin
        class_any_q[k] <= |class_req_q[k];
      end
    end
  end

  function automatic class_e wrr_class(input logic [1:0] turn);
    case (turn)
      2'd0: return CLS_HIGH;
      2'd1: return CLS_MEDIUM;
      default: return CLS_LOW;
    endcase
  endfunction

  function automatic logic [1:0] wrr_after(input logic [1:0] turn);
    return (turn == 2'd2) ? 2'd0 : turn + 2'd1;
  endfunction

  always_comb begin
    logic [1:0] turn;
    turn   = wrr_turn;
    chosen = CLS_HIGH;
    if (class_any_q[CLS_ADMIN]) begin
      chosen = CLS_ADMIN;
    end else if (class_any_q[CLS_URGENT]) begin
      chosen = CLS_URGENT;
    end else if (class_any_q[wrr_class(turn)]) begin
      chosen = wrr_class(turn);
    end else if (class_any_q[wrr_class(wrr_after(turn))]) begin
      chosen = wrr_class(wrr_after(turn));
    end else begin
      chosen = wrr_class(wrr_after(wrr_after(turn)));
    end
  end

  // STAGE 3: WINNER OF EACH GROUP
  logic   [Groups-1:0]      group_valid_q;
  logic   [Groups-1:0][3:0] group_pick_q;
  class_e                   group_class_q;
  logic   [Groups-1:0][3:0] group_last;
  logic   [ Slots-1:0]      chosen_req;

  function automatic logic [4:0] rr_pick16(input logic [15:0] req, input logic [3:0] last);
    logic [4:0] pick;
    pick = '0;
    for (int i = 15; i >= 0; i--) begin
      if (req[i]) begin
        pick = {1'b1, 4'(i)};
      end
    end
    for (int i = 15; i >= 0; i--) begin
      if (req[i] && (i > int'(last))) begin
        pick = {1'b1, 4'(i)};
      end
    end
    return pick;
  endfunction

  assign chosen_req = class_req_q[chosen];

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      group_valid_q <= '0;
      group_pick_q  <= '0;
      group_class_q <= CLS_HIGH;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        logic [4:0] pick;
        pick = rr_pick16(chosen_req[g*GroupSize+:GroupSize], group_last[g]);
        group_valid_q[g] <= pick[4];
        group_pick_q[g]  <= pick[3:0];
      end
      group_class_q <= chosen;
    end
  end

  // STAGE 4: GRANT
  logic   [Groups-1:0] top_req;
  logic   [GroupW-1:0] top_last;
  logic   [GroupW-1:0] top_pick;
  logic                top_found;
  class_e              grant_class;
  logic                load_grant;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      int unsigned s;
      s = g * GroupSize + int'(group_pick_q[g]);
      top_req[g] = group_valid_q[g] && (s < NQ) && !mask_next[s];
    end
  end

  always_comb begin
    top_pick  = '0;
    top_found = 1'b0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (top_req[g]) begin
        top_pick  = GroupW'(g);
        top_found = 1'b1;
      end
    end
    for (int g = Groups - 1; g >= 0; g--) begin
      if (top_req[g] && (g > int'(top_last))) begin
        top_pick = GroupW'(g);
      end
    end
  end

  assign load_grant = allowed && top_found && (!grant.valid || grant.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      grant.valid   <= 1'b0;
      grant.qid     <= '0;
      grant.reserve <= 1'b0;
      grant_class   <= CLS_HIGH;
    end else if (load_grant) begin
      grant.valid   <= 1'b1;
      grant.qid     <= QID_W'(int'(top_pick) * GroupSize + int'(group_pick_q[top_pick]));
      grant.reserve <= (group_class_q == CLS_ADMIN) || (group_class_q == CLS_URGENT);
      grant_class   <= group_class_q;
    end else if (accept) begin
      grant.valid <= 1'b0;
    end
  end

  // ROUND-ROBIN POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      group_last <= '0;
      top_last   <= '0;
    end else if (load_grant) begin
      group_last[top_pick] <= group_pick_q[top_pick];
      top_last             <= top_pick;
    end
  end

  // WEIGHTED ROUND ROBIN
  // Weights are 0's based and count grants, so a weight of w gives w + 1 grants a turn.
  function automatic logic [7:0] class_weight(input class_e cls);
    case (cls)
      CLS_HIGH: return fwcfg.arb_hpw;
      CLS_MEDIUM: return fwcfg.arb_mpw;
      default: return fwcfg.arb_lpw;
    endcase
  endfunction

  function automatic logic [1:0] class_turn(input class_e cls);
    case (cls)
      CLS_HIGH: return 2'd0;
      CLS_MEDIUM: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      wrr_turn  <= '0;
      wrr_count <= '0;
    end else if (accept && wrr_mode && (grant_class != CLS_ADMIN)
                 && (grant_class != CLS_URGENT)) begin
      logic [7:0] used;
      used = (class_turn(grant_class) == wrr_turn) ? wrr_count : 8'd0;
      if (used == class_weight(grant_class)) begin
        wrr_turn  <= wrr_after(class_turn(grant_class));
        wrr_count <= '0;
      end else begin
        wrr_turn  <= class_turn(grant_class);
        wrr_count <= used + 8'd1;
      end
    end
  end

endmodule
