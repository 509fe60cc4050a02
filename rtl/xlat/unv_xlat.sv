// PRP and SGL walker producing host segments for each data unit.
module unv_xlat
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned NUM_ENGINES = 4  // a power of two
) (
    input logic            clk,
    input logic            rst_n,
          unv_ctrl_if.unit ctrl,
          unv_xreq_if.xlat xreq,
          unv_seg_if.xlat  seg,
          unv_rd_if.client rd
);

  localparam int unsigned PageW = 21;
  localparam int unsigned SaveW = PageW + (HADDR_W - 3) + 1 + STATUS_W;
  localparam int unsigned EngineW = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FrameW = HADDR_W - 12;

  // SGL descriptors are not walked in this version, so SGL_EN only keeps the parameter list
  logic unused_sgl;
  assign unused_sgl = SGL_EN;

  logic clear;
  assign clear = ctrl.clear;

  // REQUEST REGISTER
  logic in_valid;
  logic [CTX_W-1:0] in_ctx;
  unv_dir_e in_dir;
  logic in_first;
  logic [CHUNK_W-1:0] in_chunk;
  logic [31:0] in_byte_off;
  logic [XLEN_W-1:0] in_nbytes;
  logic [31:0] in_total_bytes;
  logic [HADDR_W-1:0] in_prp1;
  logic [HADDR_W-1:0] in_prp2;
  unv_layout_t in_layout;
  logic dispatch;

  assign xreq.ready = !in_valid && !clear;

  // A request that finds its engine ready is dispatched from the port, else it waits here
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid <= 1'b0;
    end else if (xreq.valid && xreq.ready) begin
      in_valid <= !dispatch;
    end else if (dispatch) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (xreq.valid && xreq.ready) begin
      in_ctx <= xreq.ctx;
      in_dir <= xreq.dir;
      in_first <= xreq.first;
      in_chunk <= xreq.chunk;
      in_byte_off <= xreq.byte_off;
      in_nbytes <= xreq.nbytes;
      in_total_bytes <= xreq.total_bytes;
      in_prp1 <= xreq.prp1;
      in_prp2 <= xreq.prp2;
      in_layout <= xreq.layout;
    end
  end

  // REQUEST SEEN BY DISPATCH
  logic req_valid;
  logic [CTX_W-1:0] req_ctx;
  unv_dir_e req_dir;
  logic req_first;
  logic [CHUNK_W-1:0] req_chunk;
  logic [31:0] req_byte_off;
  logic [XLEN_W-1:0] req_nbytes;
  logic [31:0] req_total_bytes;
  logic [HADDR_W-1:0] req_prp1;
  logic [HADDR_W-1:0] req_prp2;
  unv_layout_t req_layout;

  assign req_valid = in_valid || (xreq.valid && xreq.ready);
  assign req_ctx = in_valid ? in_ctx : xreq.ctx;
  assign req_dir = in_valid ? in_dir : xreq.dir;
  assign req_first = in_valid ? in_first : xreq.first;
  assign req_chunk = in_valid ? in_chunk : xreq.chunk;
  assign req_byte_off = in_valid ? in_byte_off : xreq.byte_off;
  assign req_nbytes = in_valid ? in_nbytes : xreq.nbytes;
  assign req_total_bytes = in_valid ? in_total_bytes : xreq.total_bytes;
  assign req_prp1 = in_valid ? in_prp1 : xreq.prp1;
  assign req_prp2 = in_valid ? in_prp2 : xreq.prp2;
  assign req_layout = in_valid ? in_layout : xreq.layout;

  // ENGINE STATUS
  logic [NUM_ENGINES-1:0] engine_busy;
  logic [NUM_ENGINES-1:0] engine_bound;
  logic [NUM_ENGINES-1:0] engine_pending;
  logic [CTX_W-1:0] engine_ctx[NUM_ENGINES];
  logic [SaveW-1:0] engine_save[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] engine_start;

  // DISPATCH
  logic hit;
  logic [EngineW-1:0] hit_engine;
  logic free_found;
  logic [EngineW-1:0] free_engine;
  logic evict_found;
  logic [EngineW-1:0] evict_engine;
  logic [EngineW-1:0] target;
  logic target_reload;
  logic evict;

  always_comb begin
    hit = 1'b0;
    hit_engine = '0;
    free_found = 1'b0;
    free_engine = '0;
    evict_found = 1'b0;
    evict_engine = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (engine_bound[e] && engine_ctx[e] == req_ctx) begin
        hit = 1'b1;
        hit_engine = EngineW'(e);
      end
      if (!engine_bound[e] && !engine_busy[e] && !engine_pending[e]) begin
        free_found  = 1'b1;
        free_engine = EngineW'(e);
      end
      if (engine_bound[e] && !engine_busy[e] && !engine_pending[e]) begin
        evict_found  = 1'b1;
        evict_engine = EngineW'(e);
      end
    end
  end

  always_comb begin
    dispatch = 1'b0;
    target = free_engine;
    target_reload = !req_first;
    evict = 1'b0;
    if (req_valid && !clear) begin
      if (hit) begin
        target = hit_engine;
        target_reload = 1'b0;
        // A restart must not meet a stale list read of the previous command
        dispatch = !engine_busy[hit_engine] && !(req_first && engine_pending[hit_engine]);
      end else if (free_found) begin
        dispatch = 1'b1;
      end else if (evict_found) begin
        target = evict_engine;
        evict = 1'b1;
        dispatch = 1'b1;
      end
    end
  end

  always_comb begin
    engine_start = '0;
    engine_start[target] = dispatch;
  end

  // CONTEXT POSITION RAM
  logic [SaveW-1:0] ctx_rdata;
  logic [CTX_W-1:0] evict_ctx;
  logic [SaveW-1:0] evict_save;

  assign evict_ctx  = engine_ctx[evict_engine];
  assign evict_save = engine_save[evict_engine];

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SaveW)
  ) u_position (
      .clk  (clk),
      .re   (dispatch && target_reload),
      .raddr(CtxIdxW'(req_ctx)),
      .rdata(ctx_rdata),
      .we   (dispatch && evict),
      .waddr(CtxIdxW'(evict_ctx)),
      .wdata(evict_save)
  );

  // LIST READ PORT
  logic [NUM_ENGINES-1:0] list_req;
  logic [NUM_ENGINES-1:0] list_grant;
  logic [HADDR_W-1:0] list_addr[NUM_ENGINES];
  logic [XLEN_W-1:0] list_len[NUM_ENGINES];
  logic rd_free;
  logic [EngineW-1:0] rd_pointer;

  assign rd_free = !rd.req_valid || rd.req_ready;

  always_comb begin
    logic [EngineW-1:0] e;
    list_grant = '0;
    for (int k = NUM_ENGINES - 1; k >= 0; k--) begin
      e = rd_pointer + EngineW'(k);
      if (list_req[e] && rd_free && !clear) begin
        list_grant = '0;
        list_grant[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd.req_valid <= 1'b0;
      rd_pointer   <= '0;
    end else if (rd_free) begin
      rd.req_valid <= |list_grant;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (list_grant[e]) begin
          rd_pointer <= EngineW'(e) + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (rd_free && list_grant[e]) begin
        rd.req_addr <= list_addr[e];
        rd.req_len  <= list_len[e];
        rd.req_tag  <= LTAG_W'(e);
      end
    end
  end

  // JOBS
  logic [NUM_ENGINES-1:0] job_valid;
  logic [NUM_ENGINES-1:0] job_ready;
  logic [CTX_W-1:0] job_ctx[NUM_ENGINES];
  unv_dir_e job_dir[NUM_ENGINES];
  logic [CHUNK_W-1:0] job_chunk[NUM_ENGINES];
  logic job_err[NUM_ENGINES];
  unv_status_t job_status[NUM_ENGINES];
  logic [3*FrameW-1:0] job_frames[NUM_ENGINES];
  logic [11:0] job_page_off[NUM_ENGINES];
  logic [11:0] job_data_boff[NUM_ENGINES];
  logic [5:0] job_pi_boff[NUM_ENGINES];
  logic [XLEN_W-1:0] job_nbytes[NUM_ENGINES];
  logic [3:0] job_nblocks[NUM_ENGINES];
  logic job_lba4k[NUM_ENGINES];
  logic job_ext_pi[NUM_ENGINES];
  logic job_sep_pi[NUM_ENGINES];
  logic [HADDR_W-1:0] job_pi_addr[NUM_ENGINES];

  // ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    unv_xlat_walk #(
        .PAGE_W(PageW)
    ) u_walk (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (clear),
        .start          (engine_start[e]),
        .start_first    (req_first),
        .start_reload   (target_reload),
        .req_ctx        (req_ctx),
        .req_dir        (req_dir),
        .req_chunk      (req_chunk),
        .req_byte_off   (req_byte_off),
        .req_nbytes     (req_nbytes),
        .req_total_bytes(req_total_bytes),
        .req_prp1       (req_prp1),
        .req_prp2       (req_prp2),
        .req_layout     (req_layout),
        .reload_state   (ctx_rdata),
        .busy           (engine_busy[e]),
        .bound          (engine_bound[e]),
        .bound_ctx      (engine_ctx[e]),
        .read_pending   (engine_pending[e]),
        .save_state     (engine_save[e]),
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
  end

  // JOB SELECTION
  logic gen_ready;
  logic [EngineW-1:0] job_pointer;
  logic [EngineW-1:0] job_pick;
  logic job_any;

  always_comb begin
    logic [EngineW-1:0] e;
    job_any  = 1'b0;
    job_pick = '0;
    for (int k = NUM_ENGINES - 1; k >= 0; k--) begin
      e = job_pointer + EngineW'(k);
      if (job_valid[e]) begin
        job_any  = 1'b1;
        job_pick = e;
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
      job_pointer <= job_pick + 1'b1;
    end
  end

  // SEGMENT GENERATOR
  unv_xlat_gen u_gen (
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
