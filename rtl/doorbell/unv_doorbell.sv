// Doorbell capture and checks, and the queue context of every queue pair.
module unv_doorbell
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input logic                  clk,
    input logic                  rst_n,
          unv_ctrl_if.unit       ctrl,
          unv_db_if.doorbell     db,
          unv_qcfg_if.doorbell   qcfg,
          unv_qstate_if.doorbell qstate,
          unv_qbase_if.doorbell  sq_base,
          unv_qbase_if.doorbell  cq_base,
          unv_event_if.src       evt
);

  localparam int unsigned QindexWidth = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned EventPtrWidth = $clog2(EventDepth);

  typedef struct packed {
    unv_evt_e         kind;
    logic [QID_W-1:0] qid;
    logic [31:0]      data;
  } event_t;

  function automatic logic [QindexWidth-1:0] qindex(input logic [QID_W-1:0] qid);
    return (int'(qid) < NQ) ? QindexWidth'(qid) : '0;
  endfunction

  // Lookups by a one-hot queue select, an AND-OR tree that reads zero past the last queue
  function automatic logic queue_bit(input logic [NQ-1:0] bits, input logic [NQ-1:0] select);
    return |(bits & select);
  endfunction

  function automatic logic [QSZ_W-1:0] queue_word(input logic [NQ-1:0][QSZ_W-1:0] words,
                                                  input logic [NQ-1:0] select);
    logic [QSZ_W-1:0] result;
    result = '0;
    for (int q = 0; q < NQ; q++) begin
      result = result | (words[q] & {QSZ_W{select[q]}});
    end
    return result;
  endfunction

  // CLEAR
  logic clear;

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

  // QUEUE CONTEXT FLOPS
  logic [NQ-1:0]            sq_valid_q;
  logic [NQ-1:0][QSZ_W-1:0] sq_tail_q;
  logic [NQ-1:0][QSZ_W-1:0] sq_size_q;
  logic [NQ-1:0][QID_W-1:0] sq_cqid_q;
  logic [NQ-1:0][      1:0] sq_prio_q;
  logic [NQ-1:0]            cq_valid_q;
  logic [NQ-1:0][QSZ_W-1:0] cq_head_q;
  logic [NQ-1:0][QSZ_W-1:0] cq_size_q;
  logic [NQ-1:0]            cq_ien_q;
  logic [NQ-1:0][VEC_W-1:0] cq_vector_q;

  assign qstate.sq_valid  = sq_valid_q;
  assign qstate.sq_tail   = sq_tail_q;
  assign qstate.sq_size   = sq_size_q;
  assign qstate.sq_cqid   = sq_cqid_q;
  assign qstate.sq_prio   = sq_prio_q;
  assign qstate.cq_valid  = cq_valid_q;
  assign qstate.cq_head   = cq_head_q;
  assign qstate.cq_size   = cq_size_q;
  assign qstate.cq_ien    = cq_ien_q;
  assign qstate.cq_vector = cq_vector_q;

  // QUEUE CONFIGURATION
  // An accepted command is applied the next cycle. The base RAM it writes is kept
  // free of reads in that cycle by dropping the read port ready one cycle ahead.
  logic                   qcfg_ready_q;
  logic                   qcfg_fire;
  logic                   cfg_valid_q;
  unv_qop_e               cfg_op_q;
  logic     [  QID_W-1:0] cfg_qid_q;
  logic     [HADDR_W-1:0] cfg_base_q;
  logic     [  QSZ_W-1:0] cfg_qsize_q;
  logic     [  QID_W-1:0] cfg_cqid_q;
  logic     [        1:0] cfg_prio_q;
  logic     [  VEC_W-1:0] cfg_vector_q;
  logic                   cfg_ien_q;
  logic                   cfg_in_range;
  logic                   cfg_sq_write;
  logic                   cfg_cq_write;

  assign qcfg.ready = qcfg_ready_q;
  assign qcfg_fire  = qcfg.valid && qcfg.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qcfg_ready_q <= 1'b0;
      cfg_valid_q  <= 1'b0;
    end else begin
      qcfg_ready_q <= !ctrl.clear_next && !qcfg_fire;
      cfg_valid_q  <= qcfg_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (qcfg_fire) begin
      cfg_op_q     <= qcfg.op;
      cfg_qid_q    <= qcfg.qid;
      cfg_base_q   <= qcfg.base;
      cfg_qsize_q  <= qcfg.qsize;
      cfg_cqid_q   <= qcfg.cqid;
      cfg_prio_q   <= qcfg.prio;
      cfg_vector_q <= qcfg.vector;
      cfg_ien_q    <= qcfg.ien;
    end
  end

  assign cfg_in_range = cfg_valid_q && (int'(cfg_qid_q) < NQ);
  assign cfg_sq_write = cfg_in_range && (cfg_op_q == QOP_CREATE_SQ);
  assign cfg_cq_write = cfg_in_range && (cfg_op_q == QOP_CREATE_CQ);

  // The command is also decoded to one-hot queue strobes as it is taken, so that its queue ID
  // reaches the pointer and field registers through no decode when it is applied
  logic [NQ-1:0] cfg_sq_create_q;
  logic [NQ-1:0] cfg_cq_create_q;
  logic [NQ-1:0] cfg_sq_delete_q;
  logic [NQ-1:0] cfg_cq_delete_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_sq_create_q <= '0;
      cfg_cq_create_q <= '0;
      cfg_sq_delete_q <= '0;
      cfg_cq_delete_q <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        logic hit;
        hit = qcfg_fire && (int'(qcfg.qid) == q);
        cfg_sq_create_q[q] <= hit && (qcfg.op == QOP_CREATE_SQ);
        cfg_cq_create_q[q] <= hit && (qcfg.op == QOP_CREATE_CQ);
        cfg_sq_delete_q[q] <= hit && (qcfg.op == QOP_DELETE_SQ);
        cfg_cq_delete_q[q] <= hit && (qcfg.op == QOP_DELETE_CQ);
      end
    end
  end

  // BASE ADDRESS RAMS
  logic               sq_rd_ready_q;
  logic               cq_rd_ready_q;
  logic               sq_rd_fire;
  logic               cq_rd_fire;
  logic               sq_rd_hit;
  logic               cq_rd_hit;
  logic [        1:0] sq_rd_pipe_q;
  logic [        1:0] cq_rd_pipe_q;
  logic               sq_rd_zero_q;
  logic               cq_rd_zero_q;
  logic [HADDR_W-1:0] sq_ram_rdata;
  logic [HADDR_W-1:0] cq_ram_rdata;
  logic [HADDR_W-1:0] sq_rsp_base_q;
  logic [HADDR_W-1:0] cq_rsp_base_q;

  assign sq_base.req_ready = sq_rd_ready_q;
  assign cq_base.req_ready = cq_rd_ready_q;
  assign sq_rd_fire = sq_base.req_valid && sq_base.req_ready;
  assign cq_rd_fire = cq_base.req_valid && cq_base.req_ready;
  assign sq_rd_hit = sq_rd_fire && (int'(sq_base.req_qid) < NQ);
  assign cq_rd_hit = cq_rd_fire && (int'(cq_base.req_qid) < NQ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_rd_ready_q <= 1'b0;
      cq_rd_ready_q <= 1'b0;
      sq_rd_pipe_q  <= '0;
      cq_rd_pipe_q  <= '0;
    end else begin
      sq_rd_ready_q <= !ctrl.clear_next && !(qcfg_fire && (qcfg.op == QOP_CREATE_SQ));
      cq_rd_ready_q <= !ctrl.clear_next && !(qcfg_fire && (qcfg.op == QOP_CREATE_CQ));
      sq_rd_pipe_q  <= {sq_rd_pipe_q[0], sq_rd_fire};
      cq_rd_pipe_q  <= {cq_rd_pipe_q[0], cq_rd_fire};
    end
  end

  always_ff @(posedge clk) begin
    sq_rd_zero_q <= !sq_rd_hit;
    cq_rd_zero_q <= !cq_rd_hit;
    if (sq_rd_pipe_q[0]) begin
      sq_rsp_base_q <= sq_rd_zero_q ? '0 : sq_ram_rdata;
    end
    if (cq_rd_pipe_q[0]) begin
      cq_rsp_base_q <= cq_rd_zero_q ? '0 : cq_ram_rdata;
    end
  end

  assign sq_base.rsp_valid = sq_rd_pipe_q[1];
  assign sq_base.rsp_base  = sq_rsp_base_q;
  assign cq_base.rsp_valid = cq_rd_pipe_q[1];
  assign cq_base.rsp_base  = cq_rsp_base_q;

  unv_ram_sp #(
      .DEPTH(NQ),
      .WIDTH(HADDR_W)
  ) u_sq_base_ram (
      .clk  (clk),
      .ce   (sq_rd_hit || cfg_sq_write),
      .we   (cfg_sq_write),
      .addr (cfg_sq_write ? QindexWidth'(cfg_qid_q) : qindex(sq_base.req_qid)),
      .wdata(cfg_base_q),
      .rdata(sq_ram_rdata)
  );

  unv_ram_sp #(
      .DEPTH(NQ),
      .WIDTH(HADDR_W)
  ) u_cq_base_ram (
      .clk  (clk),
      .ce   (cq_rd_hit || cfg_cq_write),
      .we   (cfg_cq_write),
      .addr (cfg_cq_write ? QindexWidth'(cfg_qid_q) : qindex(cq_base.req_qid)),
      .wdata(cfg_base_q),
      .rdata(cq_ram_rdata)
  );

  // DOORBELL CAPTURE
  logic             db_ready_q;
  logic             db_fire;
  logic             cap_valid_q;
  logic [QID_W-1:0] cap_qid_q;
  logic             cap_is_cq_q;
  logic [QSZ_W-1:0] cap_value_q;
  logic [   NQ-1:0] cap_sq_select_q;  // one-hot queue, all zero past the last queue
  logic [   NQ-1:0] cap_cq_select_q;

  assign db.ready = db_ready_q;
  assign db_fire  = db.valid && db.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= db_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (db_fire) begin
      cap_qid_q   <= db.qid;
      cap_is_cq_q <= db.is_cq;
      cap_value_q <= db.value;
      for (int q = 0; q < NQ; q++) begin
        cap_sq_select_q[q] <= (int'(db.qid) == q) && !db.is_cq;
        cap_cq_select_q[q] <= (int'(db.qid) == q) && db.is_cq;
      end
    end
  end

  // DOORBELL LOOKUP
  // The queue's fields are looked up and registered a cycle before the checks. A pointer write
  // that lands in the lookup cycle is taken from the write stage instead.
  logic             cap_sq_valid;
  logic             cap_cq_valid;
  logic [QSZ_W-1:0] cap_sq_size;
  logic [QSZ_W-1:0] cap_cq_size;
  logic [QSZ_W-1:0] cap_head_stored;
  logic [QSZ_W-1:0] cap_head;
  logic             look_valid_q;
  logic [QID_W-1:0] look_qid_q;
  logic             look_is_cq_q;
  logic [QSZ_W-1:0] look_value_q;
  logic [   NQ-1:0] look_select_q;
  logic             look_exists_q;
  logic             look_queue_valid_q;
  logic [QSZ_W-1:0] look_size_q;
  logic [QSZ_W-1:0] look_head_q;
  logic [QSZ_W-1:0] look_tail_q;

  // Pointer write stage
  logic             upd_sq_q;
  logic             upd_cq_q;
  logic             upd_to_look_q;  // the head written now belongs to the doorbell in lookup
  logic             upd_to_check_q;  // or to the one in the checks
  logic [QSZ_W-1:0] upd_value_q;
  logic [   NQ-1:0] upd_select_q;

  // Separate SQ and CQ selects take the queue type out of the lookups
  assign cap_sq_valid = queue_bit(sq_valid_q, cap_sq_select_q);
  assign cap_cq_valid = queue_bit(cq_valid_q, cap_cq_select_q);
  assign cap_sq_size = queue_word(sq_size_q, cap_sq_select_q);
  assign cap_cq_size = queue_word(cq_size_q, cap_cq_select_q);
  assign cap_head_stored = queue_word(cq_head_q, cap_cq_select_q);
  assign cap_head = upd_to_look_q ? upd_value_q : cap_head_stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= cap_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid_q) begin
      look_qid_q         <= cap_qid_q;
      look_is_cq_q       <= cap_is_cq_q;
      look_value_q       <= cap_value_q;
      look_select_q      <= cap_sq_select_q | cap_cq_select_q;
      look_exists_q      <= int'(cap_qid_q) < NQ;
      look_queue_valid_q <= cap_sq_valid || cap_cq_valid;
      look_size_q        <= cap_sq_size | cap_cq_size;
      look_head_q        <= cap_head;
      look_tail_q        <= queue_word(qstate.cq_tail, cap_cq_select_q);
    end
  end

  // DOORBELL CHECKS
  logic             chk_bad_queue;
  logic             chk_bad_value;
  logic [QSZ_W-1:0] chk_head;
  logic             head_in_range;
  logic             sq_update;
  logic             cq_update;

  // A CQ head doorbell right behind one to the same CQ takes that head from the write stage
  assign chk_head = upd_to_check_q ? upd_value_q : look_head_q;

  // The new CQ head must lie in the circular range from the old head to the tail
  always_comb begin
    if (look_tail_q >= chk_head) begin
      head_in_range = (look_value_q >= chk_head) && (look_value_q <= look_tail_q);
    end else begin
      head_in_range = (look_value_q >= chk_head) || (look_value_q <= look_tail_q);
    end
  end

  assign chk_bad_queue = !look_exists_q || !look_queue_valid_q;
  assign chk_bad_value = (look_value_q > look_size_q) || (look_is_cq_q && !head_in_range);
  assign sq_update = look_valid_q && !chk_bad_queue && !chk_bad_value && !look_is_cq_q;
  assign cq_update = look_valid_q && !chk_bad_queue && !chk_bad_value && look_is_cq_q;

  // CONTEXT UPDATES
  // A checked doorbell is written a cycle later from registers, which keeps the checks off
  // the enables of every pointer. A configuration command and a doorbell write on
  // the same queue in one cycle: the configuration is applied last, so a create always starts
  // from a zero pointer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_sq_q       <= 1'b0;
      upd_cq_q       <= 1'b0;
      upd_to_look_q  <= 1'b0;
      upd_to_check_q <= 1'b0;
    end else begin
      upd_sq_q <= sq_update && !clear;
      upd_cq_q <= cq_update && !clear;
      upd_to_look_q <= cq_update && !clear && db_fire && db.is_cq && (db.qid == look_qid_q);
      upd_to_check_q <= cq_update && !clear && cap_valid_q && cap_is_cq_q &&
          (cap_qid_q == look_qid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid_q) begin
      upd_value_q  <= look_value_q;
      upd_select_q <= look_select_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      cq_valid_q <= '0;
      sq_tail_q  <= '0;
      cq_head_q  <= '0;
    end else if (clear) begin
      sq_valid_q <= '0;
      cq_valid_q <= '0;
      sq_tail_q  <= '0;
      cq_head_q  <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cfg_sq_create_q[q]) begin
          sq_valid_q[q] <= 1'b1;
          sq_tail_q[q]  <= '0;
        end else begin
          if (cfg_sq_delete_q[q]) begin
            sq_valid_q[q] <= 1'b0;
          end
          if (upd_sq_q && upd_select_q[q]) begin
            sq_tail_q[q] <= upd_value_q;
          end
        end

        if (cfg_cq_create_q[q]) begin
          cq_valid_q[q] <= 1'b1;
          cq_head_q[q]  <= '0;
        end else begin
          if (cfg_cq_delete_q[q]) begin
            cq_valid_q[q] <= 1'b0;
          end
          if (upd_cq_q && upd_select_q[q]) begin
            cq_head_q[q] <= upd_value_q;
          end
        end
      end
    end
  end

  // Static fields need no reset, the valid bits guard them
  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (cfg_sq_create_q[q]) begin
        sq_size_q[q] <= cfg_qsize_q;
        sq_cqid_q[q] <= cfg_cqid_q;
        sq_prio_q[q] <= cfg_prio_q;
      end
      if (cfg_cq_create_q[q]) begin
        cq_size_q[q]   <= cfg_qsize_q;
        cq_ien_q[q]    <= cfg_ien_q;
        cq_vector_q[q] <= cfg_vector_q;
      end
    end
  end

  // EVENT FIFO
  event_t                     evt_mem        [EventDepth];
  logic   [EventPtrWidth-1:0] evt_wr_ptr_q;
  logic   [EventPtrWidth-1:0] evt_rd_ptr_q;
  logic   [  EventPtrWidth:0] evt_count_q;
  logic   [  EventPtrWidth:0] evt_count_next;
  logic                       evt_push;
  logic                       evt_push_q;
  logic                       evt_pop;
  logic                       evt_valid_q;
  event_t                     evt_new;
  event_t                     evt_new_q;

  assign evt_push = look_valid_q && (chk_bad_queue || chk_bad_value);
  assign evt_pop  = evt.valid && evt.ready;

  always_comb begin
    evt_new.qid  = look_qid_q;
    evt_new.data = 32'(look_value_q);
    if (chk_bad_queue) begin
      evt_new.kind = EVT_DB_NO_QUEUE;
    end else if (look_is_cq_q) begin
      evt_new.kind = EVT_DB_CQ_HEAD;
    end else begin
      evt_new.kind = EVT_DB_SQ_TAIL;
    end
  end

  assign evt_count_next = evt_count_q + (EventPtrWidth + 1)'(evt_push_q) -
      (EventPtrWidth + 1)'(evt_pop);

  // An event is written a cycle after its check, to keep the checks off the FIFO enables.
  // A doorbell accepted now reaches the FIFO three cycles later, so the ready counts the
  // doorbells in each stage before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_wr_ptr_q <= '0;
      evt_rd_ptr_q <= '0;
      evt_count_q  <= '0;
      db_ready_q   <= 1'b0;
      evt_valid_q  <= 1'b0;
      evt_push_q   <= 1'b0;
    end else if (clear) begin
      evt_wr_ptr_q <= '0;
      evt_rd_ptr_q <= '0;
      evt_count_q  <= '0;
      db_ready_q   <= !ctrl.clear_next;
      evt_valid_q  <= 1'b0;
      evt_push_q   <= 1'b0;
    end else begin
      evt_push_q <= evt_push;
      if (evt_push_q) begin
        evt_wr_ptr_q <= evt_wr_ptr_q + 1'b1;
      end
      if (evt_pop) begin
        evt_rd_ptr_q <= evt_rd_ptr_q + 1'b1;
      end
      evt_count_q <= evt_count_next;
      evt_valid_q <= (evt_count_next != '0) && !ctrl.clear_next;
      db_ready_q  <= !ctrl.clear_next && ((int'(evt_count_next) + int'(look_valid_q)
          + int'(cap_valid_q) + int'(db_fire)) < EventDepth);
    end
  end

  always_ff @(posedge clk) begin
    evt_new_q <= evt_new;
    if (evt_push_q) begin
      evt_mem[evt_wr_ptr_q] <= evt_new_q;
    end
  end

  // The head is a register of its own, loaded from the entry behind the popped one, or from
  // the push when that entry is the one being written
  event_t evt_head_q;
  logic [EventPtrWidth-1:0] evt_next_ptr;
  logic evt_head_new;

  assign evt_next_ptr = evt_rd_ptr_q + 1'b1;
  assign evt_head_new = (evt_count_q == '0) ||
      (evt_pop && (evt_count_q == (EventPtrWidth + 1)'(1)));

  always_ff @(posedge clk) begin
    if (evt_push_q && evt_head_new) begin
      evt_head_q <= evt_new_q;
    end else if (evt_pop) begin
      evt_head_q <= evt_mem[evt_next_ptr];
    end
  end

  assign evt.valid = evt_valid_q;
  assign evt.kind = evt_head_q.kind;
  assign evt.qid = evt_head_q.qid;
  assign evt.data = evt_head_q.data;
  assign evt.data_hi = '0;

endmodule
