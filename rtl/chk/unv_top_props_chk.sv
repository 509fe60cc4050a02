// Queue, completion, interrupt and reset properties seen at the top level.
module unv_top_props_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              clear_next,        // the sequencer's announcement
    input logic                              clear_start_next,
    input logic     [       31:0]            cc,
    input logic     [       31:0]            csts,
    // queue state
    input logic     [     NQ-1:0]            sq_valid,
    input logic     [     NQ-1:0][QSZ_W-1:0] sq_tail,
    input logic     [     NQ-1:0][QSZ_W-1:0] sq_size,
    input logic     [     NQ-1:0][QSZ_W-1:0] sq_fhead,
    input logic     [     NQ-1:0][QSZ_W-1:0] sq_head,
    input logic     [     NQ-1:0][QID_W-1:0] sq_cqid,
    input logic     [     NQ-1:0]            cq_valid,
    input logic     [     NQ-1:0][QSZ_W-1:0] cq_head,
    input logic     [     NQ-1:0][QSZ_W-1:0] cq_size,
    // commands delivered and CQEs and interrupts offered to the host DMA
    input logic                              sqe_valid,
    input logic                              sqe_ready,
    input logic     [  QID_W-1:0]            sqe_sqid,
    input unv_sqe_t                          sqe_entry,
    input logic                              cqe_valid,
    input logic                              cqe_ready,
    input logic     [HADDR_W-1:0]            cqe_addr,
    input logic     [      127:0]            cqe_data,
    input logic                              irq_valid,
    input logic                              irq_ready,
    input logic     [HADDR_W-1:0]            irq_addr,
    // host AXI master
    input logic     [HADDR_W-1:0]            awaddr,
    input logic     [        7:0]            awlen,
    input logic                              awvalid,
    input logic                              awready,
    input logic                              wvalid,
    input logic                              bvalid,
    input logic                              bready,
    input logic     [  HID_W-1:0]            arid,
    input logic                              arvalid,
    input logic                              arready,
    input logic     [  HID_W-1:0]            rid,
    input logic                              rlast,
    input logic                              rvalid,
    input logic                              rready,
    // FTL write stream and abort
    input logic                              ftl_wr_tvalid,
    input logic                              ftl_wr_tready,
    input logic                              ftl_wr_tlast,
    input logic                              ftl_abort_req,
    input logic                              ftl_abort_ack,
    // FTL command port and the sequencer's drain
    input logic                              ftl_cmd_valid,
    input logic                              ftl_cmd_ready,
    input logic                              quiesce,
    input logic                              shutdown,
    input logic                              dma_busy,
    input logic                              pi_busy
);

  localparam int unsigned CqeCid = 96;  // CQE bit positions, DW3 holds CID, phase and status
  localparam int unsigned CqeSqid = 80;
  localparam int unsigned CqePhase = 112;
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1;

  // The units clear a cycle after the announcement
  logic clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear <= 1'b1;
    end else begin
      clear <= clear_next;
    end
  end

  logic active;
  assign active = rst_n && !clear;

  function automatic logic [QSZ_W-1:0] ring_distance(
      input logic [QSZ_W-1:0] from, input logic [QSZ_W-1:0] to, input logic [QSZ_W-1:0] size);
    return (to >= from) ? to - from : to + size + 1'b1 - from;
  endfunction

  // FETCH WITHIN THE WRITTEN TAIL
  // Seen from the delivered head, the fetch head never passes the tail the host wrote.
  logic tail_ok;

  always_comb begin
    tail_ok = 1'b1;
    for (int s = 0; s < NQ; s++) begin
      if (sq_valid[s] && ring_distance(
              sq_head[s], sq_fhead[s], sq_size[s]
          ) > ring_distance(
              sq_head[s], sq_tail[s], sq_size[s]
          )) begin
        tail_ok = 1'b0;
      end
    end
  end

  a_fetch_within_tail :
  assert property (@(posedge clk) disable iff (!active) tail_ok)
  else $error("an SQ was fetched past the tail the host wrote");

  // CQ SLOTS AND PHASE
  // Each CQ's CQEs go to consecutive slots from slot 0 of its creation, never onto a full
  // queue, and carry a phase that flips exactly when the slot index wraps.
  logic                          cqe_fire;
  logic [QID_W-1:0]              cqe_sq;
  logic [QID_W-1:0]              cqe_cq;
  logic [   QW-1:0]              cq;
  logic [   NQ-1:0][  QSZ_W-1:0] model_tail;
  logic [   NQ-1:0]              model_phase;
  logic [   NQ-1:0]              base_known;
  logic [   NQ-1:0][HADDR_W-1:0] base_addr;
  logic                          cqe_cq_ok;
  logic                          slot_free;
  logic                          phase_ok;
  logic                          addr_ok;

  assign cqe_fire = cqe_valid && cqe_ready;
  assign cqe_sq = QID_W'(cqe_data[CqeSqid+:16]);
  assign cqe_cq = (int'(cqe_sq) < NQ) ? sq_cqid[QW'(cqe_sq)] : '0;
  assign cqe_cq_ok = (int'(cqe_sq) < NQ) && (int'(cqe_cq) < NQ);
  assign cq = QW'(cqe_cq);

  always_comb begin
    slot_free = 1'b1;
    phase_ok  = 1'b1;
    addr_ok   = 1'b1;
    if (cqe_cq_ok) begin
      slot_free = ring_distance(cq_head[cq], model_tail[cq], cq_size[cq]) < cq_size[cq];
      phase_ok  = cqe_data[CqePhase] == model_phase[cq];
      addr_ok   = !base_known[cq] || (cqe_addr == base_addr[cq] + HADDR_W'({model_tail[cq], 4'h0}));
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!active || !cq_valid[q]) begin
        model_tail[q]  <= '0;
        model_phase[q] <= 1'b1;
        base_known[q]  <= 1'b0;
      end else if (cqe_fire && cqe_cq_ok && int'(cqe_cq) == q) begin
        if (model_tail[q] == cq_size[q]) begin
          model_tail[q]  <= '0;
          model_phase[q] <= !model_phase[q];
        end else begin
          model_tail[q] <= model_tail[q] + 1'b1;
        end
        if (model_tail[q] == '0) begin
          base_known[q] <= 1'b1;
          base_addr[q]  <= cqe_addr;
        end
      end
    end
  end

  a_cqe_queue_exists :
  assert property (@(posedge clk) disable iff (!active) cqe_fire |-> cqe_cq_ok && cq_valid[cq])
  else $error("CQE for SQ %0d without a valid CQ", cqe_sq);

  a_cqe_not_head_slot :
  assert property (@(posedge clk) disable iff (!active) cqe_fire && cqe_cq_ok |-> slot_free)
  else $error("CQE written onto the head slot of full CQ %0d", cqe_cq);

  a_cqe_phase_on_wrap :
  assert property (@(posedge clk) disable iff (!active) cqe_fire && cqe_cq_ok |-> phase_ok)
  else $error("CQE to CQ %0d has the phase of the wrong pass", cqe_cq);

  a_cqe_next_slot :
  assert property (@(posedge clk) disable iff (!active) cqe_fire && cqe_cq_ok |-> addr_ok)
  else $error("CQE to CQ %0d is not at the slot after the previous one", cqe_cq);

  // ONE CQE PER FETCHED COMMAND
  // Commands are keyed by SQ and CID, which the host keeps unique among outstanding
  // commands. A reset that clears the queues drops every outstanding command. The
  // specification bounds no command's wait for its CQE, since that rests on the FTL and the
  // host, so a CQE that never comes is left to the testbench's end-of-test check.
  typedef logic [QID_W+15:0] key_t;

  longint unsigned cycle;
  longint unsigned started   [key_t];
  logic            sqe_fire;
  key_t            sqe_key;
  key_t            cqe_key;
  logic            sqe_check;
  logic            sqe_new;
  logic            cqe_check;
  logic            cqe_known;
  key_t            sqe_key_q;
  key_t            cqe_key_q;

  assign sqe_fire = sqe_valid && sqe_ready;
  assign sqe_key  = {sqe_sqid, sqe_cid(sqe_entry)};
  assign cqe_key  = {cqe_sq, cqe_data[CqeCid+:16]};

  // The lookups are registered and checked a cycle later. An assertion that reads the table
  // through a combinational lookup makes Verilator copy the whole table every cycle for its
  // sampled value. The table is updated with blocking assignments, which a dynamic array
  // needs, after the lookups have read the old table.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      sqe_check <= 1'b0;
      cqe_check <= 1'b0;
    end else begin
      sqe_check <= active && sqe_fire;
      cqe_check <= active && cqe_fire;
    end
    sqe_new   <= !started.exists(sqe_key);
    cqe_known <= started.exists(cqe_key);
    sqe_key_q <= sqe_key;
    cqe_key_q <= cqe_key;

    if (!active) begin
      started.delete();
    end else begin
      if (cqe_fire) begin
        started.delete(cqe_key);
      end
      if (sqe_fire) begin
        started[sqe_key] = cycle;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  a_sqe_delivered_once :
  assert property (@(posedge clk) disable iff (!rst_n) sqe_check |-> sqe_new)
  else
    $error(
        "SQ %0d CID %0h delivered while it is outstanding", sqe_key_q[16+:QID_W], sqe_key_q[15:0]
    );

  a_cqe_for_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_check |-> cqe_known)
  else
    $error(
        "CQE for SQ %0d CID %0h, which is not outstanding", cqe_key_q[16+:QID_W], cqe_key_q[15:0]
    );

  // MESSAGES AFTER THEIR CQE
  // Write addresses are matched, in order, to the CQE and interrupt writes offered to the
  // host DMA. On the one write ID, a message address may only follow as many CQE
  // addresses as messages before it.
  logic        [HADDR_W-1:0] cqe_pending    [$];
  logic        [HADDR_W-1:0] message_pending[$];
  logic                      aw_fire;
  logic                      aw_message;
  logic                      aw_cqe;
  int unsigned               cqe_addressed;
  int unsigned               messages;

  assign aw_fire = awvalid && awready;

  always_comb begin
    aw_message = awlen == '0 && message_pending.size() != 0 && awaddr == message_pending[0];
    aw_cqe = !aw_message && awlen == '0 && cqe_pending.size() != 0 && awaddr == cqe_pending[0];
  end

  // A clear empties the host DMA's write queue, so writes offered before it never leave.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqe_pending.delete();
      message_pending.delete();
      cqe_addressed <= 0;
      messages <= 0;
    end else if (clear) begin
      cqe_pending.delete();
      message_pending.delete();
    end else begin
      if (aw_fire && aw_message) begin
        void'(message_pending.pop_front());
        messages <= messages + 1;
      end
      if (aw_fire && aw_cqe) begin
        void'(cqe_pending.pop_front());
        cqe_addressed <= cqe_addressed + 1;
      end
      if (cqe_valid && cqe_ready) begin
        cqe_pending.push_back(cqe_addr);
      end
      if (irq_valid && irq_ready) begin
        message_pending.push_back(irq_addr);
      end
    end
  end

  a_message_after_cqe :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && aw_message |-> messages <
      cqe_addressed)
  else $error("interrupt message addressed before its CQE");

  // RESET DRAIN
  // From the third cycle after CC.EN falls until the clear ends, no new read or write
  // address is offered, and CSTS.RDY falls within 16 + R + W + P + A + NUM_CTX + 64
  // cycles, with R, W, P and A the longest host read, host write, FTL packet and FTL abort
  // times seen so far, counted from the cycle of the CC write. R and W run from the cycle an
  // address is first offered to the last read beat or the write response. Every FLR or NSSR
  // that restarts the clear adds one more clear of NUM_CTX + 64 cycles.
  logic            en_q;
  logic            clear_q;
  logic            window;
  int unsigned     since_fall;
  logic            aw_open_q;
  logic            ar_open_q;
  logic            rdy;
  logic            rdy_q;
  longint unsigned fall_cycle;
  longint unsigned read_start   [1<<HID_W];
  longint unsigned read_max;
  longint unsigned ar_first;
  longint unsigned aw_first;
  longint unsigned write_last   [       $];
  longint unsigned write_max;
  longint unsigned packet_start;
  logic            packet_open;
  longint unsigned packet_max;
  longint unsigned abort_start;
  longint unsigned abort_max;
  logic            abort_q;
  longint unsigned drain_bound;
  int unsigned     restarts;

  assign rdy = csts[CSTS_RDY];
  assign drain_bound = 16 + read_max + write_max + packet_max + abort_max +
      (64'(restarts) + 1) * (64'(NUM_CTX) + 64);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      clear_q <= 1'b0;
      window <= 1'b0;
      since_fall <= 0;
      aw_open_q <= 1'b0;
      ar_open_q <= 1'b0;
      rdy_q <= 1'b0;
      fall_cycle <= 0;
      restarts <= 0;
    end else begin
      en_q <= cc[CC_EN];
      clear_q <= clear;
      rdy_q <= rdy;
      aw_open_q <= awvalid && !awready;
      ar_open_q <= arvalid && !arready;
      if (clear_q && !clear) begin
        window <= 1'b0;
        since_fall <= 0;
      end else if (en_q && !cc[CC_EN]) begin
        window <= 1'b1;
        since_fall <= 0;
        fall_cycle <= cycle;
      end else if (window) begin
        since_fall <= since_fall + 1;
      end

      // A clear announced while one runs is a restart
      if (en_q && !cc[CC_EN]) begin
        restarts <= 0;
      end else if (window && clear && clear_start_next) begin
        restarts <= restarts + 1;
      end
    end
  end

  // Response times
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_max <= 0;
      write_last.delete();
      write_max <= 0;
      packet_open <= 1'b0;
      packet_max <= 0;
      abort_max <= 0;
      abort_q <= 1'b0;
    end else begin
      if (arvalid && !ar_open_q) begin
        ar_first <= cycle;
      end
      if (awvalid && !aw_open_q) begin
        aw_first <= cycle;
      end
      if (arvalid && arready) begin
        read_start[arid] <= ar_open_q ? ar_first : cycle;
      end
      if (rvalid && rready && rlast && cycle - read_start[rid] > read_max) begin
        read_max <= cycle - read_start[rid];
      end

      if (awvalid && awready) begin
        write_last.push_back(aw_open_q ? aw_first : cycle);
      end
      if (bvalid && bready && write_last.size() != 0) begin
        if (cycle - write_last[0] > write_max) begin
          write_max <= cycle - write_last[0];
        end
        void'(write_last.pop_front());
      end

      if (ftl_wr_tvalid && !packet_open) begin
        packet_open  <= 1'b1;
        packet_start <= cycle;
      end
      if (ftl_wr_tvalid && ftl_wr_tready && ftl_wr_tlast) begin
        packet_open <= 1'b0;
        if (packet_open && cycle - packet_start > packet_max) begin
          packet_max <= cycle - packet_start;
        end
      end

      abort_q <= ftl_abort_req;
      if (ftl_abort_req && !abort_q) begin
        abort_start <= cycle;
      end
      if (ftl_abort_req && ftl_abort_ack && cycle - abort_start > abort_max) begin
        abort_max <= cycle - abort_start;
      end
    end
  end

  a_drain_no_new_write :
  assert property (@(posedge clk) disable iff (!rst_n) window && since_fall >= 2 |->
      !(awvalid && !aw_open_q))
  else $error("write address issued %0d cycles after CC.EN fell", since_fall + 1);

  a_drain_no_new_read :
  assert property (@(posedge clk) disable iff (!rst_n) window && since_fall >= 2 |->
      !(arvalid && !ar_open_q))
  else $error("read address issued %0d cycles after CC.EN fell", since_fall + 1);

  // Promises of the units that the drain bound rests on, counted from quiesce rising. A busy
  // flag is checked when it falls, once the responses it waited for have set R, W and P.
  // Once nothing is outstanding on the host bus R and W are final for this drain, so
  // dma_busy may not then stay high past 8 + R + W. While a request is open its age already
  // keeps the bound ahead of quiesce, because no address is new after quiesce's second cycle.
  logic            quiesce_q;
  longint unsigned quiesce_cycles;
  int unsigned     reads_open;
  int unsigned     writes_open;
  logic            host_quiet;
  logic            dma_settled;  // dma_busy has been low in quiesce since its third cycle

  assign host_quiet = (reads_open == 0) && (writes_open == 0) && !arvalid && !awvalid && !wvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_q <= 1'b0;
      quiesce_cycles <= 0;
      reads_open <= 0;
      writes_open <= 0;
      dma_settled <= 1'b0;
    end else begin
      dma_settled <= quiesce && (dma_settled || (quiesce_cycles >= 2 && !dma_busy));
      quiesce_q <= quiesce;
      quiesce_cycles <= quiesce ? quiesce_cycles + 1 : 0;
      reads_open <= reads_open + ((arvalid && arready) ? 1 : 0)
          - ((rvalid && rready && rlast) ? 1 : 0);
      writes_open <= writes_open + ((awvalid && awready) ? 1 : 0) - ((bvalid && bready) ? 1 : 0);
    end
  end

  a_drain_dma_idle :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce && $fell(
      dma_busy
  ) |-> quiesce_cycles <= 8 + read_max + write_max)
  else
    $error(
        "dma_busy fell %0d cycles into quiesce, above 8 + R + W = %0d",
        quiesce_cycles,
        8 + read_max + write_max
    );

  a_drain_dma_not_stuck :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce && dma_busy && host_quiet |->
      quiesce_cycles < 8 + read_max + write_max)
  else
    $error(
        "dma_busy high %0d cycles into quiesce with the host bus quiet, 8 + R + W = %0d",
        quiesce_cycles,
        8 + read_max + write_max
    );

  a_drain_dma_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dma_settled |-> !dma_busy)
  else $error("dma_busy rose again during the drain");

  a_drain_pi_idle :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce && $fell(
      pi_busy
  ) |-> quiesce_cycles <= 8 + packet_max)
  else
    $error(
        "pi_busy fell %0d cycles into quiesce, above 8 + P = %0d", quiesce_cycles, 8 + packet_max
    );

  // A first beat offered by the first cycle of quiesce is held until taken, as AXI4-Stream
  // requires. Only a first beat not already waiting from the cycle before is a new packet.
  logic in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_packet <= 1'b0;
    end else if (ftl_wr_tvalid && ftl_wr_tready) begin
      in_packet <= !ftl_wr_tlast;
    end
  end

  a_drain_pi_no_new_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce && quiesce_q && ftl_wr_tvalid && !in_packet |->
      $past(
      ftl_wr_tvalid && !ftl_wr_tready
  ))
  else $error("FTL write packet started %0d cycles into quiesce", quiesce_cycles);

  a_drain_no_new_ftl_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce && quiesce_q |-> !(ftl_cmd_valid && !$past(
      ftl_cmd_valid && !ftl_cmd_ready
  )))
  else $error("FTL command offered %0d cycles into quiesce", quiesce_cycles);

  // SHUTDOWN
  // The sequencer's shutdown flag rises two cycles after the CC.SHN data beat. Fetches
  // granted before it leave within 20 cycles of the beat, not counting cycles that ARREADY
  // held an address back.
  int unsigned shutdown_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !shutdown) begin
      shutdown_cycles <= 0;
    end else if (!(arvalid && !arready)) begin
      shutdown_cycles <= shutdown_cycles + 1;
    end
  end

  a_shutdown_no_new_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      shutdown && shutdown_cycles >= 18 && arvalid && !ar_open_q |-> !(arid >= 8'h80 && arid <= 8'h9F))
  else $error("SQE read offered %0d cycles into the shutdown", shutdown_cycles + 2);

  a_drain_rdy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window && rdy_q && !rdy |->
      cycle - fall_cycle + 1 <= drain_bound)
  else
    $error(
        "CSTS.RDY fell %0d cycles after CC.EN, above the bound of %0d",
        cycle - fall_cycle,
        drain_bound
    );

endmodule
