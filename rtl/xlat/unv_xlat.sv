// PRP and SGL walker producing host segments for each data unit.
module unv_xlat
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned NUM_ENGINES = 4,  // PRP walkers
    parameter int unsigned NUM_SGL_ENGINES = 4,  // SGL walkers, each with two list tags
    parameter int unsigned NUM_PARKED = 4  // requests waiting for their walker
) (
    input logic            clk,
    input logic            rst_n,
          unv_ctrl_if.unit ctrl,
          unv_xreq_if.xlat xreq,
          unv_seg_if.xlat  seg,
          unv_rd_if.client rd
);

  localparam int unsigned NumSgl = SGL_EN ? NUM_SGL_ENGINES : 0;
  localparam int unsigned NumAll = NUM_ENGINES + NumSgl;
  localparam int unsigned NumReq = NUM_ENGINES + 2 * NumSgl;
  localparam int unsigned PageW = 21;
  localparam int unsigned SaveW = PageW + (HADDR_W - 3) + 1 + STATUS_W;
  localparam int unsigned SglSaveW = 1 + 2 + HADDR_W + 32 + (HADDR_W - 3) + 28 + 1 + 32 + 1 +
      STATUS_W;
  localparam int unsigned EngineW = (NumAll > 1) ? $clog2(NumAll) : 1;
  localparam int unsigned SglW = (NumSgl > 1) ? $clog2(NumSgl) : 1;
  localparam int unsigned ReqW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FrameW = HADDR_W - 12;
  localparam int unsigned ParkW = $clog2(NUM_PARKED + 1);
  localparam int unsigned Cands = NUM_PARKED + 1;
  localparam int unsigned PickW = $clog2(Cands);

  logic clear;
  assign clear = ctrl.clear;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic               first;
    logic [CHUNK_W-1:0] chunk;
    logic [11:0]        byte_off;  // offset in the request's first 4 KiB
    logic [XLEN_W-1:0]  nbytes;
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
    unv_layout_t        layout;
    logic [31:0]        blk_first;
    logic [32:0]        lin;  // host linear offset, PI bytes counted in extended LBA
    logic [12:0]        host_len;
    logic [32:0]        total_host;
    logic [32:0]        pi_low;  // separate metadata: MPTR low word plus the block's offset
  } request_t;

  // PARKED REQUESTS
  // A request whose walker cannot take it at once waits here, oldest first, so requests of
  // other contexts pass one whose walker is busy. A request never passes an older one of its
  // own context. The offset sums of a request are made at the port and kept with it.
  request_t parked[NUM_PARKED];
  logic [NUM_PARKED-1:0] parked_valid;
  logic [ParkW-1:0] parked_count;
  request_t port_request;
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

  // ENGINE STATUS
  logic [NumAll-1:0] engine_busy;
  logic [NumAll-1:0] engine_bound;
  logic [NumAll-1:0] engine_pending;
  logic [NumAll-1:0] engine_sgl;
  logic [CTX_W-1:0] engine_ctx[NumAll];
  logic [NumAll-1:0] engine_start;

  always_comb begin
    for (int e = 0; e < NumAll; e++) begin
      engine_sgl[e] = (e >= NUM_ENGINES);
    end
  end

  // An engine named by the dispatch register counts as busy, since its start is not yet
  // visible in its own state
  logic disp_valid;
  request_t disp_req;
  logic [EngineW-1:0] disp_target;
  logic [NumAll-1:0] engine_taken;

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
    for (int e = NumAll - 1; e >= 0; e--) begin
      if (!engine_bound[e] && !engine_taken[e] && !engine_pending[e]) begin
        free_found[engine_sgl[e]] = 1'b1;
        free_engine[engine_sgl[e]] = EngineW'(e);
      end
      if (engine_bound[e] && !engine_taken[e] && !engine_pending[e]) begin
        evict_found[engine_sgl[e]] = 1'b1;
        evict_engine[engine_sgl[e]] = EngineW'(e);
      end
    end
  end

  // CANDIDATES: the parked requests, oldest first, then the port
  request_t cand[Cands];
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
      for (int e = NumAll - 1; e >= 0; e--) begin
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
      // A restart must not meet a stale list read of the previous command
      if (cand_hit[c]) begin
        cand_go[c] = !engine_taken[cand_hit_engine[c]] &&
            !(cand[c].first && engine_pending[cand_hit_engine[c]]);
      end else begin
        cand_go[c] = free_found[kind] || evict_found[kind];
      end
      cand_go[c] = cand_go[c] && cand_valid[c] && !blocked && !clear;
    end
  end

  // DISPATCH
  logic dispatch;
  logic [PickW-1:0] pick;
  request_t req;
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
  logic disp_reload;
  logic disp_evict;
  logic [CtxIdxW-1:0] prp_raddr;
  logic [CtxIdxW-1:0] prp_waddr;
  logic [CtxIdxW-1:0] sgl_raddr;
  logic [CtxIdxW-1:0] sgl_waddr;
  logic disp_go;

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

  assign disp_go = disp_valid && !clear;

  always_comb begin
    engine_start = '0;
    engine_start[disp_target] = disp_go;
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

  // CONTEXT POSITION RAMS
  logic [SaveW-1:0] prp_rdata;
  logic [SaveW-1:0] prp_save[NUM_ENGINES];
  logic [SglSaveW-1:0] sgl_rdata;
  logic [SglSaveW-1:0] sgl_save[NumSgl > 0 ? NumSgl : 1];

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SaveW)
  ) u_position (
      .clk  (clk),
      .re   (disp_go && disp_reload && !disp_req.layout.sgl),
      .raddr(prp_raddr),
      .rdata(prp_rdata),
      .we   (disp_go && disp_evict && !disp_req.layout.sgl),
      .waddr(prp_waddr),
      .wdata(prp_save[disp_target[$clog2(NUM_ENGINES)-1:0]])
  );

  if (NumSgl > 0) begin : g_sgl_ram
    logic [SglW-1:0] evict_sgl;
    assign evict_sgl = SglW'(disp_target - EngineW'(NUM_ENGINES));

    unv_ram_1r1w #(
        .DEPTH(NUM_CTX),
        .WIDTH(SglSaveW)
    ) u_sgl_position (
        .clk  (clk),
        .re   (disp_go && disp_reload && disp_req.layout.sgl),
        .raddr(sgl_raddr),
        .rdata(sgl_rdata),
        .we   (disp_go && disp_evict && disp_req.layout.sgl),
        .waddr(sgl_waddr),
        .wdata(sgl_save[evict_sgl])
    );
  end else begin : g_no_sgl_ram
    logic unused_sgl_addr;
    assign unused_sgl_addr = ^{sgl_raddr, sgl_waddr};
    assign sgl_rdata = '0;
    assign sgl_save[0] = '0;
  end

  // LIST READ PORT
  logic [NumReq-1:0] list_req;
  logic [NumReq-1:0] list_grant;
  logic [HADDR_W-1:0] list_addr[NumReq];
  logic [XLEN_W-1:0] list_len[NumReq];
  logic rd_slot;
  logic rd_free;
  logic [ReqW-1:0] rd_pointer;

  // No list or segment read starts during a reset drain, which waits for the reads it has
  // taken but does not issue new ones.
  assign rd_slot = !rd.req_valid || rd.req_ready;
  assign rd_free = rd_slot && !ctrl.quiesce;

  // An engine sees its start a cycle after the choice, so a read it has made ready in that
  // cycle belongs to its previous request. Such a read is not granted, and the start clears it.
  logic [NumReq-1:0] list_open;

  always_comb begin
    list_open = list_req;
    for (int e = 0; e < NumAll; e++) begin
      if (disp_valid && disp_target == EngineW'(e)) begin
        if (e < NUM_ENGINES) begin
          list_open[e] = 1'b0;
        end else begin
          list_open[2*e-NUM_ENGINES] = 1'b0;
          list_open[2*e-NUM_ENGINES+1] = 1'b0;
        end
      end
    end
  end

  // Round robin: the lowest request at or above the pointer, else the lowest of all
  always_comb begin
    logic [NumReq-1:0] upper;
    for (int k = 0; k < NumReq; k++) begin
      upper[k] = list_open[k] && (ReqW'(k) >= rd_pointer);
    end
    list_grant = '0;
    for (int k = NumReq - 1; k >= 0; k--) begin
      if ((|upper) ? upper[k] : list_open[k]) begin
        list_grant = '0;
        list_grant[k] = 1'b1;
      end
    end
    if (!rd_free || clear) begin
      list_grant = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd.req_valid <= 1'b0;
      rd_pointer   <= '0;
    end else if (rd_slot) begin
      rd.req_valid <= |list_grant;
      for (int r = 0; r < NumReq; r++) begin
        if (list_grant[r]) begin
          rd_pointer <= (r + 1 == NumReq) ? '0 : ReqW'(r + 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NumReq; r++) begin
      if (rd_free && list_grant[r]) begin
        rd.req_addr <= list_addr[r];
        rd.req_len  <= list_len[r];
        rd.req_tag  <= LTAG_W'(r);
      end
    end
  end

  // JOBS
  logic [NumAll-1:0] job_valid;
  logic [NumAll-1:0] job_ready;
  logic [CTX_W-1:0] job_ctx[NumAll];
  unv_dir_e job_dir[NumAll];
  logic [CHUNK_W-1:0] job_chunk[NumAll];
  logic job_err[NumAll];
  unv_status_t job_status[NumAll];
  logic [3*FrameW-1:0] job_frames[NumAll];
  logic [11:0] job_page_off[NumAll];
  logic [11:0] job_data_boff[NumAll];
  logic [5:0] job_pi_boff[NumAll];
  logic [XLEN_W-1:0] job_nbytes[NumAll];
  logic [3:0] job_nblocks[NumAll];
  logic job_lba4k[NumAll];
  logic job_ext_pi[NumAll];
  logic job_sep_pi[NumAll];
  logic job_msgl[NumAll];
  logic [HADDR_W-1:0] job_pi_addr[NumAll];

  // PRP ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    unv_xlat_walk #(
        .PAGE_W(PageW)
    ) u_walk (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (clear),
        .start          (engine_start[e]),
        .start_first    (disp_req.first),
        .start_reload   (disp_reload),
        .req_ctx        (disp_req.ctx),
        .req_dir        (disp_req.dir),
        .req_chunk      (disp_req.chunk),
        .req_byte_off   (disp_req.byte_off),
        .req_blk_first  (disp_req.blk_first),
        .req_lin        (disp_req.lin),
        .req_host_len   (disp_req.host_len),
        .req_total_host (disp_req.total_host),
        .req_pi_low     (disp_req.pi_low),
        .req_nbytes     (disp_req.nbytes),
        .req_prp1       (disp_req.prp1),
        .req_prp2       (disp_req.prp2),
        .req_layout     (disp_req.layout),
        .reload_state   (prp_rdata),
        .busy           (engine_busy[e]),
        .bound          (engine_bound[e]),
        .bound_ctx      (engine_ctx[e]),
        .read_pending   (engine_pending[e]),
        .save_state     (prp_save[e]),
        .list_req       (list_req[e]),
        .list_grant     (list_grant[e]),
        .list_addr      (list_addr[e]),
        .list_len       (list_len[e]),
        .list_rsp_valid (rd.rsp_valid && (rd.rsp_tag == LTAG_W'(e))),
        .list_rsp_data  (rd.rsp_data),
        .list_rsp_last  (rd.rsp_last),
        .list_rsp_err   (rd.rsp_err),
        .job_valid      (job_valid[e]),
        .job_ready      (job_ready[e]),
        .job_ctx        (job_ctx[e]),
        .job_dir        (job_dir[e]),
        .job_chunk      (job_chunk[e]),
        .job_err        (job_err[e]),
        .job_status     (job_status[e]),
        .job_frames     (job_frames[e]),
        .job_page_off   (job_page_off[e]),
        .job_data_boff  (job_data_boff[e]),
        .job_pi_boff    (job_pi_boff[e]),
        .job_nbytes     (job_nbytes[e]),
        .job_nblocks    (job_nblocks[e]),
        .job_lba4k      (job_lba4k[e]),
        .job_ext_pi     (job_ext_pi[e]),
        .job_sep_pi     (job_sep_pi[e]),
        .job_pi_addr    (job_pi_addr[e])
    );
    assign job_msgl[e] = 1'b0;
  end

  // SGL ENGINES
  logic [SglW-1:0] gen_engine;
  logic [1:0] gen_pop;
  logic [1:0] gen_wb;
  logic [HADDR_W-1:0] gen_wb_addr;
  logic [31:0] gen_wb_len;
  logic gen_done;
  logic gen_done_err;
  unv_status_t gen_done_status;

  logic [1:0] walk_head_valid[NumSgl > 0 ? NumSgl : 1];
  unv_xdesc_e walk_head_kind[NumSgl > 0 ? NumSgl : 1][2];
  logic [HADDR_W-1:0] walk_head_addr[NumSgl > 0 ? NumSgl : 1][2];
  logic [31:0] walk_head_len[NumSgl > 0 ? NumSgl : 1][2];

  for (genvar s = 0; s < NumSgl; s++) begin : g_sgl
    localparam int unsigned E = NUM_ENGINES + s;
    localparam int unsigned R = NUM_ENGINES + 2 * s;
    logic selected;
    logic [HADDR_W-1:0] walk_list_addr[2];
    logic [XLEN_W-1:0] walk_list_len[2];
    assign selected = (gen_engine == SglW'(s));
    assign list_addr[R] = walk_list_addr[0];
    assign list_addr[R+1] = walk_list_addr[1];
    assign list_len[R] = walk_list_len[0];
    assign list_len[R+1] = walk_list_len[1];

    unv_xlat_sgl u_sgl (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .start         (engine_start[E]),
        .start_first   (disp_req.first),
        .start_reload  (disp_reload),
        .req_ctx       (disp_req.ctx),
        .req_dir       (disp_req.dir),
        .req_chunk     (disp_req.chunk),
        .req_byte_off  (disp_req.byte_off),
        .req_blk_first (disp_req.blk_first),
        .req_lin       (disp_req.lin[31:0]),
        .req_host_len  (disp_req.host_len),
        .req_pi_low    (disp_req.pi_low),
        .req_nbytes    (disp_req.nbytes),
        .req_prp1      (disp_req.prp1),
        .req_prp2      (disp_req.prp2),
        .req_layout    (disp_req.layout),
        .reload_state  (sgl_rdata),
        .busy          (engine_busy[E]),
        .bound         (engine_bound[E]),
        .bound_ctx     (engine_ctx[E]),
        .read_pending  (engine_pending[E]),
        .save_state    (sgl_save[s]),
        .list_req      (list_req[R+1:R]),
        .list_grant    (list_grant[R+1:R]),
        .list_addr     (walk_list_addr),
        .list_len      (walk_list_len),
        .list_rsp_valid({
          rd.rsp_valid && (rd.rsp_tag == LTAG_W'(R + 1)),
          rd.rsp_valid && (rd.rsp_tag == LTAG_W'(R))
        }),
        .list_rsp_data (rd.rsp_data),
        .list_rsp_last (rd.rsp_last),
        .list_rsp_err  (rd.rsp_err),
        .job_valid     (job_valid[E]),
        .job_ready     (job_ready[E]),
        .job_ctx       (job_ctx[E]),
        .job_dir       (job_dir[E]),
        .job_chunk     (job_chunk[E]),
        .job_err       (job_err[E]),
        .job_status    (job_status[E]),
        .job_data_boff (job_data_boff[E]),
        .job_pi_boff   (job_pi_boff[E]),
        .job_nbytes    (job_nbytes[E]),
        .job_nblocks   (job_nblocks[E]),
        .job_lba4k     (job_lba4k[E]),
        .job_ext_pi    (job_ext_pi[E]),
        .job_sep_pi    (job_sep_pi[E]),
        .job_msgl      (job_msgl[E]),
        .job_pi_addr   (job_pi_addr[E]),
        .head_valid    (walk_head_valid[s]),
        .head_kind     (walk_head_kind[s]),
        .head_addr     (walk_head_addr[s]),
        .head_len      (walk_head_len[s]),
        .pop           (selected ? gen_pop : 2'b00),
        .wb            (selected ? gen_wb : 2'b00),
        .wb_addr       (gen_wb_addr),
        .wb_len        (gen_wb_len),
        .done          (selected && gen_done),
        .done_err      (gen_done_err),
        .done_status   (gen_done_status)
    );
    assign job_frames[E] = '0;
    assign job_page_off[E] = '0;
  end

  if (NumSgl == 0) begin : g_no_sgl
    logic unused_sgl;
    assign unused_sgl = ^{sgl_rdata, sgl_save[0], gen_pop, gen_wb, gen_wb_addr, gen_wb_len,
                          gen_done, gen_done_err, gen_done_status};
    assign walk_head_valid[0] = '0;
    for (genvar k = 0; k < 2; k++) begin : g_walk
      assign walk_head_kind[0][k] = XD_DATA;
      assign walk_head_addr[0][k] = '0;
      assign walk_head_len[0][k] = '0;
    end
  end

  // JOB SELECTION
  logic gen_ready;
  logic [EngineW-1:0] job_pointer;
  logic [EngineW-1:0] job_pick;
  logic job_any;

  always_comb begin
    logic [EngineW:0] e;
    job_any  = 1'b0;
    job_pick = '0;
    for (int k = NumAll - 1; k >= 0; k--) begin
      e = (EngineW + 1)'(job_pointer) + (EngineW + 1)'(k);
      if (e >= (EngineW + 1)'(NumAll)) begin
        e = e - (EngineW + 1)'(NumAll);
      end
      if (job_valid[e[EngineW-1:0]] &&
          ((job_dir[e[EngineW-1:0]] == DIR_H2C) ? seg.h2c_room : seg.c2h_room)) begin
        job_any  = 1'b1;
        job_pick = e[EngineW-1:0];
      end
    end
  end

  always_comb begin
    job_ready = '0;
    job_ready[job_pick] = gen_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      job_pointer <= '0;
    end else if (gen_ready) begin
      job_pointer <= (job_pick == EngineW'(NumAll - 1)) ? '0 : job_pick + 1'b1;
    end
  end

  // SEGMENT GENERATOR
  logic [SglW-1:0] job_sgl_index;
  assign job_sgl_index = SglW'(job_pick - EngineW'(NUM_ENGINES));

  unv_xlat_gen #(
      .ENGINE_W(SglW)
  ) u_gen (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .job_valid    (job_any),
      .job_ready    (gen_ready),
      .job_ctx      (job_ctx[job_pick]),
      .job_dir      (job_dir[job_pick]),
      .job_chunk    (job_chunk[job_pick]),
      .job_err      (job_err[job_pick]),
      .job_status   (job_status[job_pick]),
      .job_frames   (job_frames[job_pick]),
      .job_page_off (job_page_off[job_pick]),
      .job_data_boff(job_data_boff[job_pick]),
      .job_pi_boff  (job_pi_boff[job_pick]),
      .job_nbytes   (job_nbytes[job_pick]),
      .job_nblocks  (job_nblocks[job_pick]),
      .job_lba4k    (job_lba4k[job_pick]),
      .job_ext_pi   (job_ext_pi[job_pick]),
      .job_sep_pi   (job_sep_pi[job_pick]),
      .job_pi_addr  (job_pi_addr[job_pick]),
      .job_sgl      (engine_sgl[job_pick]),
      .job_msgl     (job_msgl[job_pick]),
      .job_engine   (job_sgl_index),
      .engine       (gen_engine),
      .head_valid   (walk_head_valid[gen_engine]),
      .head_kind    (walk_head_kind[gen_engine]),
      .head_addr    (walk_head_addr[gen_engine]),
      .head_len     (walk_head_len[gen_engine]),
      .pop          (gen_pop),
      .wb           (gen_wb),
      .wb_addr      (gen_wb_addr),
      .wb_len       (gen_wb_len),
      .done         (gen_done),
      .done_err     (gen_done_err),
      .done_status  (gen_done_status),
      .seg_valid    (seg.valid),
      .seg_ready    (seg.ready),
      .seg_ctx      (seg.ctx),
      .seg_dir      (seg.dir),
      .seg_haddr    (seg.haddr),
      .seg_len      (seg.len),
      .seg_target   (seg.target),
      .seg_chunk    (seg.chunk),
      .seg_boff     (seg.boff),
      .seg_last     (seg.last),
      .seg_err      (seg.err),
      .seg_status   (seg.status)
  );

endmodule
