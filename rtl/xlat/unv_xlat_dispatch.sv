// Request parking and the registered choice of the next request and its walker.
module unv_xlat_dispatch
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned NUM_ENGINES = 16,  // PRP walkers, then SGL walkers
    parameter int unsigned NUM_PRP = 8,
    parameter int unsigned NUM_KEPT = 2,  // engines of each kind kept for host reads
    parameter int unsigned NUM_PARKED = 4,
    parameter int unsigned NUM_HELD = 32,  // held requests, one for every buffer chunk
    localparam int unsigned EngineW = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1,
    localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input logic            clear_next,
          unv_xreq_if.xlat xreq,

    // ENGINE STATUS
    input logic [NUM_ENGINES-1:0] engine_busy,
    input logic [NUM_ENGINES-1:0] engine_bound,
    input logic [NUM_ENGINES-1:0] engine_pending,
    input logic [NUM_ENGINES-1:0] engine_stale,                // a read of an older command is out
    input logic [NUM_ENGINES-1:0] engine_sgl,
    input logic [      CTX_W-1:0] engine_ctx    [NUM_ENGINES],

    // DISPATCH REGISTER
    output logic                        disp_valid,
    output unv_xlat_req_t               disp_req,
    output logic          [EngineW-1:0] disp_target,
    output logic                        disp_reload,
    output logic                        disp_evict,
    output logic          [CtxIdxW-1:0] prp_raddr,
    output logic          [CtxIdxW-1:0] prp_waddr,
    output logic          [CtxIdxW-1:0] sgl_raddr,
    output logic          [CtxIdxW-1:0] sgl_waddr
);

  localparam int unsigned ParkW = $clog2(NUM_PARKED + 1);
  localparam int unsigned Cands = NUM_PARKED + 1;
  localparam int unsigned PickW = $clog2(Cands);
  localparam int unsigned HeldW = (NUM_HELD > 1) ? $clog2(NUM_HELD) : 1;

  // PARKED REQUESTS
  // A request whose walker cannot take it at once waits here, oldest first, so requests of
  // other contexts pass one whose walker is busy. A request never passes an older one of its
  // own context. The offset sums of a request are made as it arrives and kept with it.
  unv_xlat_req_t parked[NUM_PARKED];
  logic [NUM_PARKED-1:0] parked_valid;
  logic [ParkW-1:0] parked_count;

  // HELD REQUESTS
  // At most one request of a context is parked. The later ones of that context are held in a
  // store with a place for every buffer chunk, so a walk that waits on a list or segment read
  // keeps one parking place and the port goes on for every other context. A context's held
  // requests form a list in port order, and its head goes back to the parking places once the
  // context has no request parked.
  logic [NUM_HELD-1:0] held_valid;
  logic [NUM_HELD-1:0] held_head;
  logic [NUM_HELD-1:0] held_linked;  // a later request of the context is held
  logic [CTX_W-1:0] held_ctx[NUM_HELD];
  logic [HeldW-1:0] held_next[NUM_HELD];
  logic held_full;
  logic [NUM_HELD-1:0] held_tail;  // the port's context ends its list here
  logic held_any_tail;
  logic [NUM_HELD-1:0] held_ready;
  logic [NUM_HELD-1:0] held_alone;  // a list head whose context had nothing parked or returning
  logic held_pick_found;
  logic [HeldW-1:0] held_pick;
  logic held_free_found;
  logic [HeldW-1:0] held_free;
  logic held_release;

  // Held request on its way back, read from the store
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  unv_xreq_t release_word;
  logic release_take;

  unv_xreq_t port_word;
  unv_xreq_t arrival;
  logic port_take;
  logic port_hold;
  logic arrival_take;
  unv_xlat_req_t arrival_request;

  assign port_word = '{
          ctx: xreq.ctx,
          dir: xreq.dir,
          first: xreq.first,
          chunk: xreq.chunk,
          byte_off: xreq.byte_off,
          nbytes: xreq.nbytes,
          total_bytes: xreq.total_bytes,
          prp1: xreq.prp1,
          prp2: xreq.prp2,
          layout: xreq.layout
      };

  // PORT
  // The last parked place is kept for host reads, which controller-to-host requests would fill.
  // A returning held request goes first, and the port waits for that cycle. The ready is a
  // register loaded from the next state, so a controller-to-host request that finds only the
  // last place free goes to the held store and returns once a place below it is free.
  function automatic logic park_room(unv_dir_e dir, logic [ParkW-1:0] count);
    return (dir == DIR_H2C) ? (count != ParkW'(NUM_PARKED)) : (count < ParkW'(NUM_PARKED - 1));
  endfunction

  logic port_divert;
  logic port_ready;
  logic port_ready_next;

  assign xreq.ready = port_ready;
  assign port_take = xreq.valid && port_ready;
  assign port_divert = !park_room(xreq.dir, parked_count);
  assign release_take = release_valid && !clear && park_room(release_word.dir, parked_count);

  // The port's context is held when it has a request parked or held. The port is closed while
  // a held request is on its way back.
  always_comb begin
    port_hold = port_divert;
    for (int c = 0; c < NUM_PARKED; c++) begin
      if (parked_valid[c] && parked[c].ctx == xreq.ctx) begin
        port_hold = 1'b1;
      end
    end
    held_any_tail = 1'b0;
    for (int h = 0; h < NUM_HELD; h++) begin
      held_tail[h] = held_valid[h] && !held_linked[h] && (held_ctx[h] == xreq.ctx);
      if (held_tail[h]) begin
        port_hold = 1'b1;
        held_any_tail = 1'b1;
      end
    end
  end

  assign arrival = release_valid ? release_word : port_word;
  assign arrival_take = release_valid ? release_take : (port_take && !port_hold);

  logic [4:0] arrival_shift;
  logic arrival_ext_pi;
  assign arrival_shift  = arrival.layout.lba4k ? 5'd12 : 5'd9;
  assign arrival_ext_pi = arrival.layout.ms8 && arrival.layout.ext && arrival.layout.pi_xfer;

  always_comb begin
    arrival_request.ctx = arrival.ctx;
    arrival_request.dir = arrival.dir;
    arrival_request.first = arrival.first;
    arrival_request.chunk = arrival.chunk;
    arrival_request.byte_off = arrival.byte_off[11:0];
    arrival_request.nbytes = arrival.nbytes;
    arrival_request.prp1 = arrival.prp1;
    arrival_request.prp2 = arrival.prp2;
    arrival_request.layout = arrival.layout;
    arrival_request.blk_first = arrival.byte_off >> arrival_shift;
    arrival_request.lin = {1'b0, arrival.byte_off} +
        (arrival_ext_pi ? 33'(arrival.byte_off >> arrival_shift) << 3 : '0);
    arrival_request.host_len = 13'(arrival.nbytes) +
        (arrival_ext_pi ? 13'(arrival.nbytes >> arrival_shift) << 3 : '0);
    arrival_request.total_host = {1'b0, arrival.total_bytes} +
        (arrival_ext_pi ? 33'(arrival.total_bytes >> arrival_shift) << 3 : '0);
    arrival_request.pi_low = {1'b0, arrival.layout.mptr[31:0]} +
        {arrival_request.blk_first[28:0], 3'b000};
    if (!SGL_EN) begin
      arrival_request.layout.sgl  = 1'b0;
      arrival_request.layout.msgl = 1'b0;
    end
  end

  // HELD STORE
  // A list head may go back once its context has nothing parked and nothing on its way back
  // The compare with the parked and returning contexts is registered, so a head goes back a
  // cycle after its context is free. The entry cannot change meanwhile, since a slot is never
  // freed and written in the same cycle, and no request of a context with a list is parked.
  logic [NUM_HELD-1:0] held_alone_next;

  always_comb begin
    for (int h = 0; h < NUM_HELD; h++) begin
      held_alone_next[h] = held_valid[h] && held_head[h] &&
          !(release_valid && release_ctx == held_ctx[h]);
      for (int c = 0; c < NUM_PARKED; c++) begin
        if (parked_valid[c] && parked[c].ctx == held_ctx[h]) begin
          held_alone_next[h] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    held_free_found = 1'b0;
    held_free = '0;
    held_pick_found = 1'b0;
    held_pick = '0;
    for (int h = NUM_HELD - 1; h >= 0; h--) begin
      held_ready[h] = held_valid[h] && held_alone[h];
      if (!held_valid[h]) begin
        held_free_found = 1'b1;
        held_free = HeldW'(h);
      end
      if (held_ready[h]) begin
        held_pick_found = 1'b1;
        held_pick = HeldW'(h);
      end
    end
  end

  assign held_full = !held_free_found;
  assign held_release = held_pick_found && (!release_valid || release_take) && !clear;

  unv_ram_1r1w #(
      .DEPTH(NUM_HELD),
      .WIDTH($bits(unv_xreq_t))
  ) u_held (
      .clk  (clk),
      .re   (held_release),
      .raddr(held_pick),
      .rdata(release_word),
      .we   (port_take && port_hold),
      .waddr(held_free),
      .wdata(port_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_valid <= '0;
      held_alone <= '0;
      release_valid <= 1'b0;
    end else begin
      held_alone <= held_alone_next;
      if (held_release) begin
        held_valid[held_pick] <= 1'b0;
        if (held_linked[held_pick]) begin
          held_head[held_next[held_pick]] <= 1'b1;
        end
      end
      if (port_take && port_hold) begin
        held_valid[held_free] <= 1'b1;
        held_linked[held_free] <= 1'b0;
        held_ctx[held_free] <= xreq.ctx;
        // The list's tail leaving in this cycle hands its head place straight on
        held_head[held_free] <= !held_any_tail || (held_release && held_tail[held_pick]);
        for (int h = 0; h < NUM_HELD; h++) begin
          if (held_tail[h]) begin
            held_linked[h] <= 1'b1;
            held_next[h]   <= held_free;
          end
        end
      end
      if (held_release) begin
        release_valid <= 1'b1;
        release_ctx   <= held_ctx[held_pick];
      end else if (release_take) begin
        release_valid <= 1'b0;
      end
    end
  end

  // ENGINE CHOICE
  // An engine named by the dispatch register counts as busy, since its start is not yet
  // visible in its own state
  logic [NUM_ENGINES-1:0] engine_taken;

  always_comb begin
    engine_taken = engine_busy;
    if (disp_valid) begin
      engine_taken[disp_target] = 1'b1;
    end
  end

  // ENGINE POOLS
  // The first NUM_KEPT engines of each kind (pool 0) take a new context only for a
  // host-to-controller request, so Reads whose packets alternate, each reload waiting a host
  // latency, cannot evict the walks of the Writes. A bound context uses its engine in either pool.
  logic [NUM_ENGINES-1:0] engine_pool;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_pool[e] = engine_sgl[e] ? (e >= int'(NUM_PRP + NUM_KEPT)) : (e >= int'(NUM_KEPT));
    end
  end

  // Free and evictable engines of each kind and pool
  logic [1:0] free_found[2];
  logic [EngineW-1:0] free_engine[2][2];
  logic [1:0] evict_found[2];
  logic [EngineW-1:0] evict_engine[2][2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      free_found[k]  = '0;
      evict_found[k] = '0;
      for (int p = 0; p < 2; p++) begin
        free_engine[k][p]  = '0;
        evict_engine[k][p] = '0;
      end
    end
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (!engine_bound[e] && !engine_taken[e] && !engine_pending[e] && !engine_stale[e]) begin
        free_found[engine_sgl[e]][engine_pool[e]]  = 1'b1;
        free_engine[engine_sgl[e]][engine_pool[e]] = EngineW'(e);
      end
      if (engine_bound[e] && !engine_taken[e] && !engine_pending[e] && !engine_stale[e]) begin
        evict_found[engine_sgl[e]][engine_pool[e]]  = 1'b1;
        evict_engine[engine_sgl[e]][engine_pool[e]] = EngineW'(e);
      end
    end
  end

  // CANDIDATES: the parked requests, oldest first, then the arrival
  unv_xlat_req_t cand[Cands];
  logic [Cands-1:0] cand_valid;
  logic [Cands-1:0] cand_hit;
  logic [EngineW-1:0] cand_hit_engine[Cands];
  logic [Cands-1:0] cand_go;

  always_comb begin
    for (int c = 0; c < NUM_PARKED; c++) begin
      cand[c] = parked[c];
      cand_valid[c] = parked_valid[c];
    end
    cand[NUM_PARKED] = arrival_request;
    cand_valid[NUM_PARKED] = arrival_take;
  end

  always_comb begin
    for (int c = 0; c < Cands; c++) begin
      logic blocked;
      logic kind;
      cand_hit[c] = 1'b0;
      cand_hit_engine[c] = '0;
      kind = cand[c].layout.sgl;
      for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
        if (engine_bound[e] && engine_ctx[e] == cand[c].ctx && engine_sgl[e] == kind) begin
          cand_hit[c] = 1'b1;
          cand_hit_engine[c] = EngineW'(e);
        end
      end
      blocked = disp_valid && (disp_req.ctx == cand[c].ctx);
      for (int j = 0; j < c; j++) begin
        if (cand_valid[j] && cand[j].ctx == cand[c].ctx) begin
          blocked = 1'b1;
        end
      end
      // A new command restarts its walker with a read of the old one still out, which then
      // turns stale. A second restart waits for that read, since a tag tells only two
      // generations apart.
      if (cand_hit[c]) begin
        cand_go[c] = !engine_taken[cand_hit_engine[c]] &&
            !(cand[c].first && engine_stale[cand_hit_engine[c]]);
      end else begin
        cand_go[c] = free_found[kind][1] || evict_found[kind][1] ||
            ((cand[c].dir == DIR_H2C) && (free_found[kind][0] || evict_found[kind][0]));
      end
      cand_go[c] = cand_go[c] && cand_valid[c] && !blocked && !clear;
    end
  end

  // DISPATCH
  logic dispatch;
  logic [PickW-1:0] pick;
  unv_xlat_req_t req;
  logic [EngineW-1:0] target;
  logic target_reload;
  logic evict;
  logic [EngineW-1:0] evict_target;
  logic kept;  // a host-to-controller request takes a kept engine

  always_comb begin
    dispatch = 1'b0;
    pick = '0;
    for (int c = Cands - 1; c >= 0; c--) begin
      if (cand_go[c]) begin
        dispatch = 1'b1;
        pick = PickW'(c);
      end
    end
    req = cand[pick];
    kept = (req.dir == DIR_H2C) &&
        (free_found[req.layout.sgl][0] || evict_found[req.layout.sgl][0]);
    evict_target = evict_engine[req.layout.sgl][!kept];
    evict = 1'b0;
    target_reload = 1'b0;
    if (cand_hit[pick]) begin
      target = cand_hit_engine[pick];
    end else if (free_found[req.layout.sgl][!kept]) begin
      target = free_engine[req.layout.sgl][!kept];
      target_reload = !req.first;
    end else begin
      target = evict_target;
      target_reload = !req.first;
      evict = 1'b1;
    end
  end

  // DISPATCH REGISTER
  // The choice is registered, and the engines and position RAMs are driven from here, so the
  // wide request select does not reach their many loads in the same cycle. Each position RAM
  // has its own address registers.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      disp_valid <= 1'b0;
    end else begin
      disp_valid <= dispatch;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      disp_req <= req;
      disp_target <= target;
      disp_reload <= target_reload;
      disp_evict <= evict;
    end
    if (dispatch && target_reload && !req.layout.sgl) begin
      prp_raddr <= CtxIdxW'(req.ctx);
    end
    if (dispatch && target_reload && req.layout.sgl) begin
      sgl_raddr <= CtxIdxW'(req.ctx);
    end
    if (dispatch && evict && !req.layout.sgl) begin
      prp_waddr <= CtxIdxW'(engine_ctx[evict_target]);
    end
    if (dispatch && evict && req.layout.sgl) begin
      sgl_waddr <= CtxIdxW'(engine_ctx[evict_target]);
    end
  end

  // Parked list: the dispatched entry leaves, the rest close up, an arrival that waits joins
  logic parked_leave;
  logic parked_join;
  logic [ParkW-1:0] parked_rest;
  logic [ParkW-1:0] parked_count_next;

  assign parked_leave = dispatch && (pick != PickW'(NUM_PARKED));
  assign parked_join = arrival_take && !(dispatch && pick == PickW'(NUM_PARKED));
  assign parked_rest = parked_count - ParkW'(parked_leave);
  assign parked_count_next = parked_rest + ParkW'(parked_join);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      parked_valid <= '0;
      parked_count <= '0;
    end else begin
      for (int c = 0; c < NUM_PARKED; c++) begin
        if (parked_leave && c >= int'(pick)) begin
          if (c + 1 < NUM_PARKED) begin
            parked[c] <= parked[c+1];
            parked_valid[c] <= parked_valid[c+1];
          end else begin
            parked_valid[c] <= 1'b0;
          end
        end
      end
      if (parked_join) begin
        parked[parked_rest[ParkW-2:0]] <= arrival_request;
        parked_valid[parked_rest[ParkW-2:0]] <= 1'b1;
      end
      parked_count <= parked_count_next;
    end
  end

  // PORT READY
  // Low in every cleared cycle, while a held request returns, and when the parking places or
  // the held store will be full
  logic release_next;
  logic [NUM_HELD-1:0] held_valid_next;

  always_comb begin
    release_next = held_release || (release_valid && !release_take);
    held_valid_next = held_valid;
    if (held_release) begin
      held_valid_next[held_pick] = 1'b0;
    end
    if (port_take && port_hold) begin
      held_valid_next[held_free] = 1'b1;
    end
    port_ready_next = !clear_next && (clear || (!release_next && !(&held_valid_next) &&
        (parked_count_next != ParkW'(NUM_PARKED))));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_ready <= 1'b0;
    end else begin
      port_ready <= port_ready_next;
    end
  end

endmodule
