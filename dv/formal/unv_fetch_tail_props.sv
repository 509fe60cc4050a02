// Arbiter and fetch at the formal size against a well-behaved host and bus.
module unv_fetch_tail_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5,
    parameter bit PROMPT = 1'b0  // cover runs: the bus, memory and command unit never stall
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
  // Sizes of 2 to 4 entries, every SQ on CQ 0 with any credit the environment picks.
  logic [NQ-1:0][QSZ_W-1:0] tail;

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      qstate.sq_valid[s] = 1'b1;
      qstate.sq_size[s] = QSZ_W'(1 + s % 3);
      qstate.sq_cqid[s] = '0;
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        logic [QSZ_W-1:0] next;
        next = (tail[s] == qstate.sq_size[s]) ? '0 : tail[s] + 1'b1;
        if (host_push[s] && next != qstate.sq_head[s]) begin
          tail[s] <= next;
        end
      end
    end
  end

  // BASE ADDRESSES
  assign sq_base.req_ready = base_ready_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_base.rsp_valid <= 1'b0;
    end else begin
      sq_base.rsp_valid <= sq_base.req_valid && sq_base.req_ready;
    end
  end

  assign sq_base.rsp_base = 64'h0000_0001_0000_0000;

  // HOST READS
  // Each tag returns its beats in order, with the last flag on the final one.
  logic [Tags-1:0][7:0] beats_left;

  assign rd.req_ready = rd_ready_in;
  assign rd.rsp_valid = rsp_valid_in && (beats_left[rsp_tag_in] != '0);
  assign rd.rsp_tag   = FTAG_W'(rsp_tag_in);
  assign rd.rsp_data  = '0;
  assign rd.rsp_last  = (beats_left[rsp_tag_in] == 8'd1);
  assign rd.rsp_err   = rsp_err_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else begin
      if (rd.rsp_valid) begin
        beats_left[rsp_tag_in] <= beats_left[rsp_tag_in] - 1'b1;
      end
      if (rd.req_valid && rd.req_ready) begin
        beats_left[rd.req_tag[1:0]] <= 8'(rd.req_len >> 5);
      end
    end
  end

  // COMMANDS
  // A context comes back only for an SQE delivered earlier.
  logic [7:0] held;

  assign sqe.ready = sqe_ready_in;
  assign sqe.ctx_free = ctx_free_in && (held != '0);
  assign evt.ready = evt_ready_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + 8'(sqe.valid && sqe.ready) - 8'(sqe.ctx_free);
    end
  end

  // RESET FIRST
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  // A cover run may take every stall out of the environment, and each such trace is also one
  // of the proof's environment.
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
    if (PROMPT) begin
      assume (initial_cycle || rst_n);
      assume (base_ready_in && rd_ready_in && rsp_valid_in && !rsp_err_in && sqe_ready_in &&
              ctx_free_in && evt_ready_in);
    end
  end

  // PROPERTY
  // No SQ slot is fetched past the written tail: seen from the delivered head, the fetch
  // head never passes the tail.
  function automatic logic [QSZ_W-1:0] ring_distance(
      input logic [QSZ_W-1:0] from, input logic [QSZ_W-1:0] to, input logic [QSZ_W-1:0] size);
    return (to >= from) ? to - from : to + size + 1'b1 - from;
  endfunction

  logic tail_ok;

  always_comb begin
    tail_ok = 1'b1;
    for (int s = 0; s < NQ; s++) begin
      if (ring_distance(
              qstate.sq_head[s], qstate.sq_fhead[s], qstate.sq_size[s]
          ) > ring_distance(
              qstate.sq_head[s], tail[s], qstate.sq_size[s]
          )) begin
        tail_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_fetch_within_tail : assert (tail_ok);
    end
  end

  // COVERS
  // SQ 1 has three slots. Its fetch head catches up with the written tail, and after the host
  // writes more, fetching goes on across the old tail.
  logic [QSZ_W-1:0] fhead_q;
  logic             caught_up;
  logic             advance;

  assign advance = qstate.sq_fhead[1] != fhead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fhead_q   <= '0;
      caught_up <= 1'b0;
    end else begin
      fhead_q <= qstate.sq_fhead[1];
      if (advance && qstate.sq_fhead[1] == tail[1]) begin
        caught_up <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_fetch_up_to_tail : cover (advance && qstate.sq_fhead[1] == tail[1]);
      c_fetch_across_tail : cover (advance && caught_up);
    end
  end

endmodule
