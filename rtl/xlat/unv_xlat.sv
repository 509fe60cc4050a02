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

  logic clear;
  assign clear = ctrl.clear;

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
      .NUM_PARKED (NUM_PARKED)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .xreq          (xreq),
      .engine_busy   (engine_busy),
      .engine_bound  (engine_bound),
      .engine_pending(engine_pending),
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
