// Arbiter and fetch at the formal size, against host memory that holds the SQEs the host
// wrote and a command unit that takes them at its own pace.
module unv_fetch_deliver_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NQ-1:0]      host_push,      // the host writes one SQE and rings the tail
    input logic [NQ-1:0][2:0] credit_in,
    input logic [   2:0]      burst_in,
    input logic               base_ready_in,
    input logic               rd_ready_in,
    input logic               rsp_valid_in,
    input logic [   1:0]      rsp_tag_in,
    input logic               rsp_err_in,
    input logic               sqe_ready_in,
    input logic               ctx_free_in,
    input logic               evt_ready_in
);

  localparam int unsigned Contexts = 8;
  localparam int unsigned Tags = 4;

  unv_ctrl_if ctrl ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_grant_if grant ();
  unv_qbase_if sq_base ();
  unv_rd_if #(.TAG_W(FTAG_W)) rd ();
  unv_sqe_if sqe ();
  unv_event_if evt ();

  unv_arb #(
      .NQ       (NQ),
      .NUM_CTX  (Contexts),
      .NUM_TAGS (Tags),
      .LAND_SQES(4),
      .WRR_EN   (1'b0)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (ctrl.unit),
      .fwcfg (fwcfg.unit),
      .qstate(qstate.reader),
      .grant (grant.arb)
  );

  unv_fetch #(
      .NQ       (NQ),
      .NUM_CTX  (Contexts),
      .NUM_TAGS (Tags),
      .LAND_SQES(4)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ep_max_read_req(3'd5),
      .ctrl           (ctrl.fetch),
      .fwcfg          (fwcfg.unit),
      .qstate         (qstate.fetch),
      .grant          (grant.fetch),
      .sq_base        (sq_base.client),
      .rd             (rd.client),
      .sqe            (sqe.fetch),
      .evt            (evt.src)
  );

  // CONTROLLER RUNNING
  assign ctrl.run = 1'b1;
  assign ctrl.quiesce = 1'b0;
  assign ctrl.ftl_discard = 1'b0;
  assign ctrl.clear_next = 1'b0;
  assign ctrl.clear_start_next = 1'b0;
  assign ctrl.clear_func_next = 1'b0;
  assign ctrl.gen = '0;
  assign ctrl.iosqes = 4'd6;
  assign ctrl.iocqes = 4'd4;
  assign ctrl.ams = '0;
  assign ctrl.shutdown = 1'b0;
  assign fwcfg.arb_burst = burst_in;
  assign fwcfg.arb_lpw = '0;
  assign fwcfg.arb_mpw = '0;
  assign fwcfg.arb_hpw = '0;
  assign fwcfg.mdts = '0;
  assign fwcfg.coal_thr = '0;
  assign fwcfg.coal_time = '0;
  assign fwcfg.coal_dis = '0;
  assign fwcfg.wr_quota = '0;
  assign fwcfg.rd_quota = '0;
  assign fwcfg.ns = '0;

  // QUEUES
  // SQ s has 3 or 4 entries at page s + 1, so the host can write two SQEs before the first
  // is delivered. SQs 1 and 2 share CQ 1, and the CQ credit is any value the environment
  // picks.
  logic [NQ-1:0][QSZ_W-1:0] tail;
  logic [NQ-1:0][      3:0] lap;  // flips at every write of the slot
  logic [NQ-1:0][      3:0] waiting;  // written and not yet delivered

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      qstate.sq_valid[s] = 1'b1;
      qstate.sq_size[s] = QSZ_W'(2 + s % 2);
      qstate.sq_cqid[s] = QID_W'((s == 2) ? 1 : s);
      qstate.sq_prio[s] = '0;
      qstate.cq_valid[s] = 1'b1;
      qstate.cq_head[s] = '0;
      qstate.cq_size[s] = QSZ_W'(3);
      qstate.cq_ien[s] = 1'b0;
      qstate.cq_vector[s] = '0;
      qstate.cq_credit[s] = QSZ_W'(credit_in[s]);
      qstate.cq_tail[s] = '0;
      qstate.cq_phase[s] = 1'b1;
      qstate.sq_busy[s] = 1'b0;
    end
    qstate.sq_tail = tail;
  end

  // The host rings the tail one entry at a time and never fills the slot before the
  // delivered head.
  logic sqe_fire;
  logic [2:0] sqe_sq;
  logic [1:0] sqe_slot;

  assign sqe_fire = sqe.valid && sqe.ready;
  assign sqe_sq   = sqe.sqid[2:0];
  assign sqe_slot = qstate.sq_head[sqe_sq][1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      lap <= '0;
      waiting <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        logic [QSZ_W-1:0] next;
        next = (tail[s] == qstate.sq_size[s]) ? '0 : tail[s] + 1'b1;
        if (host_push[s] && next != qstate.sq_head[s]) begin
          tail[s] <= next;
          lap[s][tail[s][1:0]] <= !lap[s][tail[s][1:0]];
          waiting[s][tail[s][1:0]] <= 1'b1;
        end
      end
      if (sqe_fire && int'(sqe_sq) < NQ) begin
        waiting[sqe_sq][sqe_slot] <= 1'b0;
      end
    end
  end

  // BASE ADDRESSES
  logic [2:0] base_qid_q;

  assign sq_base.req_ready = base_ready_in;
  assign sq_base.rsp_base  = {48'h0, 1'b0, base_qid_q + 3'd1, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_base.rsp_valid <= 1'b0;
    end else begin
      sq_base.rsp_valid <= sq_base.req_valid && sq_base.req_ready;
    end
    base_qid_q <= sq_base.req_qid[2:0];
  end

  // HOST MEMORY
  // Each tag returns its beats in address order. The first half of an SQE carries a CID made
  // of the slot's lap, the SQ and the slot, as the host last wrote it.
  logic [   Tags-1:0][        7:0] beats_left;
  logic [   Tags-1:0][HADDR_W-1:0] beat_addr;
  logic [HADDR_W-1:0]              rsp_addr;
  logic [        2:0]              rsp_sq;
  logic [        1:0]              rsp_slot;
  logic [       15:0]              rsp_cid;

  assign rsp_addr = beat_addr[rsp_tag_in];
  assign rsp_sq = rsp_addr[14:12] - 3'd1;
  assign rsp_slot = rsp_addr[7:6];
  assign rsp_cid = {10'd0, lap[rsp_sq][rsp_slot], rsp_sq, rsp_slot};
  assign rd.req_ready = rd_ready_in;
  assign rd.rsp_valid = rsp_valid_in && (beats_left[rsp_tag_in] != '0);
  assign rd.rsp_tag = FTAG_W'(rsp_tag_in);
  assign rd.rsp_data = rsp_addr[5] ? '0 : {224'h0, rsp_cid, 16'h0};
  assign rd.rsp_last = (beats_left[rsp_tag_in] == 8'd1);
  assign rd.rsp_err = rsp_err_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else begin
      if (rd.rsp_valid) begin
        beats_left[rsp_tag_in] <= beats_left[rsp_tag_in] - 1'b1;
        beat_addr[rsp_tag_in]  <= rsp_addr + HADDR_W'(32);
      end
      if (rd.req_valid && rd.req_ready) begin
        beats_left[rd.req_tag[1:0]] <= 8'(rd.req_len >> 5);
        beat_addr[rd.req_tag[1:0]]  <= rd.req_addr;
      end
    end
  end

  // COMMAND UNIT
  // A context comes back only for an SQE delivered earlier.
  logic [7:0] held;

  assign sqe.ready = sqe_ready_in;
  assign sqe.ctx_free = ctx_free_in && (held != '0);
  assign evt.ready = evt_ready_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + 8'(sqe_fire) - 8'(sqe.ctx_free);
    end
  end

  // DELIVERED HEADS
  logic [NQ-1:0][QSZ_W-1:0] head;
  logic [NQ-1:0][1:0] delivered;
  logic stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      delivered <= '0;
      stalled <= 1'b0;
    end else begin
      if (sqe_fire && int'(sqe_sq) < NQ) begin
        head[sqe_sq] <= (head[sqe_sq] == qstate.sq_size[sqe_sq]) ? '0 : head[sqe_sq] + 1'b1;
        if (delivered[sqe_sq] != '1) begin
          delivered[sqe_sq] <= delivered[sqe_sq] + 1'b1;
        end
      end
      if ((rd.req_valid && !rd.req_ready) || (sqe.valid && !sqe.ready) ||
          (|beats_left && !rd.rsp_valid)) begin
        stalled <= 1'b1;
      end
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
  // The SQE handed on for an SQ is the one the host last wrote at its delivered head, not
  // yet handed on, and the head moves one slot in the cycle after each delivery and at no
  // other time. The fetch head stays inside the queue.
  logic heads_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int s = 0; s < NQ; s++) begin
      if (qstate.sq_head[s] != head[s] || qstate.sq_fhead[s] > qstate.sq_size[s]) begin
        heads_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (sqe_fire) begin
        a_delivered_from_queue : assert (int'(sqe.sqid) < NQ);
        a_delivered_written :
        assert (sqe_cid(
            sqe.entry
        ) == {10'd0, lap[sqe_sq][sqe_slot], sqe_sq, sqe_slot} && waiting[sqe_sq][sqe_slot]);
      end
      a_heads_follow_delivery : assert (heads_ok);
    end
  end

  // Two SQEs of every SQ handed on, after host memory or the command unit held back
  for (genvar q = 0; q < NQ; q++) begin : g_sq_covers
    always_ff @(posedge clk) begin
      if (rst_n && !initial_cycle) begin
        c_two_delivered : cover (sqe_fire && int'(sqe_sq) == q && delivered[q] == 2'd1 && stalled);
      end
    end
  end

endmodule
