// PRP and SGL walker producing host segments for each data unit.
module unv_xlat
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned NUM_ENGINES = 8,  // PRP walkers
    parameter int unsigned NUM_SGL_ENGINES = 8,  // SGL walkers, each with two list tags
    parameter int unsigned NUM_KEPT = 2,  // walkers of each kind kept for host reads
    parameter int unsigned NUM_PARKED = 4,  // requests waiting for their walker
    parameter int unsigned NUM_HELD = 32  // later requests of a context with one parked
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
  localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FrameW = HADDR_W - 12;

  // Every walker's list tags must fit the list ARID range
  initial begin
    if (NumReq > LTAG_NUM) begin
      $fatal(1, "unv_xlat needs %0d list tags, the ID range has %0d", NumReq, LTAG_NUM);
    end
  end

  // OWN CLEAR
  logic clear;
  logic clear_start;
  logic clear_func;

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (clear),
      .clear_start     (clear_start),
      .clear_func      (clear_func)
  );

  logic unused_clear;
  assign unused_clear = ^{clear_start, clear_func};

  // ENGINE STATUS
  logic [NumAll-1:0] engine_busy;
  logic [NumAll-1:0] engine_bound;
  logic [NumAll-1:0] engine_pending;
  logic [NumAll-1:0] engine_sgl;
  logic [NumAll-1:0] engine_stale;
  logic [CTX_W-1:0] engine_ctx[NumAll];
  logic [NumAll-1:0] engine_start;

  always_comb begin
    for (int e = 0; e < NumAll; e++) begin
      engine_sgl[e] = (e >= NUM_ENGINES);
    end
  end

  // PARKING AND DISPATCH
  logic disp_valid;
  unv_xlat_req_t disp_req;
  logic [EngineW-1:0] disp_target;
  logic disp_reload;
  logic disp_evict;
  logic [CtxIdxW-1:0] prp_raddr;
  logic [CtxIdxW-1:0] prp_waddr;
  logic [CtxIdxW-1:0] sgl_raddr;
  logic [CtxIdxW-1:0] sgl_waddr;
  logic disp_go;

  unv_xlat_dispatch #(
      .NUM_CTX    (NUM_CTX),
      .SGL_EN     (SGL_EN),
      .NUM_ENGINES(NumAll),
      .NUM_PRP    (NUM_ENGINES),
      .NUM_KEPT   (NUM_KEPT),
      .NUM_PARKED (NUM_PARKED),
      .NUM_HELD   (NUM_HELD)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .clear_next    (ctrl.clear_next),
      .xreq          (xreq),
      .engine_busy   (engine_busy),
      .engine_bound  (engine_bound),
      .engine_pending(engine_pending),
      .engine_stale  (engine_stale),
      .engine_sgl    (engine_sgl),
      .engine_ctx    (engine_ctx),
      .disp_valid    (disp_valid),
      .disp_req      (disp_req),
      .disp_target   (disp_target),
      .disp_reload   (disp_reload),
      .disp_evict    (disp_evict),
      .prp_raddr     (prp_raddr),
      .prp_waddr     (prp_waddr),
      .sgl_raddr     (sgl_raddr),
      .sgl_waddr     (sgl_waddr)
  );

  assign disp_go = disp_valid && !clear;

  always_comb begin
    engine_start = '0;
    engine_start[disp_target] = disp_go;
  end

  // A walker's list tags start a new generation with each new command
  logic [NumReq-1:0] tag_restart;

  always_comb begin
    for (int e = 0; e < NumAll; e++) begin
      if (e < NUM_ENGINES) begin
        tag_restart[e] = engine_start[e] && disp_req.first;
      end else begin
        tag_restart[2*e-NUM_ENGINES]   = engine_start[e] && disp_req.first;
        tag_restart[2*e-NUM_ENGINES+1] = engine_start[e] && disp_req.first;
      end
    end
  end

  // WALK END
  // The walks of a context stop once its completion is released
  logic [NumAll-1:0] engine_stop;

  always_comb begin
    for (int e = 0; e < NumAll; e++) begin
      engine_stop[e] = xreq.end_valid && engine_bound[e] && (engine_ctx[e] == xreq.end_ctx);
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
  logic [NumReq-1:0] rsp_hit;

  unv_xlat_list #(
      .NUM_ENGINES(NUM_ENGINES),
      .NUM_ALL    (NumAll),
      .NUM_REQ    (NumReq),
      .ENGINE_W   (EngineW)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .clear_next  (ctrl.clear_next),
      .quiesce     (ctrl.quiesce),
      .disp_valid  (disp_valid),
      .disp_target (disp_target),
      .tag_restart (tag_restart),
      .list_req    (list_req),
      .list_grant  (list_grant),
      .list_addr   (list_addr),
      .list_len    (list_len),
      .rsp_hit     (rsp_hit),
      .engine_stale(engine_stale),
      .list_wait   (xreq.list_wait),
      .rd          (rd)
  );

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
  logic [NumAll-1:0] job_cont;
  logic [2:0] job_cont_phase[NumAll];
  logic [XLEN_W-1:0] job_cont_left[NumAll];
  logic [6:0] job_cont_sep[NumAll];

  // PRP ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    unv_xlat_walk #(
        .PAGE_W(PageW)
    ) u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .start         (engine_start[e]),
        .start_first   (disp_req.first),
        .start_reload  (disp_reload),
        .req_ctx       (disp_req.ctx),
        .req_dir       (disp_req.dir),
        .req_chunk     (disp_req.chunk),
        .req_byte_off  (disp_req.byte_off),
        .req_blk_first (disp_req.blk_first),
        .req_lin       (disp_req.lin),
        .req_host_len  (disp_req.host_len),
        .req_total_host(disp_req.total_host),
        .req_pi_low    (disp_req.pi_low),
        .req_nbytes    (disp_req.nbytes),
        .req_prp1      (disp_req.prp1),
        .req_prp2      (disp_req.prp2),
        .req_layout    (disp_req.layout),
        .reload_state  (prp_rdata),
        .stop          (engine_stop[e]),
        .busy          (engine_busy[e]),
        .bound         (engine_bound[e]),
        .bound_ctx     (engine_ctx[e]),
        .read_pending  (engine_pending[e]),
        .save_state    (prp_save[e]),
        .list_req      (list_req[e]),
        .list_grant    (list_grant[e]),
        .list_addr     (list_addr[e]),
        .list_len      (list_len[e]),
        .list_rsp_valid(rsp_hit[e]),
        .list_rsp_data (rd.rsp_data),
        .list_rsp_last (rd.rsp_last),
        .list_rsp_err  (rd.rsp_err),
        .job_valid     (job_valid[e]),
        .job_ready     (job_ready[e]),
        .job_ctx       (job_ctx[e]),
        .job_dir       (job_dir[e]),
        .job_chunk     (job_chunk[e]),
        .job_err       (job_err[e]),
        .job_status    (job_status[e]),
        .job_frames    (job_frames[e]),
        .job_page_off  (job_page_off[e]),
        .job_data_boff (job_data_boff[e]),
        .job_pi_boff   (job_pi_boff[e]),
        .job_nbytes    (job_nbytes[e]),
        .job_nblocks   (job_nblocks[e]),
        .job_lba4k     (job_lba4k[e]),
        .job_ext_pi    (job_ext_pi[e]),
        .job_sep_pi    (job_sep_pi[e]),
        .job_pi_addr   (job_pi_addr[e])
    );
    assign job_msgl[e] = 1'b0;
    assign job_cont[e] = 1'b0;
    assign job_cont_phase[e] = '0;
    assign job_cont_left[e] = '0;
    assign job_cont_sep[e] = '0;
  end

  // SGL ENGINES
  // Each direction has a segment generator of its own, indexed by the direction's value
  logic [SglW-1:0] gen_engine[2];
  logic [1:0] gen_owns;  // a job is running, or its end is being reported
  logic [1:0] gen_pop[2];
  logic [1:0] gen_wb[2];
  logic [HADDR_W-1:0] gen_wb_addr[2];
  logic [31:0] gen_wb_len[2];
  logic [1:0] gen_done;
  logic [1:0] gen_done_err;
  unv_status_t gen_done_status[2];
  logic [1:0] gen_park;
  logic [2:0] gen_park_phase[2];
  logic [XLEN_W-1:0] gen_park_left[2];
  logic [6:0] gen_park_sep[2];
  logic [3:0] gen_park_blocks[2];
  logic [11:0] gen_park_data_boff[2];
  logic [5:0] gen_park_pi_boff[2];
  logic [HADDR_W-1:0] gen_park_pi_addr[2];

  logic [1:0] walk_head_valid[NumSgl > 0 ? NumSgl : 1];
  logic [1:0] walk_head_more[NumSgl > 0 ? NumSgl : 1];
  unv_xdesc_e walk_head_kind[NumSgl > 0 ? NumSgl : 1][2];
  logic [HADDR_W-1:0] walk_head_addr[NumSgl > 0 ? NumSgl : 1][2];
  logic [31:0] walk_head_len[NumSgl > 0 ? NumSgl : 1][2];

  for (genvar s = 0; s < NumSgl; s++) begin : g_sgl
    localparam int unsigned E = NUM_ENGINES + s;
    localparam int unsigned R = NUM_ENGINES + 2 * s;
    logic [1:0] mine;
    logic side;
    logic [HADDR_W-1:0] walk_list_addr[2];
    logic [XLEN_W-1:0] walk_list_len[2];
    assign mine[0] = gen_owns[0] && (gen_engine[0] == SglW'(s));
    assign mine[1] = gen_owns[1] && (gen_engine[1] == SglW'(s));
    assign side = mine[1];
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
        .fail          (seg.fail_valid && engine_bound[E] && (engine_ctx[E] == seg.fail_ctx)),
        .stop          (engine_stop[E]),
        .busy          (engine_busy[E]),
        .bound         (engine_bound[E]),
        .bound_ctx     (engine_ctx[E]),
        .read_pending  (engine_pending[E]),
        .save_state    (sgl_save[s]),
        .list_req      (list_req[R+1:R]),
        .list_grant    (list_grant[R+1:R]),
        .list_addr     (walk_list_addr),
        .list_len      (walk_list_len),
        .list_rsp_valid(rsp_hit[R+1:R]),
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
        .job_cont      (job_cont[E]),
        .job_cont_phase(job_cont_phase[E]),
        .job_cont_left (job_cont_left[E]),
        .job_cont_sep  (job_cont_sep[E]),
        .head_valid    (walk_head_valid[s]),
        .head_more     (walk_head_more[s]),
        .head_kind     (walk_head_kind[s]),
        .head_addr     (walk_head_addr[s]),
        .head_len      (walk_head_len[s]),
        .pop           (mine[side] ? gen_pop[side] : 2'b00),
        .wb            (mine[side] ? gen_wb[side] : 2'b00),
        .wb_addr       (gen_wb_addr[side]),
        .wb_len        (gen_wb_len[side]),
        .done          (mine[side] && gen_done[side]),
        .done_err      (gen_done_err[side]),
        .done_status   (gen_done_status[side]),
        .park          (mine[side] && gen_park[side]),
        .park_phase    (gen_park_phase[side]),
        .park_left     (gen_park_left[side]),
        .park_sep      (gen_park_sep[side]),
        .park_blocks   (gen_park_blocks[side]),
        .park_data_boff(gen_park_data_boff[side]),
        .park_pi_boff  (gen_park_pi_boff[side]),
        .park_pi_addr  (gen_park_pi_addr[side])
    );
    assign job_frames[E]   = '0;
    assign job_page_off[E] = '0;
  end

  if (NumSgl == 0) begin : g_no_sgl
    logic unused_sgl;
    assign unused_sgl = ^{sgl_rdata, sgl_save[0], gen_owns, gen_pop[0], gen_pop[1], gen_wb[0],
                          gen_wb[1], gen_wb_addr[0], gen_wb_addr[1], gen_wb_len[0],
                          gen_wb_len[1], gen_done, gen_done_err, gen_done_status[0],
                          gen_done_status[1], gen_engine[0], gen_engine[1], gen_park,
                          gen_park_phase[0], gen_park_phase[1], gen_park_left[0],
                          gen_park_left[1], gen_park_sep[0], gen_park_sep[1],
                          gen_park_blocks[0], gen_park_blocks[1], gen_park_data_boff[0],
                          gen_park_data_boff[1], gen_park_pi_boff[0], gen_park_pi_boff[1],
                          gen_park_pi_addr[0], gen_park_pi_addr[1], seg.fail_valid,
                          seg.fail_ctx};
    assign walk_head_valid[0] = '0;
    assign walk_head_more[0] = '0;
    for (genvar k = 0; k < 2; k++) begin : g_walk
      assign walk_head_kind[0][k] = XD_DATA;
      assign walk_head_addr[0][k] = '0;
      assign walk_head_len[0][k]  = '0;
    end
  end

  // JOB SELECTION
  logic [1:0] gen_ready;
  logic [1:0] room;
  logic [EngineW-1:0] job_pointer[2];
  logic [EngineW-1:0] job_pick[2];
  logic [1:0] job_any;

  assign room[DIR_H2C] = seg.h2c_room;
  assign room[DIR_C2H] = seg.c2h_room;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      logic [EngineW:0] e;
      job_any[d]  = 1'b0;
      job_pick[d] = '0;
      for (int k = NumAll - 1; k >= 0; k--) begin
        e = (EngineW + 1)'(job_pointer[d]) + (EngineW + 1)'(k);
        if (e >= (EngineW + 1)'(NumAll)) begin
          e = e - (EngineW + 1)'(NumAll);
        end
        if (job_valid[e[EngineW-1:0]] && (job_dir[e[EngineW-1:0]] == unv_dir_e'(d)) && room[d])
        begin
          job_any[d]  = 1'b1;
          job_pick[d] = e[EngineW-1:0];
        end
      end
    end
  end

  always_comb begin
    job_ready = '0;
    for (int d = 0; d < 2; d++) begin
      if (gen_ready[d]) begin
        job_ready[job_pick[d]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (!rst_n || clear) begin
        job_pointer[d] <= '0;
      end else if (gen_ready[d]) begin
        job_pointer[d] <= (job_pick[d] == EngineW'(NumAll - 1)) ? '0 : job_pick[d] + 1'b1;
      end
    end
  end

  // SEGMENT GENERATORS
  logic [1:0] out_valid;
  logic [1:0] out_ready;
  logic [CTX_W-1:0] out_ctx[2];
  unv_dir_e out_dir[2];
  logic [HADDR_W-1:0] out_haddr[2];
  logic [XLEN_W-1:0] out_len[2];
  unv_seg_target_e out_target[2];
  logic [CHUNK_W-1:0] out_chunk[2];
  logic [11:0] out_boff[2];
  logic [1:0] out_last;
  logic [1:0] out_more;
  logic [1:0] out_err;
  unv_status_t out_status[2];

  for (genvar d = 0; d < 2; d++) begin : g_gen
    logic [EngineW-1:0] pick;
    logic [SglW-1:0] sgl_index;
    assign pick = job_pick[d];
    assign sgl_index = SglW'(pick - EngineW'(NUM_ENGINES));

    unv_xlat_gen #(
        .ENGINE_W(SglW)
    ) u_gen (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .clear_next    (ctrl.clear_next),
        .job_valid     (job_any[d]),
        .job_ready     (gen_ready[d]),
        .job_ctx       (job_ctx[pick]),
        .job_dir       (job_dir[pick]),
        .job_chunk     (job_chunk[pick]),
        .job_err       (job_err[pick]),
        .job_status    (job_status[pick]),
        .job_frames    (job_frames[pick]),
        .job_page_off  (job_page_off[pick]),
        .job_data_boff (job_data_boff[pick]),
        .job_pi_boff   (job_pi_boff[pick]),
        .job_nbytes    (job_nbytes[pick]),
        .job_nblocks   (job_nblocks[pick]),
        .job_lba4k     (job_lba4k[pick]),
        .job_ext_pi    (job_ext_pi[pick]),
        .job_sep_pi    (job_sep_pi[pick]),
        .job_pi_addr   (job_pi_addr[pick]),
        .job_sgl       (engine_sgl[pick]),
        .job_msgl      (job_msgl[pick]),
        .job_engine    (sgl_index),
        .job_cont      (job_cont[pick]),
        .job_cont_phase(job_cont_phase[pick]),
        .job_cont_left (job_cont_left[pick]),
        .job_cont_sep  (job_cont_sep[pick]),
        .engine        (gen_engine[d]),
        .owns          (gen_owns[d]),
        .head_valid    (walk_head_valid[gen_engine[d]]),
        .head_more     (walk_head_more[gen_engine[d]]),
        .head_kind     (walk_head_kind[gen_engine[d]]),
        .head_addr     (walk_head_addr[gen_engine[d]]),
        .head_len      (walk_head_len[gen_engine[d]]),
        .pop           (gen_pop[d]),
        .wb            (gen_wb[d]),
        .wb_addr       (gen_wb_addr[d]),
        .wb_len        (gen_wb_len[d]),
        .done          (gen_done[d]),
        .done_err      (gen_done_err[d]),
        .done_status   (gen_done_status[d]),
        .park          (gen_park[d]),
        .park_phase    (gen_park_phase[d]),
        .park_left     (gen_park_left[d]),
        .park_sep      (gen_park_sep[d]),
        .park_blocks   (gen_park_blocks[d]),
        .park_data_boff(gen_park_data_boff[d]),
        .park_pi_boff  (gen_park_pi_boff[d]),
        .park_pi_addr  (gen_park_pi_addr[d]),
        .seg_valid     (out_valid[d]),
        .seg_ready     (out_ready[d]),
        .seg_ctx       (out_ctx[d]),
        .seg_dir       (out_dir[d]),
        .seg_haddr     (out_haddr[d]),
        .seg_len       (out_len[d]),
        .seg_target    (out_target[d]),
        .seg_chunk     (out_chunk[d]),
        .seg_boff      (out_boff[d]),
        .seg_last      (out_last[d]),
        .seg_more      (out_more[d]),
        .seg_err       (out_err[d]),
        .seg_status    (out_status[d])
    );
  end

  // SEGMENT PORT
  // The generators take turns a segment at a time into a two-entry queue whose head is a
  // register, so the port leaves from flops. The queue empties at the clear's announcement,
  // so the valid is low from the clear's first cycle.
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic [HADDR_W-1:0] haddr;
    logic [XLEN_W-1:0]  len;
    unv_seg_target_e    target;
    logic [CHUNK_W-1:0] chunk;
    logic [11:0]        boff;
    logic               last;
    logic               more;
    logic               err;
    unv_status_t        status;
  } seg_t;

  seg_t out_in;
  seg_t out_head;
  logic out_turn;
  logic out_side;
  logic out_push;
  logic out_empty;
  logic out_full;

  assign out_side = (out_valid == 2'b11) ? out_turn : out_valid[1];
  assign out_push = |out_valid && !out_full;
  assign out_ready[0] = !out_full && !out_side;
  assign out_ready[1] = !out_full && out_side;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_turn <= 1'b0;
    end else if (out_push) begin
      out_turn <= !out_side;
    end
  end

  always_comb begin
    out_in.ctx    = out_ctx[out_side];
    out_in.dir    = out_dir[out_side];
    out_in.haddr  = out_haddr[out_side];
    out_in.len    = out_len[out_side];
    out_in.target = out_target[out_side];
    out_in.chunk  = out_chunk[out_side];
    out_in.boff   = out_boff[out_side];
    out_in.last   = out_last[out_side];
    out_in.more   = out_more[out_side];
    out_in.err    = out_err[out_side];
    out_in.status = out_status[out_side];
  end

  unv_fifo #(
      .WIDTH   ($bits(seg_t)),
      .DEPTH   (2),
      .HEAD_REG(1'b1)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear || ctrl.clear_next),
      .push       (out_push),
      .push_data  (out_in),
      .pop        (seg.valid && seg.ready),
      .head       (out_head),
      .empty      (out_empty),
      .full       (out_full),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  assign seg.valid  = !out_empty;
  assign seg.ctx    = out_head.ctx;
  assign seg.dir    = out_head.dir;
  assign seg.haddr  = out_head.haddr;
  assign seg.len    = out_head.len;
  assign seg.target = out_head.target;
  assign seg.chunk  = out_head.chunk;
  assign seg.boff   = out_head.boff;
  assign seg.last   = out_head.last;
  assign seg.more   = out_head.more;
  assign seg.err    = out_head.err;
  assign seg.status = out_head.status;

endmodule
