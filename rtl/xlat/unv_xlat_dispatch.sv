// Request parking and the registered choice of the next request and its walker.
module unv_xlat_dispatch
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned NUM_ENGINES = 8,  // PRP walkers, then SGL walkers
    parameter int unsigned NUM_PARKED = 4,
    localparam int unsigned EngineW = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1,
    localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
          unv_xreq_if.xlat xreq,

    // ENGINE STATUS
    input logic [NUM_ENGINES-1:0] engine_busy,
    input logic [NUM_ENGINES-1:0] engine_bound,
    input logic [NUM_ENGINES-1:0] engine_pending,
    input logic [NUM_ENGINES-1:0] engine_stale,    // a read of an older command is out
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

  // PARKED REQUESTS
  // A request whose walker cannot take it at once waits here, oldest first, so requests of
  // other contexts pass one whose walker is busy. A request never passes an older one of its
  // own context. The offset sums of a request are made at the port and kept with it.
  unv_xlat_req_t parked[NUM_PARKED];
  logic [NUM_PARKED-1:0] parked_valid;
  logic [ParkW-1:0] parked_count;
  unv_xlat_req_t port_request;
  logic port_take;

  // The last parked place is kept for host reads, which controller-to-host requests would fill
  assign xreq.ready = !clear && ((xreq.dir == DIR_H2C) ? (parked_count != ParkW'(NUM_PARKED)) :
      (parked_count < ParkW'(NUM_PARKED - 1)));
  assign port_take = xreq.valid && xreq.ready;

  logic [4:0] port_shift;
  logic port_ext_pi;
  assign port_shift  = xreq.layout.lba4k ? 5'd12 : 5'd9;
  assign port_ext_pi = xreq.layout.ms8 && xreq.layout.ext && xreq.layout.pi_xfer;

  always_comb begin
    port_request.ctx = xreq.ctx;
    port_request.dir = xreq.dir;
    port_request.first = xreq.first;
    port_request.chunk = xreq.chunk;
    port_request.byte_off = xreq.byte_off[11:0];
    port_request.nbytes = xreq.nbytes;
    port_request.prp1 = xreq.prp1;
    port_request.prp2 = xreq.prp2;
    port_request.layout = xreq.layout;
    port_request.blk_first = xreq.byte_off >> port_shift;
    port_request.lin = {1'b0, xreq.byte_off} +
        (port_ext_pi ? 33'(xreq.byte_off >> port_shift) << 3 : '0);
    port_request.host_len = 13'(xreq.nbytes) +
        (port_ext_pi ? 13'(xreq.nbytes >> port_shift) << 3 : '0);
    port_request.total_host = {1'b0, xreq.total_bytes} +
        (port_ext_pi ? 33'(xreq.total_bytes >> port_shift) << 3 : '0);
    port_request.pi_low = {1'b0, xreq.layout.mptr[31:0]} +
        {port_request.blk_first[28:0], 3'b000};
    if (!SGL_EN) begin
      port_request.layout.sgl  = 1'b0;
      port_request.layout.msgl = 1'b0;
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

  // Free and evictable engines of each kind
  logic [1:0] free_found;
  logic [EngineW-1:0] free_engine[2];
  logic [1:0] evict_found;
  logic [EngineW-1:0] evict_engine[2];

  always_comb begin
    free_found = '0;
    evict_found = '0;
    for (int k = 0; k < 2; k++) begin
      free_engine[k]  = '0;
      evict_engine[k] = '0;
    end
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (!engine_bound[e] && !engine_taken[e] && !engine_pending[e] && !engine_stale[e]) begin
        free_found[engine_sgl[e]] = 1'b1;
        free_engine[engine_sgl[e]] = EngineW'(e);
      end
      if (engine_bound[e] && !engine_taken[e] && !engine_pending[e] && !engine_stale[e]) begin
        evict_found[engine_sgl[e]] = 1'b1;
        evict_engine[engine_sgl[e]] = EngineW'(e);
      end
    end
  end

  // CANDIDATES: the parked requests, oldest first, then the port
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
    cand[NUM_PARKED] = port_request;
    cand_valid[NUM_PARKED] = port_take;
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
        cand_go[c] = free_found[kind] || evict_found[kind];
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
    evict_target = evict_engine[req.layout.sgl];
    evict = 1'b0;
    target_reload = 1'b0;
    if (cand_hit[pick]) begin
      target = cand_hit_engine[pick];
    end else if (free_found[req.layout.sgl]) begin
      target = free_engine[req.layout.sgl];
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

  // Parked list: the dispatched entry leaves, the rest close up, a waiting port request joins
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      parked_valid <= '0;
      parked_count <= '0;
    end else begin
      logic [ParkW-1:0] count;
      logic leave;
      leave = dispatch && (pick != PickW'(NUM_PARKED));
      count = parked_count - ParkW'(leave);
      for (int c = 0; c < NUM_PARKED; c++) begin
        if (leave && c >= int'(pick)) begin
          if (c + 1 < NUM_PARKED) begin
            parked[c] <= parked[c+1];
            parked_valid[c] <= parked_valid[c+1];
          end else begin
            parked_valid[c] <= 1'b0;
          end
        end
      end
      if (port_take && !(dispatch && pick == PickW'(NUM_PARKED))) begin
        parked[count[ParkW-2:0]] <= port_request;
        parked_valid[count[ParkW-2:0]] <= 1'b1;
        count = count + 1'b1;
      end
      parked_count <= count;
    end
  end

endmodule
