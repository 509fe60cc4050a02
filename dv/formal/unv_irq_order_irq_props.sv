// Interrupt unit sending MSI-X messages only for the events it took.
module unv_irq_order_irq_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5
) (
    input logic          clk,
    input logic          rst_n,
    input logic          event_valid_in,
    input logic [   2:0] event_cqid_in,
    input logic [   2:0] event_vector_in,
    input logic          event_ien_in,
    input logic          message_ready_in,
    input logic          table_in,          // the host writes one MSI-X table entry
    input logic [   2:0] table_vec_in,
    input logic          table_upper_in,
    input logic          table_mask_in,
    input logic [  15:0] table_data_in,
    input logic          fmask_in,
    input logic [NQ-1:0] coal_dis_in,
    input logic [   1:0] coal_thr_in
);

  localparam logic [HADDR_W-1:0] MessageBase = 64'h0000_0100_0000_0000;

  unv_ctrl_if ctrl ();
  unv_fwcfg_if #(.NQ(NQ)) fwcfg ();
  unv_qstate_if #(.NQ(NQ)) qstate ();
  unv_msix_if msix ();
  unv_irqev_if irqev ();
  unv_hwr_if irq_wr ();

  logic intx;

  unv_irq #(
      .NQ(NQ)
  ) u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl.unit),
      .fwcfg        (fwcfg.unit),
      .qstate       (qstate.reader),
      .msix         (msix.irq),
      .irqev        (irqev.irq),
      .irq_wr       (irq_wr.client),
      .ep_msix_en   (1'b1),
      .ep_msix_fmask(fmask_in),
      .ep_msi_en    (1'b0),
      .ep_msi_addr  ('0),
      .ep_msi_data  ('0),
      .ep_msi_mme   ('0),
      .ep_intx      (intx)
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
  assign fwcfg.arb_burst = '0;
  assign fwcfg.arb_lpw = '0;
  assign fwcfg.arb_mpw = '0;
  assign fwcfg.arb_hpw = '0;
  assign fwcfg.mdts = '0;
  assign fwcfg.coal_thr = 8'(coal_thr_in);
  assign fwcfg.coal_time = 8'd1;
  assign fwcfg.coal_dis = coal_dis_in;
  assign fwcfg.wr_quota = '0;
  assign fwcfg.rd_quota = '0;
  assign fwcfg.ns = '0;

  // QUEUE STATE
  // Read only for INTx, which is off with MSI-X enabled.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qstate.sq_valid[q] = 1'b1;
      qstate.sq_tail[q] = '0;
      qstate.sq_size[q] = QSZ_W'(3);
      qstate.sq_cqid[q] = QID_W'(q);
      qstate.sq_prio[q] = '0;
      qstate.cq_valid[q] = 1'b1;
      qstate.cq_size[q] = QSZ_W'(1 + q % 2);
      qstate.cq_ien[q] = 1'b1;
      qstate.cq_vector[q] = '0;
      qstate.sq_fhead[q] = '0;
      qstate.sq_head[q] = '0;
      qstate.cq_head[q] = '0;
      qstate.cq_tail[q] = '0;
      qstate.cq_phase[q] = 1'b1;
      qstate.cq_credit[q] = '0;
      qstate.sq_busy[q] = 1'b0;
    end
    qstate.grant_valid = 1'b0;
    qstate.grant_sqid  = '0;
    qstate.grant_cqid  = '0;
    qstate.grant_count = '0;
  end

  // EVENTS
  // Any CQ, vector and interrupt enable, offered and withdrawn at will. The completion
  // harness proves per vector that no event is offered ahead of its CQE.
  logic event_take;

  assign irqev.valid = event_valid_in;
  assign irqev.cqid = QID_W'(event_cqid_in);
  assign irqev.vector = VEC_W'(event_vector_in);
  assign irqev.ien = event_ien_in;
  assign event_take = irqev.valid && irqev.ready;

  // MSI-X TABLE WRITES
  // Entry v gets message address MessageBase + 16v, and its vector control is written only
  // after its address, as a host driver does.
  logic [NQ-1:0] address_set;

  assign msix.req_valid = table_in && int'(table_vec_in) < NQ &&
      (!table_upper_in || address_set[table_vec_in]);
  assign msix.req_write = 1'b1;
  assign msix.req_pba = 1'b0;
  assign msix.req_offset = {5'd0, table_vec_in, table_upper_in, 3'd0};
  assign msix.req_wdata = table_upper_in ? {31'd0, table_mask_in, 16'd0, table_data_in} :
      MessageBase + HADDR_W'({table_vec_in, 4'h0});
  assign msix.req_wstrb = '1;
  assign msix.intm = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_set <= '0;
    end else if (msix.req_valid && msix.req_ready && !table_upper_in) begin
      address_set[table_vec_in] <= 1'b1;
    end
  end

  // MESSAGES
  logic       message_take;
  logic       message_known;
  logic [2:0] message_vector;

  assign irq_wr.ready = message_ready_in;
  assign irq_wr.beat_done = 1'b0;
  assign message_take = irq_wr.valid && irq_wr.ready;
  assign message_known = irq_wr.addr[HADDR_W-1:8] == MessageBase[HADDR_W-1:8] &&
      irq_wr.addr[3:0] == '0 && int'(irq_wr.addr[7:4]) < NQ;
  assign message_vector = irq_wr.addr[6:4];

  // CREDIT BY VECTOR
  // Events taken less messages taken, saturating. Saturation only undercounts, and no more
  // than seven messages of a vector can be on their way inside the unit.
  localparam int unsigned CreditW = 4;

  logic [NQ-1:0][CreditW-1:0] credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      for (int v = 0; v < NQ; v++) begin
        logic gain;
        logic spend;
        gain  = event_take && int'(irqev.vector) == v && credit[v] != '1;
        spend = message_take && message_known && int'(message_vector) == v && credit[v] != '0;
        credit[v] <= credit[v] + CreditW'(gain) - CreditW'(spend);
      end
    end
  end

  logic vector_one_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_one_sent <= 1'b0;
    end else if (message_take && message_known && message_vector == 3'd1) begin
      vector_one_sent <= 1'b1;
    end
  end

  // ENVIRONMENT
  logic initial_cycle = 1'b1;
  logic [NQ-1:0] coal_dis_q;
  logic [1:0] coal_thr_q;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    coal_dis_q <= coal_dis_in;
    coal_thr_q <= coal_thr_in;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end else begin
      assume (coal_dis_in == coal_dis_q && coal_thr_in == coal_thr_q);
    end
  end

  // UNIT STATE
  // Read only by the induction invariants below.
  localparam int unsigned OutDepth = 4;
  localparam logic [2:0] TableIdle = 3'd0;
  localparam logic [2:0] TableWrite = 3'd3;

  function automatic logic [HADDR_W-1:0] entry_address(input int unsigned vector);
    return MessageBase + HADDR_W'(vector * 16);
  endfunction

  logic [        2:0]              table_state;
  logic [        2:0]              table_vector;
  logic                            table_upper;
  logic                            table_ok_state;
  logic [     NQ-1:0]              table_ram_ok;
  logic                            out_ok;
  logic [     NQ-1:0][CreditW-1:0] held;  // messages of each vector on their way in the unit
  logic [     NQ-1:0]              address_ok;
  logic [     NQ-1:0]              pick_ok;
  logic [     NQ-1:0]              credit_ok;
  logic [HADDR_W-1:0]              table_entry;  // address of the vector the table access names
  logic [HADDR_W-1:0]              send_entry;  // address of the vector in the send stage

  assign table_state  = u_irq.mx_state_q;
  assign table_vector = u_irq.mx_vec;
  assign table_upper  = u_irq.mx_upper;
  assign table_entry  = entry_address(int'(table_vector));
  assign send_entry   = entry_address(int'(u_irq.s1_vec_q));

  always_comb begin
    for (int v = 0; v < NQ; v++) begin
      table_ram_ok[v] = !u_irq.addr_written_q[v] ||
          u_irq.u_addr_ram.g_array.mem[v] == entry_address(v);
    end

    // A table access in flight is a write of a programmed vector, all bytes, and the address
    // word carries the entry's address
    table_ok_state = table_state == TableIdle ||
        (u_irq.mx_write_q && int'(table_vector) < NQ && u_irq.mx_wstrb_q == '1 &&
         table_state <= TableWrite);
    if (table_state != TableIdle && !table_upper) begin
      if (table_state != TableWrite && u_irq.mx_wdata_q != table_entry) begin
        table_ok_state = 1'b0;
      end
      if (table_state == TableWrite && u_irq.mx_word_q != table_entry) begin
        table_ok_state = 1'b0;
      end
    end
    if (table_state != TableIdle && table_upper && !u_irq.addr_written_q[table_vector]) begin
      table_ok_state = 1'b0;
    end

    out_ok = int'(u_irq.out_count_q) + int'(u_irq.s1_valid_q) <= OutDepth &&
        u_irq.out_wr_ptr_q == 2'(u_irq.out_rd_ptr_q + 2'(u_irq.out_count_q)) &&
        (!u_irq.irqev_ready_q || int'(u_irq.out_count_q) + int'(u_irq.s1_valid_q) < OutDepth) &&
        (u_irq.out_count_q == '0 || u_irq.out_head_q == u_irq.out_mem[u_irq.out_rd_ptr_q]);
    held = '0;
    for (int v = 0; v < NQ; v++) begin
      held[v] = CreditW'(u_irq.pending_q[v]) + CreditW'(u_irq.armed_q[v]) +
          CreditW'(u_irq.s1_valid_q && int'(u_irq.s1_vec_q) == v);
    end
    for (int v = 0; v < NQ; v++) begin
      address_ok[v] = !address_set[v] || u_irq.addr_written_q[v] ||
          (int'(table_vector) == v && !table_upper &&
           (table_state != TableIdle || u_irq.addr_write_q));
      pick_ok[v] = u_irq.pick_select_q[v] == (int'(u_irq.pick_vec_q) == v);
    end
    for (int i = 0; i < OutDepth; i++) begin
      logic [HADDR_W-1:0] addr;
      addr = u_irq.out_mem[2'(u_irq.out_rd_ptr_q+2'(i))].addr;
      if (i < int'(u_irq.out_count_q)) begin
        if (addr[HADDR_W-1:8] != MessageBase[HADDR_W-1:8] || addr[3:0] != '0 ||
            int'(addr[7:4]) >= NQ) begin
          out_ok = 1'b0;
        end
        for (int v = 0; v < NQ; v++) begin
          if (int'(addr[7:4]) == v) begin
            held[v] = held[v] + 1'b1;
          end
        end
      end
    end
    for (int v = 0; v < NQ; v++) begin
      credit_ok[v] = held[v] <= credit[v];
    end
  end

  // PROPERTIES
  // Every message goes to a programmed entry, and vector v has fewer messages taken by the
  // host DMA than events taken from the completion unit. The host DMA harness assumes the
  // message shape.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (irq_wr.valid) begin
        a_message_known : assert (message_known && irq_wr.len == 5'd4);
        a_message_after_event : assert (!message_known || credit[message_vector] != '0);
      end

      // Induction invariants: the table holds the programmed addresses, a vector is unmasked
      // only once its address is written, the send stage and output queue carry those
      // addresses, and no vector holds more messages than its credit
      h_table_ram : assert (table_ram_ok == '1);
      h_table_access : assert (table_ok_state);
      h_address_written :
      assert (!u_irq.addr_write_q ||
              (!table_upper && int'(table_vector) < NQ &&
               u_irq.u_addr_ram.g_array.mem[table_vector] == table_entry));
      h_address_set : assert (address_ok == '1);
      h_unmasked : assert ((u_irq.mask_q | u_irq.addr_written_q) == '1);
      h_pick : assert (pick_ok == '1);
      h_credit : assert (credit_ok == '1);
      h_unmask_write :
      assert (!u_irq.mask_write_q ||
              (table_upper && int'(table_vector) < NQ &&
               (u_irq.mx_word_q[32] || u_irq.addr_written_q[table_vector])));
      h_send_stage :
      assert (!u_irq.s1_valid_q ||
              (!u_irq.s1_msi_q && int'(u_irq.s1_vec_q) < NQ &&
               u_irq.addr_written_q[u_irq.s1_vec_q] &&
               u_irq.addr_rdata == send_entry));
      h_output_queue : assert (out_ok);

      c_message_held : cover (irq_wr.valid && !irq_wr.ready);
      c_shared_vector : cover (message_take && message_vector == 3'd1 && vector_one_sent);
    end
  end

  logic unused;
  assign unused = ^{intx, msix.rsp_valid, msix.rsp_rdata, irq_wr.data};

endmodule
