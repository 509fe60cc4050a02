// Staging buffer: four banks, PI store, chunk allocation and the firmware window.
module unv_buf
  import unv_pkg::*;
#(
    parameter int unsigned BUF_KIB = 128
) (
    input logic              clk,
    input logic              rst_n,
          unv_ctrl_if.unit   ctrl,
          unv_fwcfg_if.unit  fwcfg,
          unv_bufwr_if.buf_  land_wr,
          unv_bufrd_if.buf_  src_rd,
          unv_bufrd_if.buf_  egr_rd,
          unv_bufwr_if.buf_  ing_wr,
          unv_bufrd_if.buf_  egr_pi_rd,
          unv_bufwr_if.buf_  ing_pi_wr,
          unv_bufwin_if.buf_ win,
          unv_chunk_if.buf_  cmd_chunk,
          unv_chunk_if.buf_  pi_chunk
);

  // SIZES
  localparam int unsigned NumChunks = BUF_KIB * 1024 / CHUNK_BYTES;
  localparam int unsigned BankDepth = BUF_KIB * 1024 / WORD_BYTES / BUF_BANKS;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned PiDepth = NumChunks * 2;
  localparam int unsigned PiAddrW = $clog2(PiDepth);
  localparam int unsigned NumPorts = 7;
  localparam int unsigned NumQueued = 6;  // ports with a request queue of their own
  localparam int unsigned NumTargets = BUF_BANKS + 1;
  localparam int unsigned PiTarget = BUF_BANKS;
  localparam int unsigned ReadDelay = 3;  // pop to bank read data register
  localparam int unsigned PortDepth = 2;
  localparam int unsigned LandDepth = 4;  // landing words queued per target
  localparam int unsigned LandOrderDepth = 32;  // landing words taken and not yet reported
  localparam int unsigned NumSlots = NumQueued * PortDepth + NumTargets * LandDepth;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned KeyW = BUF_WADDR_W + 1;
  localparam int unsigned WordW = HSTRB_W + HDATA_W;

  // Ports in the order that settles writes taken in the same cycle: landing last
  typedef enum int unsigned {
    PortSrc   = 0,
    PortEgr   = 1,
    PortEgrPi = 2,
    PortIng   = 3,
    PortIngPi = 4,
    PortWin   = 5,
    PortLand  = 6
  } port_e;

  typedef struct packed {
    logic                 write;
    logic                 partial;
    logic [2:0]           target;
    logic [2:0]           lane;     // window dword
    logic [BankAddrW-1:0] row;
    logic [KeyW-1:0]      key;      // PI flag and word, the same for every access to a word
  } req_t;

  localparam int unsigned ReqW = $bits(req_t);

  function automatic req_t make_req(logic write, logic pi, logic [BUF_WADDR_W-1:0] addr,
                                    logic [HSTRB_W-1:0] be, logic [2:0] lane);
    req_t request;
    request.write   = write;
    request.partial = write && (be != '1);
    request.target  = pi ? 3'(PiTarget) : {1'b0, addr[1:0]};
    request.lane    = lane;
    request.row     = pi ? BankAddrW'(addr[PiAddrW-1:0]) : addr[2+:BankAddrW];
    request.key     = pi ? {1'b1, BUF_WADDR_W'(addr[PiAddrW-1:0])} : {1'b0, addr};
    return request;
  endfunction

  // CLEAR
  logic clear;
  logic clear_start_unused;
  logic clear_func_unused;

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

  // PORT INPUTS
  logic [NumPorts-1:0] in_valid;
  logic [NumPorts-1:0] ready;
  logic [NumPorts-1:0] accept;
  req_t                in_req    [NumPorts];
  logic [   WordW-1:0] in_word   [NumPorts];
  logic [         2:0] win_dword;
  logic [ HSTRB_W-1:0] win_be;

  assign win_dword = win.addr[4:2];
  assign win_be = HSTRB_W'(4'hF) << {win_dword, 2'b00};

  always_comb begin
    in_valid[PortSrc]   = src_rd.req_valid;
    in_req[PortSrc]     = make_req(1'b0, src_rd.req_pi, src_rd.req_addr, '0, '0);
    in_word[PortSrc]    = '0;
    in_valid[PortEgr]   = egr_rd.req_valid;
    in_req[PortEgr]     = make_req(1'b0, egr_rd.req_pi, egr_rd.req_addr, '0, '0);
    in_word[PortEgr]    = '0;
    // The FTL streams reach the PI store through ports of their own, so a tuple never takes a
    // cycle of the stream's data port. The checker holds their pi flags to 1.
    in_valid[PortEgrPi] = egr_pi_rd.req_valid;
    in_req[PortEgrPi]   = make_req(1'b0, 1'b1, egr_pi_rd.req_addr, '0, '0);
    in_word[PortEgrPi]  = '0;
    in_valid[PortIng]   = ing_wr.valid;
    in_req[PortIng]     = make_req(1'b1, ing_wr.pi, ing_wr.addr, ing_wr.be, '0);
    in_word[PortIng]    = {ing_wr.be, ing_wr.data};
    in_valid[PortIngPi] = ing_pi_wr.valid;
    in_req[PortIngPi]   = make_req(1'b1, 1'b1, ing_pi_wr.addr, ing_pi_wr.be, '0);
    in_word[PortIngPi]  = {ing_pi_wr.be, ing_pi_wr.data};
    in_valid[PortWin]   = win.valid;
    in_req[PortWin]     = make_req(win.we, 1'b0, win.addr[CHUNK_W+11:5], win_be, win_dword);
    in_word[PortWin]    = {win_be, {(HDATA_W / FW_DATA_W) {win.wdata}}};
    in_valid[PortLand]  = land_wr.valid;
    in_req[PortLand]    = make_req(1'b1, land_wr.pi, land_wr.addr, land_wr.be, '0);
    in_word[PortLand]   = {land_wr.be, land_wr.data};
  end

  assign accept = in_valid & ready;

  // READY FLOPS
  // A port's ready means its queue holds at most one request, so a push never waits on the
  // pop of the same cycle. The landing port's means every landing queue has a free slot.
  // Every ready is low in exactly the clear cycles, from the announcement.
  logic [ NumQueued-1:0] port_full_next;
  logic [NumTargets-1:0] land_full_next;
  logic                  order_room_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= '0;
    end else begin
      ready <= {NumPorts{!ctrl.clear_next}} &
          {!(|land_full_next) && order_room_next, ~port_full_next};
    end
  end

  assign src_rd.req_ready    = ready[PortSrc];
  assign egr_rd.req_ready    = ready[PortEgr];
  assign egr_pi_rd.req_ready = ready[PortEgrPi];
  assign ing_wr.ready        = ready[PortIng];
  assign ing_pi_wr.ready     = ready[PortIngPi];
  assign win.ready           = ready[PortWin];
  assign land_wr.ready       = ready[PortLand];

  // PORT QUEUES
  logic [NumQueued-1:0] port_pop;
  logic [NumQueued-1:0] port_empty;
  logic [NumQueued-1:0] port_full;
  logic [NumQueued-1:0] port_head_slot;
  logic [NumQueued-1:0] port_tail_slot;
  req_t port_head[NumQueued];
  req_t port_after_pop[NumQueued];
  req_t port_held[NumQueued];
  logic [WordW-1:0] port_popped[NumQueued];
  logic [ReqW-1:0] port_slot_info[NumQueued][PortDepth];
  logic [PortDepth-1:0] port_slot_valid[NumQueued];

  for (genvar port = 0; port < NumQueued; port++) begin : g_port
    // Read ports keep no data
    localparam bit Writer = (port == PortIng) || (port == PortIngPi) || (port == PortWin);
    localparam int unsigned DataW = Writer ? WordW : 1;
    logic [ ReqW-1:0] head_bits;
    logic [ ReqW-1:0] after_pop_bits;
    logic [ ReqW-1:0] held_bits;
    logic [DataW-1:0] popped_bits;

    unv_buf_reqq #(
        .DEPTH (PortDepth),
        .INFO_W(ReqW),
        .DATA_W(DataW)
    ) u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .push          (accept[port]),
        .push_info     (in_req[port]),
        .push_data     (in_word[port][DataW-1:0]),
        .pop           (port_pop[port]),
        .full          (port_full[port]),
        .empty         (port_empty[port]),
        .full_next     (port_full_next[port]),
        .head_slot     (port_head_slot[port]),
        .tail_slot     (port_tail_slot[port]),
        .head_info     (head_bits),
        .head_after_pop(after_pop_bits),
        .head_held     (held_bits),
        .popped_data   (popped_bits),
        .slot_info     (port_slot_info[port]),
        .slot_valid    (port_slot_valid[port])
    );

    assign port_head[port] = req_t'(head_bits);
    assign port_after_pop[port] = req_t'(after_pop_bits);
    assign port_held[port] = req_t'(held_bits);
    assign port_popped[port] = WordW'(popped_bits);
  end

  // LANDING QUEUES
  // Landing words arrive in no bank order, because host read data interleaves between read
  // IDs, so each target has a queue of its own. A queue takes its target in a cycle no other
  // port wants, or ahead of them once it is full or holds a word that another port waits for.
  logic [2:0] land_target;
  logic [NumTargets-1:0] land_push;
  logic [NumTargets-1:0] land_pop;
  logic [NumTargets-1:0] land_empty;
  logic [NumTargets-1:0] land_full;
  logic [1:0] land_head_slot[NumTargets];
  logic [1:0] land_tail_slot[NumTargets];
  req_t land_head[NumTargets];
  req_t land_after_pop[NumTargets];
  req_t land_held[NumTargets];
  logic [WordW-1:0] land_popped[NumTargets];
  logic [ReqW-1:0] land_slot_info[NumTargets][LandDepth];
  logic [LandDepth-1:0] land_slot_valid[NumTargets];
  logic [NumTargets-1:0] land_urgent;
  logic [NumTargets-1:0] land_waited;  // a port head waited on this queue last cycle

  assign land_target = in_req[PortLand].target;

  for (genvar target = 0; target < NumTargets; target++) begin : g_land
    logic [ReqW-1:0] head_bits;
    logic [ReqW-1:0] after_pop_bits;
    logic [ReqW-1:0] held_bits;

    assign land_push[target]   = accept[PortLand] && (land_target == 3'(target));
    assign land_urgent[target] = land_full[target] || land_waited[target];

    unv_buf_reqq #(
        .DEPTH (LandDepth),
        .INFO_W(ReqW),
        .DATA_W(WordW)
    ) u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .push          (land_push[target]),
        .push_info     (in_req[PortLand]),
        .push_data     (in_word[PortLand]),
        .pop           (land_pop[target]),
        .full          (land_full[target]),
        .empty         (land_empty[target]),
        .full_next     (land_full_next[target]),
        .head_slot     (land_head_slot[target]),
        .tail_slot     (land_tail_slot[target]),
        .head_info     (head_bits),
        .head_after_pop(after_pop_bits),
        .head_held     (held_bits),
        .popped_data   (land_popped[target]),
        .slot_info     (land_slot_info[target]),
        .slot_valid    (land_slot_valid[target])
    );

    assign land_head[target] = req_t'(head_bits);
    assign land_after_pop[target] = req_t'(after_pop_bits);
    assign land_held[target] = req_t'(held_bits);
  end

  // ORDERING
  // Every queued request is ordered against the older queued requests to its word, and a
  // partial write stays in view through its read and write-back in the bank.
  function automatic int unsigned port_slot(int unsigned port, int unsigned entry);
    return port * PortDepth + entry;
  endfunction

  function automatic int unsigned land_slot(int unsigned target, int unsigned entry);
    return NumQueued * PortDepth + target * LandDepth + entry;
  endfunction

  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0] slot_write;
  logic [    KeyW-1:0] slot_key     [NumSlots];
  logic [NumSlots-1:0] slot_blocked;
  logic [NumSlots-1:0] slot_older   [NumSlots];
  logic [NumPorts-1:0] push_write;
  logic [    KeyW-1:0] push_key     [NumPorts];
  logic [   SlotW-1:0] push_slot    [NumPorts];

  always_comb begin
    for (int port = 0; port < NumQueued; port++) begin
      for (int entry = 0; entry < PortDepth; entry++) begin
        req_t request;
        request = req_t'(port_slot_info[port][entry]);
        slot_valid[port_slot(port, entry)] = port_slot_valid[port][entry];
        slot_write[port_slot(port, entry)] = request.write;
        slot_key[port_slot(port, entry)] = request.key;
      end
      push_slot[port] = SlotW'(port_slot(port, int'(port_tail_slot[port])));
    end
    for (int target = 0; target < NumTargets; target++) begin
      for (int entry = 0; entry < LandDepth; entry++) begin
        req_t request;
        request = req_t'(land_slot_info[target][entry]);
        slot_valid[land_slot(target, entry)] = land_slot_valid[target][entry];
        slot_write[land_slot(target, entry)] = 1'b1;
        slot_key[land_slot(target, entry)] = request.key;
      end
    end
    push_slot[PortLand] = SlotW'(land_slot(0, 0));
    for (int target = 0; target < NumTargets; target++) begin
      if (land_target == 3'(target)) begin
        push_slot[PortLand] = SlotW'(land_slot(target, int'(land_tail_slot[target])));
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      push_write[port] = in_req[port].write;
      push_key[port]   = in_req[port].key;
    end
  end

  unv_buf_order #(
      .NUM_SLOTS  (NumSlots),
      .NUM_SOURCES(NumPorts),
      .KEY_W      (KeyW)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_valid(slot_valid),
      .slot_write(slot_write),
      .slot_key  (slot_key),
      .push      (accept),
      .push_write(push_write),
      .push_key  (push_key),
      .push_slot (push_slot),
      .older     (slot_older),
      .blocked   (slot_blocked)
  );

  // BANK STATUS
  logic [NumTargets-1:0] busy;
  logic [NumTargets-1:0] merge_done;
  logic [3:0] merge_valid[NumTargets];
  logic [BankAddrW-1:0] merge_row[NumTargets][4];
  logic [HDATA_W-1:0] target_rdata[NumTargets];

  // MERGE LOOK-AHEAD
  // A partial write between its read and its write-back holds off every access to its word.
  // Merge stages 1 and 2 and the held word of the next cycle come from stages 0 to 2 and the
  // held word of this one, so each head is matched against those a cycle early, for both of
  // its next values, and the pop only picks the flop input. Stage 0 needs no match, because
  // the ordering bits of a popped slot stay set for the cycle after its pop and hold off every
  // queued access to its word.
  function automatic logic merge_ahead_at(logic [2:0] target, logic [BankAddrW-1:0] row);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      if (merge_valid[target][stage] && (merge_row[target][stage] == row)) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic logic merge_ahead(req_t request);
    logic hit;
    hit = 1'b0;
    for (int target = 0; target < NumTargets; target++) begin
      if ((request.target == 3'(target)) && merge_ahead_at(3'(target), request.row)) hit = 1'b1;
    end
    return hit;
  endfunction

  logic [ NumQueued-1:0] port_merging;
  logic [NumTargets-1:0] land_merging;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_merging <= '0;
      land_merging <= '0;
    end else begin
      for (int port = 0; port < NumQueued; port++) begin
        port_merging[port] <= port_pop[port] ? merge_ahead(port_after_pop[port]) :
            merge_ahead(port_held[port]);
      end
      for (int target = 0; target < NumTargets; target++) begin
        land_merging[target] <= land_pop[target] ?
            merge_ahead_at(3'(target), land_after_pop[target].row) :
            merge_ahead_at(3'(target), land_held[target].row);
      end
    end
  end

  // ARBITRATION
  // Round robin per target among the queue heads. Streams of consecutive words settle into a
  // rotation with no conflicts. The landing queue's head takes the target when no other head
  // asks for it, and ahead of them when the queue is urgent.
  logic [NumQueued-1:0] head_hazard;
  logic [NumQueued-1:0] eligible;
  logic [NumQueued-1:0] claim[NumTargets];
  logic [NumQueued-1:0] rotate_grant[NumTargets];
  logic [NumPorts-1:0] target_grant[NumTargets];
  logic [2:0] last_grant[NumTargets];
  logic [NumTargets-1:0] land_hazard;
  logic [NumTargets-1:0] head_ready;
  logic [NumTargets-1:0] land_wait;

  always_comb begin
    for (int port = 0; port < NumQueued; port++) begin
      head_hazard[port] = slot_blocked[port_slot(port, int'(port_head_slot[port]))] ||
          port_merging[port];
      eligible[port] = !port_empty[port] && !head_hazard[port];
      for (int target = 0; target < NumTargets; target++) begin
        if (busy[target] && (port_head[port].target == 3'(target))) eligible[port] = 1'b0;
      end
    end
    for (int target = 0; target < NumTargets; target++) begin
      land_hazard[target] = slot_blocked[land_slot(target, int'(land_head_slot[target]))] ||
          land_merging[target];
      head_ready[target] = !land_empty[target] && !land_hazard[target] && !busy[target];
      for (int port = 0; port < NumQueued; port++) begin
        claim[target][port] = !port_empty[port] && (port_head[port].target == 3'(target));
      end
    end
  end

  // A head that waits on a landing word makes that queue urgent from the next cycle
  always_comb begin
    land_wait = '0;
    for (int port = 0; port < NumQueued; port++) begin
      for (int target = 0; target < NumTargets; target++) begin
        for (int entry = 0; entry < LandDepth; entry++) begin
          if (!port_empty[port] && slot_older[port_slot(
                  port, int'(port_head_slot[port])
              )][land_slot(
                  target, entry
              )]) begin
            land_wait[target] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) land_waited <= '0;
    else land_waited <= land_wait;
  end

  // Ports after the last granted one first, then the rest, lowest index first
  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      logic found;
      found = 1'b0;
      rotate_grant[target] = '0;
      for (int port = 0; port < NumQueued; port++) begin
        if (!found && eligible[port] && claim[target][port] && (3'(port) > last_grant[target]))
        begin
          rotate_grant[target][port] = 1'b1;
          found = 1'b1;
        end
      end
      for (int port = 0; port < NumQueued; port++) begin
        if (!found && eligible[port] && claim[target][port]) begin
          rotate_grant[target][port] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    port_pop = '0;
    for (int target = 0; target < NumTargets; target++) begin
      land_pop[target] = head_ready[target] && (land_urgent[target] || (claim[target] == '0));
      target_grant[target] = land_pop[target] ? NumPorts'(1) << PortLand :
          {1'b0, rotate_grant[target]};
      port_pop = port_pop | target_grant[target][NumQueued-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int target = 0; target < NumTargets; target++) begin
        last_grant[target] <= 3'(NumQueued - 1);
      end
    end else begin
      for (int target = 0; target < NumTargets; target++) begin
        for (int port = 0; port < NumQueued; port++) begin
          if (rotate_grant[target][port] && !land_pop[target]) last_grant[target] <= 3'(port);
        end
      end
    end
  end

  // BANK OPERATIONS
  logic [NumTargets-1:0] op_valid;
  logic [NumTargets-1:0] op_write;
  logic [NumTargets-1:0] op_partial;
  logic [ BankAddrW-1:0] op_row     [NumTargets];
  logic [   HSTRB_W-1:0] op_be      [NumTargets];
  logic [   HDATA_W-1:0] op_wdata   [NumTargets];
  logic [           2:0] write_port [NumTargets];  // writer granted in the cycle before

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      op_valid[target]   = |target_grant[target];
      op_write[target]   = land_pop[target];
      op_partial[target] = land_head[target].partial;
      op_row[target]     = land_head[target].row;
      for (int port = 0; port < NumQueued; port++) begin
        if (rotate_grant[target][port] && !land_pop[target]) begin
          op_write[target]   = port_head[port].write;
          op_partial[target] = port_head[port].partial;
          op_row[target]     = port_head[port].row;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int target = 0; target < NumTargets; target++) begin
      write_port[target] <= 3'(PortLand);
      for (int port = 0; port < NumQueued; port++) begin
        if (target_grant[target][port]) write_port[target] <= 3'(port);
      end
    end
  end

  // The popped slots still hold their words, so the data reach the RAM from flops
  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      case (write_port[target])
        3'(PortIng): {op_be[target], op_wdata[target]} = port_popped[PortIng];
        3'(PortIngPi): {op_be[target], op_wdata[target]} = port_popped[PortIngPi];
        3'(PortWin): {op_be[target], op_wdata[target]} = port_popped[PortWin];
        default: {op_be[target], op_wdata[target]} = land_popped[target];
      endcase
    end
  end

  for (genvar target = 0; target < NumTargets; target++) begin : g_target
    localparam int unsigned Depth = (target == PiTarget) ? PiDepth : BankDepth;
    localparam int unsigned RowW = $clog2(Depth);
    logic [RowW-1:0] row_stage[4];

    unv_buf_bank #(
        .DEPTH(Depth)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .op_valid     (op_valid[target]),
        .op_write     (op_write[target]),
        .op_partial   (op_partial[target]),
        .op_defer     (land_pop[target]),
        .op_be        (op_be[target]),
        .op_addr      (op_row[target][RowW-1:0]),
        .op_wdata     (op_wdata[target]),
        .busy         (busy[target]),
        .deferred_done(merge_done[target]),
        .merge_valid  (merge_valid[target]),
        .merge_addr   (row_stage),
        .rdata        (target_rdata[target])
    );

    for (genvar stage = 0; stage < 4; stage++) begin : g_stage
      assign merge_row[target][stage] = BankAddrW'(row_stage[stage]);
    end
  end

  // READ RESPONSES
  // Every read answers exactly ReadDelay + 1 cycles after it leaves its queue.
  logic [ReadDelay-1:0] src_pending;
  logic [ReadDelay-1:0] egr_pending;
  logic [ReadDelay-1:0] win_pending;
  logic [ReadDelay-1:0] egr_pi_pending;
  logic [          2:0] src_target     [ReadDelay];
  logic [          2:0] egr_target     [ReadDelay];
  logic [          2:0] win_target     [ReadDelay];
  logic [          2:0] win_lane       [ReadDelay];
  logic [  HDATA_W-1:0] src_word;
  logic [  HDATA_W-1:0] egr_word;
  logic [  HDATA_W-1:0] win_word;
  logic                 win_read_pop;

  assign win_read_pop = port_pop[PortWin] && !port_head[PortWin].write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_pending         <= '0;
      egr_pending         <= '0;
      win_pending         <= '0;
      egr_pi_pending      <= '0;
      egr_pi_rd.rsp_valid <= 1'b0;
      src_rd.rsp_valid    <= 1'b0;
      egr_rd.rsp_valid    <= 1'b0;
      win.rsp_valid       <= 1'b0;
    end else begin
      src_pending         <= {src_pending[ReadDelay-2:0], port_pop[PortSrc]};
      egr_pending         <= {egr_pending[ReadDelay-2:0], port_pop[PortEgr]};
      win_pending         <= {win_pending[ReadDelay-2:0], win_read_pop};
      egr_pi_pending      <= {egr_pi_pending[ReadDelay-2:0], port_pop[PortEgrPi]};
      egr_pi_rd.rsp_valid <= egr_pi_pending[ReadDelay-1];
      src_rd.rsp_valid    <= src_pending[ReadDelay-1];
      egr_rd.rsp_valid    <= egr_pending[ReadDelay-1];
      win.rsp_valid       <= win_pending[ReadDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    src_target[0] <= port_head[PortSrc].target;
    egr_target[0] <= port_head[PortEgr].target;
    win_target[0] <= port_head[PortWin].target;
    win_lane[0]   <= port_head[PortWin].lane;
    for (int stage = 1; stage < ReadDelay; stage++) begin
      src_target[stage] <= src_target[stage-1];
      egr_target[stage] <= egr_target[stage-1];
      win_target[stage] <= win_target[stage-1];
      win_lane[stage]   <= win_lane[stage-1];
    end
    src_rd.rsp_data <= src_word;
    egr_rd.rsp_data <= egr_word;
    win.rsp_rdata <= win_word[win_lane[ReadDelay-1]*FW_DATA_W+:FW_DATA_W];
    egr_pi_rd.rsp_data <= target_rdata[PiTarget];
  end

  always_comb begin
    src_word = '0;
    egr_word = '0;
    win_word = '0;
    for (int target = 0; target < NumTargets; target++) begin
      if (src_target[ReadDelay-1] == 3'(target)) src_word = target_rdata[target];
      if (egr_target[ReadDelay-1] == 3'(target)) egr_word = target_rdata[target];
      if (win_target[ReadDelay-1] == 3'(target)) win_word = target_rdata[target];
    end
  end

  // WRITE REPORTS
  // Each writing port with a requester that counts landed words is told of its writes once the
  // RAM takes them, in the order it handed them over. The FTL ingress ports pop in that order.
  unv_buf_done u_ing_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .pop    (port_pop[PortIng]),
      .partial(port_head[PortIng].partial),
      .done   (ing_wr.done)
  );

  unv_buf_done u_ing_pi_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .pop    (port_pop[PortIngPi]),
      .partial(port_head[PortIngPi].partial),
      .done   (ing_pi_wr.done)
  );

  // Landing words leave their target queues out of order, so they are reported through a
  // queue of targets in landing order
  logic [NumTargets-1:0] land_partial;

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      land_partial[target] = land_head[target].partial;
    end
  end

  unv_buf_land_done #(
      .NUM_TARGETS(NumTargets),
      .DEPTH      (LandOrderDepth)
  ) u_land_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (accept[PortLand]),
      .push_target(land_target),
      .pop        (land_pop),
      .partial    (land_partial),
      .merge_done (merge_done),
      .room_next  (order_room_next),
      .done       (land_wr.done)
  );


  // CHUNK ALLOCATION
  unv_buf_alloc #(
      .NUM_CHUNKS(NumChunks)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .clear_next(ctrl.clear_next),
      .wr_quota  (fwcfg.wr_quota),
      .rd_quota  (fwcfg.rd_quota),
      .cmd_chunk (cmd_chunk),
      .pi_chunk  (pi_chunk)
  );

endmodule
