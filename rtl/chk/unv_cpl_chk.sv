// Handshake, slot and ordering checks of the completion unit.
module unv_cpl_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ   = 129,
    parameter int unsigned CtxW = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          take,            // a CQ slot is taken this cycle
    input logic [  QID_W-1:0]            take_cq,
    input logic [  QSZ_W-1:0]            take_tail_next,
    input logic                          take_phase,
    input logic [     NQ-1:0][QSZ_W-1:0] cq_head,
    input logic [     NQ-1:0][QSZ_W-1:0] cq_tail,
    input logic [     NQ-1:0]            cq_phase,
    input logic [     NQ-1:0]            cq_valid,
    input logic                          cqe_valid,
    input logic                          cqe_ready,
    input logic [HADDR_W-1:0]            cqe_addr,
    input logic [      127:0]            cqe_data,
    input logic                          irq_valid,
    input logic                          irq_ready,
    input logic [  QID_W-1:0]            irq_cqid,
    input logic                          base_valid,
    input logic                          base_ready,
    input logic [  QID_W-1:0]            base_qid,
    input logic                          done_valid,
    input logic                          cpl_ready,
    input logic                          slot_valid,      // stage 2 holds a completion
    input logic [   CtxW-1:0]            slot_list_tail,  // its CQ's list tail as read early
    input logic [   CtxW-1:0]            list_tail_now,
    input logic                          grant_valid,
    input logic [  QID_W-1:0]            grant_sqid,
    input logic [  QID_W-1:0]            grant_cqid,
    input logic [     NQ-1:0][QID_W-1:0] sq_cqid,
    input logic [     NQ-1:0][QSZ_W-1:0] cq_size,
    input logic [     NQ-1:0]            created,         // CQ valid from this cycle
    input logic [     NQ-1:0][QSZ_W-1:0] seen_head,       // heads the credits count
    input logic [     NQ-1:0][  QSZ_W:0] balance,         // signed credits
    input logic [     NQ-1:0]            step_hot,        // CQ whose head is counted
    input logic                          step_valid,      // slots freed being worked out
    input logic [  QSZ_W-1:0]            step,
    input logic [  QSZ_W-1:0]            step_size,
    input logic                          cpl_take,        // a completion request is taken
    input logic                          park,            // a new completion joins a wait list
    input logic                          resume_take,     // a resumed completion takes a slot
    input logic                          beat_done,       // a CQE beat has left
    input logic                          busy,
    input logic [        3:0]            beats_owed       // CQEs dma took whose beat is owed
);

  logic active;
  assign active = rst_n && !clear;

  // WAIT LIST TAIL
  a_list_tail_early :
  assert property (@(posedge clk) disable iff (!active)
      slot_valid |-> slot_list_tail == list_tail_now)
  else $error("list tail read early as %0d, now %0d", slot_list_tail, list_tail_now);

  // GRANTS
  // The credits take the grant's CQ from fetch instead of looking it up
  a_grant_cq :
  assert property (@(posedge clk) disable iff (!active)
      grant_valid && (int'(grant_sqid) < NQ) |-> grant_cqid == sq_cqid[grant_sqid])
  else $error("grant of SQ %0d names CQ %0d", grant_sqid, grant_cqid);

  // HANDSHAKES
  a_cqe_hold :
  assert property (@(posedge clk) disable iff (!active)
      cqe_valid && !cqe_ready |=> cqe_valid && $stable(
      cqe_addr
  ) && $stable(
      cqe_data
  ))
  else $error("CQE write dropped or changed before it was taken");

  a_irq_hold :
  assert property (@(posedge clk) disable iff (!active)
      irq_valid && !irq_ready |=> irq_valid && $stable(
      irq_cqid
  ))
  else $error("interrupt event dropped or changed before it was taken");

  a_base_hold :
  assert property (@(posedge clk) disable iff (!active)
      base_valid && !base_ready |=> base_valid && $stable(
      base_qid
  ))
  else $error("CQ base request dropped or changed before it was taken");

  a_done_after_accept :
  assert property (@(posedge clk) disable iff (!active) done_valid |-> $past(
      cqe_valid && cqe_ready
  ))
  else $error("context done without its CQE accepted");

  // CLEAR
  a_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !cpl_ready && !cqe_valid && !irq_valid && !done_valid && !base_valid)
  else $error("completion unit accepted or issued during clear");

  a_ready_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(clear) |-> cpl_ready)
  else $error("completion port not ready in the first cycle after a clear");

  // SLOTS
  // The slot taken never makes the tail meet the host's head, so no CQE lands on it.
  a_not_head_slot :
  assert property (@(posedge clk) disable iff (!active) take |-> take_tail_next != cq_head[take_cq])
  else $error("CQ %0d slot taken with the tail meeting the head", take_cq);

  logic             take_q;
  logic             created_q;
  logic [QID_W-1:0] take_cq_q;
  logic [QSZ_W-1:0] tail_next_q;
  logic             phase_q;

  always_ff @(posedge clk) begin
    take_q      <= active && take;
    created_q   <= cq_valid[take_cq];
    take_cq_q   <= take_cq;
    tail_next_q <= take_tail_next;
    phase_q     <= take_phase;
  end

  a_tail_advance :
  assert property (@(posedge clk) disable iff (!active)
      take_q && created_q |-> cq_tail[take_cq_q] == tail_next_q)
  else $error("CQ tail did not advance to the slot after the one taken");

  a_phase_on_wrap :
  assert property (@(posedge clk) disable iff (!active)
      take_q && created_q |-> cq_phase[take_cq_q] == ((tail_next_q == '0) ? !phase_q : phase_q))
  else $error("CQ phase did not flip exactly on wrap");

  // INTERRUPT ORDER
  // Every interrupt event follows the acceptance of its own CQE.
  int unsigned cqe_count;
  int unsigned irq_count;

  always_ff @(posedge clk) begin
    if (!active) begin
      cqe_count <= 0;
      irq_count <= 0;
    end else begin
      cqe_count <= cqe_count + ((cqe_valid && cqe_ready) ? 1 : 0);
      irq_count <= irq_count + ((irq_valid && irq_ready) ? 1 : 0);
    end
  end

  a_irq_after_cqe :
  assert property (@(posedge clk) disable iff (!active) irq_valid |-> irq_count < cqe_count)
  else $error("interrupt event raised before its CQE was accepted");

  // CREDIT HEAD STEPS
  a_step_one_hot :
  assert property (@(posedge clk) disable iff (!active) $onehot0(step_hot))
  else $error("more than one CQ head counted in a cycle");

  a_step_in_ring :
  assert property (@(posedge clk) disable iff (!active) step_valid |-> step <= step_size)
  else $error("head step of %0d slots on a ring of %0d", step, step_size + 1);

  // Every CQ head is counted within NQ + 2 cycles of its last change
  int unsigned quiet;
  logic [NQ-1:0][QSZ_W-1:0] head_q;
  logic heads_still;

  assign heads_still = (cq_head == head_q) && (created == '0);

  always_ff @(posedge clk) begin
    head_q <= cq_head;
    if (!active || !heads_still) begin
      quiet <= 0;
    end else if (quiet < NQ + 2) begin
      quiet <= quiet + 1;
    end
  end

  a_heads_counted :
  assert property (@(posedge clk) disable iff (!active)
      (quiet >= NQ + 2) && heads_still |-> seen_head == cq_head)
  else $error("a CQ head is still uncounted %0d cycles after the last change", quiet);

  // CREDIT
  // A credit above the CQ's free slots would let a CQE reach the head. The size of a CQ
  // never created holds no value, so only CQs created since the clear are checked.
  logic [NQ-1:0] sized;
  logic [NQ-1:0] over;

  always_ff @(posedge clk) begin
    if (!active) begin
      sized <= '0;
    end else begin
      sized <= sized | created;
    end
  end

  always_comb begin
    for (int c = 0; c < NQ; c++) begin
      over[c] = sized[c] && !created[c] && !balance[c][QSZ_W] &&
          (balance[c][QSZ_W-1:0] > cq_size[c]);
    end
  end

  a_credit_in_ring :
  assert property (@(posedge clk) disable iff (!active) over == '0)
  else $error("credit above the CQ size, CQs %b", over);

  // TAKEN COMPLETIONS
  // Counted from the take until the CQE beat leaves, except while in a wait list
  int unsigned owed;

  always_ff @(posedge clk) begin
    if (!active) begin
      owed <= 0;
    end else begin
      owed <= owed + (cpl_take ? 1 : 0) + (resume_take ? 1 : 0) - (park ? 1 : 0)
          - (beat_done ? 1 : 0);
    end
  end

  a_busy_covers :
  assert property (@(posedge clk) disable iff (!active) owed != 0 |-> busy)
  else $error("%0d taken completions without their CQE beat, not shown as busy", owed);

  a_beats_owed_room :
  assert property (@(posedge clk) disable iff (!active) cqe_valid && cqe_ready |-> beats_owed != '1)
  else $error("more CQEs taken by dma without their beat than the count holds");

endmodule
