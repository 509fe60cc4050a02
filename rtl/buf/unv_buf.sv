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
  localparam int unsigned NumTargets = BUF_BANKS + 1;
  localparam int unsigned PiTarget = BUF_BANKS;
  localparam int unsigned ReadDelay = 3;  // accept to bank read data register
  localparam int unsigned LandDepth = 4;  // landing words queued per target

  typedef enum int unsigned {
    PortLand  = 0,
    PortSrc   = 1,
    PortEgr   = 2,
    PortIng   = 3,
    PortWin   = 4,
    PortEgrPi = 5,
    PortIngPi = 6
  } port_e;

  // PORT REQUESTS
  logic [   NumPorts-1:0] req;
  logic [   NumPorts-1:0] req_write;
  logic [   NumPorts-1:0] req_pi;
  logic [BUF_WADDR_W-1:0] req_addr    [NumPorts];
  logic [    HSTRB_W-1:0] req_be      [NumPorts];
  logic [            2:0] req_target  [NumPorts];
  logic [  BankAddrW-1:0] req_row     [NumPorts];
  logic [    PiAddrW-1:0] req_pi_row  [NumPorts];
  logic [            2:0] win_dword;
  logic [   NumPorts-1:0] accept;
  logic [   NumPorts-1:0] req_partial;

  assign win_dword = win.addr[4:2];

  always_comb begin
    req[PortLand]        = land_wr.valid;
    req_write[PortLand]  = 1'b1;
    req_pi[PortLand]     = land_wr.pi;
    req_addr[PortLand]   = land_wr.addr;
    req_be[PortLand]     = land_wr.be;

    req[PortSrc]         = src_rd.req_valid;
    req_write[PortSrc]   = 1'b0;
    req_pi[PortSrc]      = src_rd.req_pi;
    req_addr[PortSrc]    = src_rd.req_addr;
    req_be[PortSrc]      = '0;

    req[PortEgr]         = egr_rd.req_valid;
    req_write[PortEgr]   = 1'b0;
    req_pi[PortEgr]      = egr_rd.req_pi;
    req_addr[PortEgr]    = egr_rd.req_addr;
    req_be[PortEgr]      = '0;

    req[PortIng]         = ing_wr.valid;
    req_write[PortIng]   = 1'b1;
    req_pi[PortIng]      = ing_wr.pi;
    req_addr[PortIng]    = ing_wr.addr;
    req_be[PortIng]      = ing_wr.be;

    req[PortWin]         = win.valid;
    req_write[PortWin]   = win.we;
    req_pi[PortWin]      = 1'b0;
    req_addr[PortWin]    = win.addr[CHUNK_W+11:5];
    req_be[PortWin]      = HSTRB_W'(4'hF) << {win_dword, 2'b00};

    // The FTL streams reach the PI store through ports of their own, so a tuple never
    // takes a cycle of the stream's data port. Their targets are constant to keep them out
    // of the bank arbiters; the checker holds their pi flags to 1.
    req[PortEgrPi]       = egr_pi_rd.req_valid;
    req_write[PortEgrPi] = 1'b0;
    req_pi[PortEgrPi]    = 1'b1;
    req_addr[PortEgrPi]  = egr_pi_rd.req_addr;
    req_be[PortEgrPi]    = '0;

    req[PortIngPi]       = ing_pi_wr.valid;
    req_write[PortIngPi] = 1'b1;
    req_pi[PortIngPi]    = 1'b1;
    req_addr[PortIngPi]  = ing_pi_wr.addr;
    req_be[PortIngPi]    = ing_pi_wr.be;

    for (int port = 0; port < NumPorts; port++) begin
      req_partial[port] = req_write[port] && (req_be[port] != '1);
      req_target[port] = req_pi[port] ? 3'(PiTarget) : {1'b0, req_addr[port][1:0]};
      req_row[port]    = req_addr[port][2+:BankAddrW];
      req_pi_row[port] = req_addr[port][0+:PiAddrW];
    end
  end

  // BANK STATUS
  logic [NumTargets-1:0] busy;
  logic [2:0] bank_merge_valid[BUF_BANKS];
  logic [BankAddrW-1:0] bank_merge_addr[BUF_BANKS][3];
  logic [2:0] pi_merge_valid;
  logic [PiAddrW-1:0] pi_merge_addr[3];
  logic [HDATA_W-1:0] target_rdata[NumTargets];

  // LANDING QUEUES
  // Landing words arrive in no bank order, because host read data interleaves between read
  // IDs, so each target has a queue of its own and the landing port waits only when the queue
  // of its word's target is full. A queue takes its bank in a cycle no other port wants, or
  // ahead of them once it is full or holds a word that another port is waiting for.
  logic [2:0] land_target;
  logic [NumTargets-1:0] land_push;
  logic [NumTargets-1:0] land_pop;
  logic [NumTargets-1:0] land_empty;
  logic [NumTargets-1:0] land_full;
  logic [BUF_BANKS-1:0] bank_full;
  logic [BUF_WADDR_W-1:0] head_addr[NumTargets];
  logic [NumTargets-1:0] head_partial;
  logic [HDATA_W-1:0] popped_data[NumTargets];
  logic [HSTRB_W-1:0] popped_be[NumTargets];
  logic [BUF_WADDR_W-1:0] land_queued[NumTargets][LandDepth];
  logic [LandDepth-1:0] land_queued_valid[NumTargets];
  logic [NumTargets-1:0] land_urgent;
  logic [NumTargets-1:0] land_waited;  // a port waited on this queue last cycle

  assign land_target = land_wr.pi ? 3'(PiTarget) : {1'b0, land_wr.addr[1:0]};
  assign bank_full = land_full[BUF_BANKS-1:0];
  assign land_wr.ready = !ctrl.clear &&
      (land_wr.pi ? !land_full[PiTarget] : !bank_full[land_wr.addr[1:0]]);

  for (genvar target = 0; target < NumTargets; target++) begin : g_land
    assign land_push[target]   = land_wr.valid && land_wr.ready && (land_target == 3'(target));
    assign land_urgent[target] = land_full[target] || land_waited[target];

    unv_buf_landq #(
        .DEPTH(LandDepth)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .push        (land_push[target]),
        .push_addr   (land_wr.addr),
        .push_data   (land_wr.data),
        .push_be     (land_wr.be),
        .pop         (land_pop[target]),
        .full        (land_full[target]),
        .empty       (land_empty[target]),
        .head_addr   (head_addr[target]),
        .head_partial(head_partial[target]),
        .popped_data (popped_data[target]),
        .popped_be   (popped_be[target]),
        .queued_addr (land_queued[target]),
        .queued_valid(land_queued_valid[target])
    );
  end

  // Same word as a queued landing word
  function automatic logic land_match(logic pi, logic [BUF_WADDR_W-1:0] addr, logic [2:0] target,
                                      logic [BUF_WADDR_W-1:0] land_addr, logic [2:0] queue_target);
    if (target != queue_target) return 1'b0;
    if (pi) return addr[PiAddrW-1:0] == land_addr[PiAddrW-1:0];
    return addr == land_addr;
  endfunction

  logic [  NumPorts-1:0] land_hazard;
  logic [NumTargets-1:0] land_wait;

  always_comb begin
    land_hazard = '0;
    land_wait   = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (port != PortLand) begin
        for (int target = 0; target < NumTargets; target++) begin
          logic hit;
          hit = 1'b0;
          for (int entry = 0; entry < LandDepth; entry++) begin
            if (land_queued_valid[target][entry] && land_match(
                    req_pi[port],
                    req_addr[port],
                    req_target[port],
                    land_queued[target][entry],
                    3'(target)
                )) begin
              hit = 1'b1;
            end
          end
          if (hit) begin
            land_hazard[port] = 1'b1;
            if (req[port]) land_wait[target] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) land_waited <= '0;
    else land_waited <= land_wait;
  end

  // Nothing reaches a word while a partial write to it is between its read and its write-back
  logic [  NumPorts-1:0] hazard;
  logic [NumTargets-1:0] head_hazard;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      hazard[port] = land_hazard[port];
      for (int stage = 0; stage < 3; stage++) begin
        if (req_pi[port]) begin
          if (pi_merge_valid[stage] && (pi_merge_addr[stage] == req_pi_row[port])) begin
            hazard[port] = 1'b1;
          end
        end else begin
          for (int bank = 0; bank < BUF_BANKS; bank++) begin
            if ((req_addr[port][1:0] == 2'(bank)) && bank_merge_valid[bank][stage] &&
                (bank_merge_addr[bank][stage] == req_row[port])) begin
              hazard[port] = 1'b1;
            end
          end
        end
      end
    end
    hazard[PortLand] = 1'b0;
    head_hazard = '0;
    for (int stage = 0; stage < 3; stage++) begin
      for (int bank = 0; bank < BUF_BANKS; bank++) begin
        if (bank_merge_valid[bank][stage] &&
            (bank_merge_addr[bank][stage] == head_addr[bank][2+:BankAddrW])) begin
          head_hazard[bank] = 1'b1;
        end
      end
      if (pi_merge_valid[stage] && (pi_merge_addr[stage] == head_addr[PiTarget][PiAddrW-1:0])) begin
        head_hazard[PiTarget] = 1'b1;
      end
    end
  end

  // ARBITRATION
  // Round robin per target among the other ports. Streams of consecutive words settle into a
  // rotation with no conflicts. The landing queue's head takes the target when no other port
  // asks for it, and ahead of them when the queue is urgent.
  //
  // The write data is chosen without waiting for the round robin, which comes late because of
  // the hazard checks. A target's data is the queue head's when it pops, else that of one of
  // the two other writers that can reach it: the FTL ingress port, and the window on a data
  // bank or the ingress PI port on the PI store. When both ask, a flag that turns every cycle
  // picks one, and the other may not write in that cycle.
  logic [NumPorts-1:0] eligible;
  logic [NumPorts-1:0] claim[NumTargets];  // requests before hazard checks
  logic [NumPorts-1:0] target_req[NumTargets];
  logic [NumPorts-1:0] target_grant[NumTargets];
  logic [NumPorts-1:0] rotate_grant[NumTargets];
  logic [2:0] last_grant[NumTargets];
  logic [NumTargets-1:0] head_ready;
  logic [NumTargets-1:0] ing_claim;
  logic [NumTargets-1:0] other_claim;
  logic [NumTargets-1:0] other_first;
  logic [NumTargets-1:0] ing_data;  // the ingress port's data goes to the target

  // The writer besides the ingress port that can reach a target
  function automatic int unsigned other_writer(int unsigned target);
    return (target == PiTarget) ? PortIngPi : PortWin;
  endfunction

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      for (int port = 0; port < NumPorts; port++) begin
        claim[target][port] = (port != PortLand) && req[port] && !ctrl.clear &&
            (req_target[port] == 3'(target));
      end
      ing_claim[target] = claim[target][PortIng] && req_write[PortIng];
      other_claim[target] = claim[target][other_writer(target)] && req_write[other_writer(target)];
      ing_data[target] = ing_claim[target] && !(other_claim[target] && other_first[target]);
    end
    for (int port = 0; port < NumPorts; port++) begin
      eligible[port] = (port != PortLand) && req[port] && !hazard[port] && !ctrl.clear;
      for (int target = 0; target < NumTargets; target++) begin
        if (busy[target] && (req_target[port] == 3'(target))) eligible[port] = 1'b0;
        if (req_write[port] && (req_target[port] == 3'(target)) &&
            ((port == PortIng) != ing_data[target]) && (ing_claim[target] || other_claim[target]))
        begin
          eligible[port] = 1'b0;
        end
      end
    end
    for (int target = 0; target < NumTargets; target++) begin
      head_ready[target] = !land_empty[target] && !head_hazard[target] && !busy[target];
      for (int port = 0; port < NumPorts; port++) begin
        target_req[target][port] = eligible[port] && (req_target[port] == 3'(target));
      end
    end
  end

  // Ports after the last granted one first, then the rest, lowest index first
  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      logic found;
      found = 1'b0;
      rotate_grant[target] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (!found && target_req[target][port] && (3'(port) > last_grant[target])) begin
          rotate_grant[target][port] = 1'b1;
          found = 1'b1;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (!found && target_req[target][port]) begin
          rotate_grant[target][port] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      land_pop[target] = head_ready[target] && (land_urgent[target] || (claim[target] == '0));
      target_grant[target] = land_pop[target] ? NumPorts'(1) << PortLand : rotate_grant[target];
    end
  end

  always_comb begin
    accept = '0;
    for (int target = 0; target < NumTargets; target++) begin
      accept = accept | target_grant[target];
    end
    accept[PortLand] = land_wr.valid && land_wr.ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_first <= '0;
      for (int target = 0; target < NumTargets; target++) begin
        last_grant[target] <= 3'(NumPorts - 1);
      end
    end else begin
      other_first <= ~other_first;
      for (int target = 0; target < NumTargets; target++) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (target_grant[target][port] && (port != PortLand)) last_grant[target] <= 3'(port);
        end
      end
    end
  end

  assign src_rd.req_ready    = accept[PortSrc];
  assign egr_rd.req_ready    = accept[PortEgr];
  assign ing_wr.ready        = accept[PortIng];
  assign win.ready           = accept[PortWin];
  assign egr_pi_rd.req_ready = accept[PortEgrPi];
  assign ing_pi_wr.ready     = accept[PortIngPi];

  // BANK OPERATIONS
  logic [NumTargets-1:0] op_valid;
  logic [NumTargets-1:0] op_write;
  logic [   HSTRB_W-1:0] op_be      [NumTargets];
  logic [   HDATA_W-1:0] op_wdata   [NumTargets];
  logic [ BankAddrW-1:0] op_row     [ BUF_BANKS];
  logic [   PiAddrW-1:0] op_pi_row;
  logic [NumTargets-1:0] op_partial;

  // Write data by the early choice, applied a cycle later from flops
  typedef enum logic [1:0] {
    WriteHead  = 2'd0,
    WriteIng   = 2'd1,
    WriteOther = 2'd2
  } write_source_e;

  write_source_e [NumTargets-1:0] write_source;
  write_source_e [NumTargets-1:0] write_source_last;
  logic          [NumTargets-1:0] write_partial;
  logic          [   HDATA_W-1:0] ing_data_last;
  logic          [   HSTRB_W-1:0] ing_be_last;
  logic          [   HDATA_W-1:0] ing_pi_data_last;
  logic          [   HSTRB_W-1:0] ing_pi_be_last;
  logic          [ FW_DATA_W-1:0] win_data_last;
  logic          [   HSTRB_W-1:0] win_be_last;

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      if (land_pop[target]) begin
        write_source[target]  = WriteHead;
        write_partial[target] = head_partial[target];
      end else if (ing_data[target]) begin
        write_source[target]  = WriteIng;
        write_partial[target] = req_partial[PortIng];
      end else begin
        write_source[target]  = WriteOther;
        write_partial[target] = req_partial[other_writer(target)];
      end
    end
  end

  always_ff @(posedge clk) begin
    write_source_last <= write_source;
    ing_data_last     <= ing_wr.data;
    ing_be_last       <= ing_wr.be;
    ing_pi_data_last  <= ing_pi_wr.data;
    ing_pi_be_last    <= ing_pi_wr.be;
    win_data_last     <= win.wdata;
    win_be_last       <= req_be[PortWin];
  end

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      case (write_source_last[target])
        WriteHead: begin
          op_wdata[target] = popped_data[target];
          op_be[target]    = popped_be[target];
        end
        WriteIng: begin
          op_wdata[target] = ing_data_last;
          op_be[target]    = ing_be_last;
        end
        default: begin
          if (target == PiTarget) begin
            op_wdata[target] = ing_pi_data_last;
            op_be[target]    = ing_pi_be_last;
          end else begin
            op_wdata[target] = {(HDATA_W / FW_DATA_W) {win_data_last}};
            op_be[target]    = win_be_last;
          end
        end
      endcase
    end
  end

  always_comb begin
    op_pi_row = '0;
    for (int target = 0; target < NumTargets; target++) begin
      op_valid[target]   = |target_grant[target];
      op_write[target]   = land_pop[target];
      op_partial[target] = write_partial[target];
      if (target < BUF_BANKS) op_row[target] = head_addr[target][2+:BankAddrW];
      else op_pi_row = head_addr[target][PiAddrW-1:0];
      for (int port = 0; port < NumPorts; port++) begin
        if (rotate_grant[target][port] && !land_pop[target]) begin
          op_write[target] = req_write[port];
          if (target < BUF_BANKS) op_row[target] = req_row[port];
          else op_pi_row = req_pi_row[port];
        end
      end
    end
  end

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    unv_buf_bank #(
        .DEPTH(BankDepth)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .op_valid   (op_valid[bank]),
        .op_write   (op_write[bank]),
        .op_partial (op_partial[bank]),
        .op_be      (op_be[bank]),
        .op_addr    (op_row[bank]),
        .op_wdata   (op_wdata[bank]),
        .busy       (busy[bank]),
        .merge_valid(bank_merge_valid[bank]),
        .merge_addr (bank_merge_addr[bank]),
        .rdata      (target_rdata[bank])
    );
  end

  unv_buf_bank #(
      .DEPTH(PiDepth)
  ) u_pi_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (op_valid[PiTarget]),
      .op_write   (op_write[PiTarget]),
      .op_partial (op_partial[PiTarget]),
      .op_be      (op_be[PiTarget]),
      .op_addr    (op_pi_row),
      .op_wdata   (op_wdata[PiTarget]),
      .busy       (busy[PiTarget]),
      .merge_valid(pi_merge_valid),
      .merge_addr (pi_merge_addr),
      .rdata      (target_rdata[PiTarget])
  );

  // READ RESPONSES

  // Every read answers exactly ReadDelay + 1 cycles after it was accepted.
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
      src_pending         <= {src_pending[ReadDelay-2:0], accept[PortSrc]};
      egr_pending         <= {egr_pending[ReadDelay-2:0], accept[PortEgr]};
      win_pending         <= {win_pending[ReadDelay-2:0], accept[PortWin] && !win.we};
      egr_pi_pending      <= {egr_pi_pending[ReadDelay-2:0], accept[PortEgrPi]};
      egr_pi_rd.rsp_valid <= egr_pi_pending[ReadDelay-1];
      src_rd.rsp_valid    <= src_pending[ReadDelay-1];
      egr_rd.rsp_valid    <= egr_pending[ReadDelay-1];
      win.rsp_valid       <= win_pending[ReadDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    src_target[0] <= req_target[PortSrc];
    egr_target[0] <= req_target[PortEgr];
    win_target[0] <= req_target[PortWin];
    win_lane[0]   <= win_dword;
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

  // CHUNK ALLOCATION
  unv_buf_alloc #(
      .NUM_CHUNKS(NumChunks)
  ) u_alloc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl.clear),
      .wr_quota (fwcfg.wr_quota),
      .rd_quota (fwcfg.rd_quota),
      .cmd_chunk(cmd_chunk),
      .pi_chunk (pi_chunk)
  );

endmodule
