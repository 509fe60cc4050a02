// Host DMA issuing CQE and MSI-X writes on the write ID in the order it took them.
module unv_irq_order_dma_props
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 5
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cqe_valid_in,
    input logic [2:0] cqe_page_in,
    input logic [1:0] cqe_slot_in,
    input logic       message_valid_in,
    input logic [2:0] message_vector_in,
    input logic       awready_in,
    input logic       wready_in,
    input logic       bvalid_in,
    input logic       watch_cqe_in,
    input logic       watch_message_in
);

  localparam int unsigned CountW = 5;
  localparam logic [HADDR_W-1:0] MessageBase = 64'h0000_0100_0000_0000;

  unv_ctrl_if ctrl ();
  unv_hwr_if cqe_wr ();
  unv_hwr_if irq_wr ();
  unv_rd_if #(.TAG_W(FTAG_W)) fetch_rd ();
  unv_rd_if #(.TAG_W(LTAG_W)) list_rd ();
  unv_seg_if seg ();
  unv_xdone_if xdone ();
  unv_blkchk_if blkchk ();
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_event_if evt ();

  logic [HADDR_W-1:0] awaddr;
  logic [        7:0] awlen;
  logic               awvalid;
  logic               wlast;
  logic               wvalid;
  logic               bready;
  logic               arvalid;
  logic               rready;
  logic [        7:0] writes_open;

  unv_dma #(
      .NUM_RTAGS(4)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_host_awid     (),
      .m_host_awaddr   (awaddr),
      .m_host_awlen    (awlen),
      .m_host_awsize   (),
      .m_host_awburst  (),
      .m_host_awvalid  (awvalid),
      .m_host_awready  (awready_in),
      .m_host_wdata    (),
      .m_host_wstrb    (),
      .m_host_wlast    (wlast),
      .m_host_wvalid   (wvalid),
      .m_host_wready   (wready_in),
      .m_host_bid      ('0),
      .m_host_bresp    ('0),
      .m_host_bvalid   (bvalid_in && (writes_open != '0)),
      .m_host_bready   (bready),
      .m_host_arid     (),
      .m_host_araddr   (),
      .m_host_arlen    (),
      .m_host_arsize   (),
      .m_host_arburst  (),
      .m_host_arvalid  (arvalid),
      .m_host_arready  (1'b1),
      .m_host_rid      ('0),
      .m_host_rdata    ('0),
      .m_host_rresp    ('0),
      .m_host_rlast    (1'b0),
      .m_host_rvalid   (1'b0),
      .m_host_rready   (rready),
      .ep_max_payload  (3'd1),
      .ep_max_read_req (3'd1),
      .ep_bus_master_en(1'b1),
      .ctrl            (ctrl.dma),
      .fetch_rd        (fetch_rd.dma),
      .list_rd         (list_rd.dma),
      .seg             (seg.dma),
      .xdone           (xdone.dma),
      .blkchk          (blkchk.dma),
      .land_wr         (land_wr.src),
      .src_rd          (src_rd.src),
      .cqe_wr          (cqe_wr.dma),
      .irq_wr          (irq_wr.dma),
      .evt             (evt.src)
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

  // NO DATA OR READ TRAFFIC
  assign fetch_rd.req_valid = 1'b0;
  assign fetch_rd.req_addr = '0;
  assign fetch_rd.req_len = '0;
  assign fetch_rd.req_tag = '0;
  assign list_rd.req_valid = 1'b0;
  assign list_rd.req_addr = '0;
  assign list_rd.req_len = '0;
  assign list_rd.req_tag = '0;
  assign seg.valid = 1'b0;
  assign seg.ctx = '0;
  assign seg.dir = DIR_C2H;
  assign seg.haddr = '0;
  assign seg.len = '0;
  assign seg.target = unv_seg_target_e'(0);
  assign seg.chunk = '0;
  assign seg.boff = '0;
  assign seg.last = 1'b0;
  assign seg.more = 1'b0;
  assign seg.err = 1'b0;
  assign seg.status = '0;
  assign xdone.open_valid = 1'b0;
  assign xdone.open_ctx = '0;
  assign blkchk.open_valid = 1'b0;
  assign blkchk.open_chunk = '0;
  assign blkchk.blk_valid = 1'b0;
  assign blkchk.blk_ctx = '0;
  assign blkchk.blk_chunk = '0;
  assign blkchk.taken_valid = 1'b0;
  assign blkchk.taken_chunk = '0;
  assign blkchk.taken_count = '0;
  assign blkchk.land_valid = 1'b0;
  assign blkchk.land_chunk = '0;
  assign blkchk.land_count = '0;
  assign blkchk.blk_ok = 1'b0;
  assign land_wr.ready = 1'b1;
  assign land_wr.done = '0;
  assign src_rd.req_ready = 1'b1;
  assign src_rd.rsp_valid = 1'b0;
  assign src_rd.rsp_data = '0;
  assign evt.ready = 1'b1;

  // SINGLE-BEAT CLIENTS
  // A CQE goes to slot s of CQ page p and a message to entry v, as the completion and
  // interrupt harnesses assert. Both may be offered and withdrawn at will. The data is not
  // read by the property and is held at zero.
  assign cqe_wr.valid = cqe_valid_in;
  assign cqe_wr.addr = {49'h0, cqe_page_in, 6'h0, cqe_slot_in, 4'h0};
  assign cqe_wr.data = '0;
  assign cqe_wr.len = 5'd16;
  assign irq_wr.valid = message_valid_in;
  assign irq_wr.addr = MessageBase + HADDR_W'({message_vector_in, 4'h0});
  assign irq_wr.data = '0;
  assign irq_wr.len = 5'd4;

  // WATCHED WRITES
  // One CQE and one message, picked at will when taken, are followed by the number of writes
  // of their kind still ahead of them, so the proof covers every position without storing
  // the queue. A watched write frees its watch once it is addressed.
  logic              cqe_take;
  logic              message_take;
  logic              aw_fire;
  logic              aw_cqe;
  logic              aw_message;
  logic              aw_cqe_fire;
  logic              aw_message_fire;
  logic              w_done;
  logic [CountW-1:0] cqes_owed;  // taken, not yet addressed
  logic [CountW-1:0] messages_owed;
  logic              watch_cqe;
  logic [CountW-1:0] watch_cqe_ahead;
  logic [       4:0] watch_cqe_key;
  logic              watch_message;
  logic [CountW-1:0] watch_message_ahead;
  logic [       2:0] watch_message_vector;
  logic [CountW-1:0] watch_message_cqes;  // CQEs taken before it and not yet addressed
  logic              watch_message_behind;  // it was taken while an earlier CQE waited
  logic              watch_message_passed;  // a CQE taken after it was addressed first
  logic              watch_cqe_leaves;
  logic              watch_message_leaves;
  logic [       4:0] beats_owed;
  logic              last_aw_message;
  logic              message_addressed;
  logic [       2:0] last_message_vector;

  function automatic logic is_cqe(input logic [HADDR_W-1:0] addr);
    return addr[HADDR_W-1:15] == '0 && addr[14:12] != '0 && int'(addr[14:12]) <= NQ &&
        addr[11:6] == '0 && addr[3:0] == '0;
  endfunction

  function automatic logic is_message(input logic [HADDR_W-1:0] addr);
    return addr[HADDR_W-1:8] == MessageBase[HADDR_W-1:8] && int'(addr[7:4]) < NQ && addr[3:0] == '0;
  endfunction

  assign cqe_take = cqe_wr.valid && cqe_wr.ready;
  assign message_take = irq_wr.valid && irq_wr.ready;
  assign aw_fire = awvalid && awready_in;
  assign aw_cqe = is_cqe(awaddr);
  assign aw_message = is_message(awaddr);
  assign aw_cqe_fire = aw_fire && aw_cqe;
  assign aw_message_fire = aw_fire && aw_message;
  assign w_done = wvalid && wready_in && wlast;
  assign watch_cqe_leaves = aw_cqe_fire && watch_cqe && watch_cqe_ahead == '0;
  assign watch_message_leaves = aw_message_fire && watch_message && watch_message_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqes_owed <= '0;
      messages_owed <= '0;
      watch_cqe <= 1'b0;
      watch_message <= 1'b0;
      beats_owed <= '0;
      last_aw_message <= 1'b0;
      message_addressed <= 1'b0;
      writes_open <= '0;
    end else begin
      cqes_owed <= cqes_owed + CountW'(cqe_take) - CountW'(aw_cqe_fire && cqes_owed != '0);
      messages_owed <= messages_owed + CountW'(message_take) -
          CountW'(aw_message_fire && messages_owed != '0);
      beats_owed <= beats_owed + 5'(aw_fire) - 5'(w_done && beats_owed != '0);
      writes_open <= writes_open + 8'(aw_fire) - 8'(bvalid_in && bready && writes_open != '0);

      if (watch_cqe_leaves) begin
        watch_cqe <= 1'b0;
      end else if (aw_cqe_fire && watch_cqe) begin
        watch_cqe_ahead <= watch_cqe_ahead - 1'b1;
      end
      if (cqe_take && watch_cqe_in && (!watch_cqe || watch_cqe_leaves)) begin
        watch_cqe <= 1'b1;
        watch_cqe_ahead <= cqes_owed - CountW'(aw_cqe_fire);
        watch_cqe_key <= {cqe_page_in, cqe_slot_in};
      end

      if (watch_message_leaves) begin
        watch_message <= 1'b0;
      end else if (watch_message) begin
        if (aw_message_fire) begin
          watch_message_ahead <= watch_message_ahead - 1'b1;
        end
        if (aw_cqe_fire && watch_message_cqes != '0) begin
          watch_message_cqes <= watch_message_cqes - 1'b1;
        end
        if (aw_cqe_fire && watch_message_cqes == '0) begin
          watch_message_passed <= 1'b1;
        end
      end
      if (message_take && watch_message_in && (!watch_message || watch_message_leaves)) begin
        watch_message <= 1'b1;
        watch_message_ahead <= messages_owed - CountW'(aw_message_fire);
        watch_message_vector <= message_vector_in;
        watch_message_cqes <= cqes_owed - CountW'(aw_cqe_fire);
        watch_message_behind <= cqes_owed != CountW'(aw_cqe_fire);
        watch_message_passed <= 1'b0;
      end

      if (aw_fire) begin
        last_aw_message <= aw_message;
      end
      if (aw_message_fire) begin
        message_addressed   <= 1'b1;
        last_message_vector <= awaddr[6:4];
      end
    end
  end

  // QUEUE VIEW
  // The writes the host DMA holds, oldest first: the AW register, the address queue and the
  // interrupt holding register. Only the induction reads this view.
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned Slots = QueueDepth + 1;

  logic [        2:0] queue_read;
  logic [        2:0] queue_write;
  logic [        3:0] queue_count;
  logic               queue_full;
  logic               splitter_idle;
  logic               message_held;
  logic [HADDR_W-1:0] message_held_addr;
  logic [HADDR_W-1:0] slot_addr         [Slots];
  logic [        7:0] slot_len          [Slots];
  logic [  Slots-1:0] slot_valid;

  assign queue_read = u_dma.u_wr.u_aw_queue.read_ptr;
  assign queue_write = u_dma.u_wr.u_aw_queue.write_ptr;
  assign queue_count = u_dma.u_wr.u_aw_queue.count;
  assign queue_full = u_dma.u_wr.u_aw_queue.full;
  assign splitter_idle = !u_dma.u_wr.cur_active && !u_dma.u_wr.next_valid &&
      !u_dma.u_wr.burst_open && u_dma.u_wr_seg_fifo.count == '0 &&
      u_dma.u_rel.u_store.count == '0;
  assign message_held = u_dma.u_wr.irq_held;
  assign message_held_addr = u_dma.u_wr.irq_addr;

  always_comb begin
    slot_valid[0] = awvalid;
    slot_addr[0]  = awaddr;
    slot_len[0]   = awlen;
    for (int i = 0; i < QueueDepth; i++) begin
      slot_valid[i+1] = i < int'(queue_count);
      slot_addr[i+1]  = u_dma.u_wr.u_aw_queue.mem[3'(queue_read+3'(i))][8+:HADDR_W];
      slot_len[i+1]   = u_dma.u_wr.u_aw_queue.mem[3'(queue_read+3'(i))][7:0];
    end
  end

  // Counts of each kind in the view, the watched writes' places and the CQEs ahead of the
  // watched message
  logic              view_shapes_ok;
  logic [CountW-1:0] view_cqes;
  logic [CountW-1:0] view_messages;
  logic              watch_cqe_found;
  logic              watch_message_found;
  logic [CountW-1:0] cqes_ahead_of_message;

  always_comb begin
    logic [CountW-1:0] cqes;
    logic [CountW-1:0] messages;
    view_shapes_ok = !message_held || is_message(message_held_addr);
    watch_cqe_found = 1'b0;
    watch_message_found = 1'b0;
    cqes_ahead_of_message = '0;
    cqes = '0;
    messages = '0;
    for (int i = 0; i < Slots; i++) begin
      if (slot_valid[i]) begin
        if (slot_len[i] != '0 || is_cqe(slot_addr[i]) == is_message(slot_addr[i])) begin
          view_shapes_ok = 1'b0;
        end
        if (is_cqe(slot_addr[i])) begin
          if (cqes == watch_cqe_ahead &&
              {slot_addr[i][14:12], slot_addr[i][5:4]} == watch_cqe_key) begin
            watch_cqe_found = 1'b1;
          end
          cqes = cqes + 1'b1;
        end else begin
          if (messages == watch_message_ahead &&
              slot_addr[i][7:4] == {1'b0, watch_message_vector}) begin
            watch_message_found   = 1'b1;
            cqes_ahead_of_message = cqes;
          end
          messages = messages + 1'b1;
        end
      end
    end
    if (message_held && messages == watch_message_ahead &&
        message_held_addr[7:4] == {1'b0, watch_message_vector}) begin
      watch_message_found   = 1'b1;
      cqes_ahead_of_message = cqes;
    end
    view_cqes = cqes;
    view_messages = messages + CountW'(message_held);
  end

  // ENVIRONMENT
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
    assume (cqe_page_in != '0 && int'(cqe_page_in) <= NQ);
    assume (int'(message_vector_in) < NQ);
  end

  // PROPERTIES
  // CQEs and messages each leave in the order they were taken, and a message only once
  // every CQE taken before it has been addressed. A message may be taken before a CQE and
  // still leave behind it, which the property allows.
  always_ff @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      if (awvalid) begin
        a_known_write : assert (aw_cqe != aw_message);
        a_single_beat : assert (awlen == '0);
      end
      if (awvalid && aw_cqe) begin
        a_cqe_taken : assert (cqes_owed != '0);
        if (watch_cqe && watch_cqe_ahead == '0) begin
          a_cqe_in_order : assert ({awaddr[14:12], awaddr[5:4]} == watch_cqe_key);
        end
      end
      if (awvalid && aw_message) begin
        a_message_taken : assert (messages_owed != '0);
        if (watch_message && watch_message_ahead == '0) begin
          a_message_in_order : assert (awaddr[7:4] == {1'b0, watch_message_vector});
          a_message_behind_cqes : assert (watch_message_cqes == '0);
        end
      end

      // Induction invariants: the DMA holds exactly the writes taken and not yet addressed,
      // each watched write sits at its place, and the splitter stays idle without segments
      h_splitter_idle : assert (splitter_idle);
      h_queue :
      assert (int'(queue_count) <= QueueDepth &&
                        queue_full == (int'(queue_count) == QueueDepth) &&
                        queue_write == 3'(queue_read + 3'(queue_count)));
      h_shapes : assert (view_shapes_ok);
      h_cqes_owed : assert (cqes_owed == view_cqes);
      h_messages_owed : assert (messages_owed == view_messages);
      h_message_open : assert (u_dma.u_wr.irq_open == (!message_held && !u_dma.clear));
      h_watch_cqe : assert (!watch_cqe || watch_cqe_found);
      h_watch_message :
      assert (!watch_message || (watch_message_found &&
                                 watch_message_cqes <= cqes_ahead_of_message));

      // The watched message was taken after a CQE and is addressed while the beat of a CQE
      // taken before it, the only beat owed, waits for WREADY
      c_message_behind_stalled_beat :
      cover (watch_message_leaves && watch_message_behind && !watch_message_passed && wvalid &&
             !wready_in && beats_owed == 5'd1 && !last_aw_message);
      c_two_messages_one_vector :
      cover (aw_fire && aw_message && message_addressed && awaddr[6:4] == last_message_vector);
    end
  end

  logic unused;
  assign unused = ^{arvalid, rready, xdone.valid, land_wr.valid, src_rd.req_valid, evt.valid,
                    fetch_rd.rsp_valid, list_rd.rsp_valid, seg.ready, cqe_wr.beat_done,
                    irq_wr.beat_done};

endmodule
