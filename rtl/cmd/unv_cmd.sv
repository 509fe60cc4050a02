// Command context table, decode, FTL command issue and data-unit scheduling.
module unv_cmd
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter int unsigned RD_PAUSE_UNITS = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
           unv_ctrl_if.cmd                      ctrl,
           unv_fwcfg_if.unit                    fwcfg,
           unv_qstate_if.reader                 qstate,
           unv_sqe_if.cmd                       sqe,
           unv_mbox_if.cmd                      mbox,
           unv_fwcpl_if.cmd                     fwcpl,
           unv_fwxfer_if.cmd                    fwxfer,
           unv_xreq_if.cmd                      xreq,
           unv_xdone_if.cmd                     xdone,
           unv_chunk_if.client                  chunk,
           unv_egr_if.cmd                       egr,
           unv_ing_if.cmd                       ing,
           unv_cplreq_if.cmd                    cplreq,
           unv_errlog_if.cmd                    errlog,
    output logic                                ftl_cmd_valid,
    input  logic                                ftl_cmd_ready,
    output logic                [    CTX_W-1:0] ftl_cmd_tag,
    output logic                [   NSID_W-1:0] ftl_cmd_nsid,
    output logic                [    LBA_W-1:0] ftl_cmd_slba,
    output logic                [    NLB_W-1:0] ftl_cmd_nlb,
    output logic                [FTL_OPC_W-1:0] ftl_cmd_opc,
    output logic                                ftl_cmd_fua,
    output logic                                ftl_cmd_pi,
    input  logic                                ftl_cpl_valid,
    output logic                                ftl_cpl_ready,
    input  logic                [    CTX_W-1:0] ftl_cpl_tag,
    input  logic                [ STATUS_W-1:0] ftl_cpl_status,
    output logic                                ftl_rd_pause_valid,
    input  logic                                ftl_rd_pause_ready,
    output logic                [    CTX_W-1:0] ftl_rd_pause_tag,
    output logic                                ftl_rd_pause_on
);

  localparam int unsigned WqDepth = 2;
  localparam int unsigned WqCountW = $clog2(WqDepth + 1);
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned AllocColW = CtxAddrW / 2;
  localparam int unsigned AllocRows = 1 << (CtxAddrW - AllocColW);
  localparam int unsigned AllocCols = 1 << AllocColW;

  // INTERNAL CONNECTIONS
  logic alloc_valid;
  logic [CTX_W-1:0] alloc_ctx;
  logic [QID_W-1:0] alloc_sqid;
  logic [15:0] alloc_cid;
  logic alloc_is_read;
  logic alloc_uncounted;
  unv_cmd_data_t alloc_data;
  logic [AllocRows-1:0] alloc_row;
  logic [AllocRows-1:0] alloc_read_row;
  logic [AllocRows-1:0] alloc_uncounted_row;
  logic [AllocCols-1:0] alloc_col;
  logic [NUM_CTX-1:0] alloc_bits;
  logic [NUM_CTX-1:0] alloc_read_bits;
  logic [NUM_CTX-1:0] alloc_uncounted_bits;
  logic fail_valid;
  logic fail_ready;
  logic [CTX_W-1:0] fail_ctx;
  unv_status_t fail_status;
  logic [31:0] fail_dw0;
  logic wq_push;
  unv_cmd_wcmd_t wq_cmd;
  logic [WqCountW-1:0] wq_free;
  logic ret_valid;
  logic [CTX_W-1:0] ret_ctx;
  logic ret_credit;
  logic decode_busy;
  logic flush_active;
  logic [CTX_W-1:0] flush_ctx;
  logic release_valid;
  logic release_ready;
  logic [CTX_W-1:0] release_ctx;
  logic [CHUNK_W-1:0] release_chunk;
  logic release_issue;
  logic release_err;
  unv_status_t release_status;
  logic [NLB_W-1:0] release_pos;
  logic [NLB_W-1:0] cpl_pos;
  logic term_valid;
  logic term_ready;
  logic [CTX_W-1:0] term_ctx;
  logic [CTX_W-1:0] query_ctx;
  logic query_exclude;
  logic [CHUNK_W-1:0] query_chunk;
  logic query_busy;
  logic query_pending;
  logic ftl_evt_valid;
  logic [CTX_W-1:0] ftl_evt_ctx;
  logic ftl_evt_err;
  logic fwxfer_busy;
  unv_xreq_t xreq_out;
  logic info_valid;
  logic [CTX_W-1:0] info_ctx;
  logic info_hw;
  logic [NSID_W-1:0] info_nsid;
  logic [LBA_W-1:0] info_slba;
  logic [15:0] info_location;
  unv_cmd_blk_t blk_in;
  logic ftl_cpl_take;

  // CLEAR STAGE
  logic clear;
  logic clear_next;
  logic clear_start_unused;
  logic clear_func_unused;

  assign clear_next = ctrl.clear_next;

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

  // DECODE AND FTL ISSUE
  unv_cmd_decode #(
      .NQ      (NQ),
      .NUM_CTX (NUM_CTX),
      .SGL_EN  (SGL_EN),
      .PI_EN   (PI_EN),
      .WQ_DEPTH(WqDepth)
  ) u_decode (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .clear_next         (clear_next),
      .quiesce            (ctrl.quiesce),
      .shutdown           (ctrl.shutdown),
      .fetch_cfs          (ctrl.fetch_cfs),
      .cmd_busy           (ctrl.cmd_busy || ctrl.dma_busy || sqe.pending || cplreq.busy),
      .mdts               (fwcfg.mdts),
      .ns                 (fwcfg.ns),
      .sq_valid           (qstate.sq_valid),
      .sq_tail            (qstate.sq_tail),
      .sq_head            (qstate.sq_head),
      .sq_size            (qstate.sq_size),
      .sqe_pending        (sqe.pending),
      .sqe_valid          (sqe.valid),
      .sqe_ready          (sqe.ready),
      .sqe_sqid           (sqe.sqid),
      .sqe_entry          (sqe.entry),
      .sqe_ctx_free       (sqe.ctx_free),
      .mbox_valid         (mbox.valid),
      .mbox_ready         (mbox.ready),
      .mbox_ctx           (mbox.ctx),
      .mbox_sqid          (mbox.sqid),
      .mbox_sqe           (mbox.sqe),
      .cfg_valid          (ing.cfg_valid),
      .cfg_ctx            (ing.cfg_ctx),
      .cfg_lba4k          (ing.cfg_lba4k),
      .cfg_nlb            (ing.cfg_nlb),
      .cfg_pi_en          (ing.cfg_pi_en),
      .cfg_picfg          (ing.cfg_picfg),
      .ftl_cmd_valid      (ftl_cmd_valid),
      .ftl_cmd_ready      (ftl_cmd_ready),
      .ftl_cmd_tag        (ftl_cmd_tag),
      .ftl_cmd_nsid       (ftl_cmd_nsid),
      .ftl_cmd_slba       (ftl_cmd_slba),
      .ftl_cmd_nlb        (ftl_cmd_nlb),
      .ftl_cmd_opc        (ftl_cmd_opc),
      .ftl_cmd_fua        (ftl_cmd_fua),
      .ftl_cmd_pi         (ftl_cmd_pi),
      .ftl_done_valid     (ftl_cpl_take),
      .ftl_done_ctx       (ftl_cpl_tag),
      .cpl_done_valid     (cplreq.valid && cplreq.ready),
      .cpl_done_ctx       (cplreq.req.ctx),
      .cpl_done_status    (cplreq.req.status),
      .alloc_valid        (alloc_valid),
      .alloc_ctx          (alloc_ctx),
      .alloc_sqid         (alloc_sqid),
      .alloc_cid          (alloc_cid),
      .alloc_is_read      (alloc_is_read),
      .alloc_uncounted    (alloc_uncounted),
      .alloc_data         (alloc_data),
      .alloc_row          (alloc_row),
      .alloc_read_row     (alloc_read_row),
      .alloc_uncounted_row(alloc_uncounted_row),
      .alloc_col          (alloc_col),
      .info_valid         (info_valid),
      .info_ctx           (info_ctx),
      .info_hw            (info_hw),
      .info_nsid          (info_nsid),
      .info_slba          (info_slba),
      .info_location      (info_location),
      .fail_valid         (fail_valid),
      .fail_ready         (fail_ready),
      .fail_ctx           (fail_ctx),
      .fail_status        (fail_status),
      .fail_dw0           (fail_dw0),
      .wq_push            (wq_push),
      .wq_cmd             (wq_cmd),
      .wq_free            (wq_free),
      .ret_valid          (ret_valid),
      .ret_ctx            (ret_ctx),
      .ret_credit         (ret_credit),
      .decode_busy        (decode_busy),
      .flush_active       (flush_active),
      .flush_ctx          (flush_ctx)
  );

  // ALLOCATED CONTEXT FLAGS
  // Each flag bit is a row and column AND of predecoded flops, so no net carries the binary
  // context to every flag of the unit
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      alloc_bits[c] = alloc_row[c>>AllocColW] && alloc_col[c%AllocCols];
      alloc_read_bits[c] = alloc_read_row[c>>AllocColW] && alloc_col[c%AllocCols];
      alloc_uncounted_bits[c] = alloc_uncounted_row[c>>AllocColW] && alloc_col[c%AllocCols];
    end
  end

  // DATA UNITS
  assign blk_in.ctx = ing.blk_ctx;
  assign blk_in.chunk = ing.blk_chunk;
  assign blk_in.last = ing.blk_last;
  assign blk_in.status = ing.blk_status;
  assign blk_in.pos = ing.blk_pos;

  unv_cmd_data #(
      .NUM_CTX (NUM_CTX),
      .WQ_DEPTH(WqDepth)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .clear_next        (clear_next),
      .alloc_valid       (alloc_valid),
      .alloc_ctx         (alloc_ctx),
      .alloc_data        (alloc_data),
      .alloc_bits        (alloc_bits),
      .wq_push           (wq_push),
      .wq_cmd            (wq_cmd),
      .wq_free           (wq_free),
      .wr_quota          (fwcfg.wr_quota),
      .xreq_valid        (xreq.valid),
      .xreq_ready        (xreq.ready),
      .xreq_out          (xreq_out),
      .xdone_valid       (xdone.valid),
      .xdone_ctx         (xdone.ctx),
      .xdone_dir         (xdone.dir),
      .xdone_chunk       (xdone.chunk),
      .xdone_status      (xdone.status),
      .issued_valid      (xdone.issued_valid),
      .issued_chunk      (xdone.issued_chunk),
      .issued_drained    (xdone.issued_drained),
      .chunk_alloc_valid (chunk.alloc_valid),
      .chunk_alloc_ready (chunk.alloc_ready),
      .chunk_alloc_chunk (chunk.alloc_chunk),
      .chunk_free_valid  (chunk.free_valid),
      .chunk_free_dir    (chunk.free_dir),
      .chunk_free_chunk  (chunk.free_chunk),
      .egr_valid         (egr.valid),
      .egr_ready         (egr.ready),
      .egr_ctx           (egr.ctx),
      .egr_chunk         (egr.chunk),
      .egr_nblk          (egr.nblk),
      .egr_lba4k         (egr.lba4k),
      .egr_pi_en         (egr.pi_en),
      .egr_picfg         (egr.picfg),
      .egr_first_blk     (egr.first_blk),
      .egr_abandon       (egr.abandon),
      .egr_done_valid    (egr.done_valid),
      .egr_done_ctx      (egr.done_ctx),
      .egr_done_chunk    (egr.done_chunk),
      .egr_done_status   (egr.done_status),
      .egr_done_pos      (egr.done_pos),
      .open_valid        (ing.open_valid),
      .open_ctx          (ing.open_ctx),
      .open_chunk        (ing.open_chunk),
      .blk_valid         (ing.blk_valid),
      .blk_ready         (ing.blk_ready),
      .blk_in            (blk_in),
      .fwxfer_valid      (fwxfer.valid),
      .fwxfer_ready      (fwxfer.ready),
      .fwxfer_ctx        (fwxfer.ctx),
      .fwxfer_dir        (fwxfer.dir),
      .fwxfer_offset     (fwxfer.offset),
      .fwxfer_len        (fwxfer.len),
      .fwxfer_total      (fwxfer.total),
      .fwxfer_done_valid (fwxfer.done_valid),
      .fwxfer_done_ctx   (fwxfer.done_ctx),
      .fwxfer_done_status(fwxfer.done_status),
      .fwxfer_busy       (fwxfer_busy),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_ctx       (release_ctx),
      .release_chunk     (release_chunk),
      .release_issue     (release_issue),
      .release_err       (release_err),
      .release_status    (release_status),
      .release_pos       (release_pos),
      .term_valid        (term_valid),
      .term_ready        (term_ready),
      .term_ctx          (term_ctx),
      .query_ctx         (query_ctx),
      .query_exclude     (query_exclude),
      .query_chunk       (query_chunk),
      .query_busy        (query_busy),
      .query_pending     (query_pending),
      .ftl_evt_valid     (ftl_evt_valid),
      .ftl_evt_ctx       (ftl_evt_ctx),
      .ftl_evt_err       (ftl_evt_err)
  );

  assign xreq.ctx = xreq_out.ctx;
  assign xreq.dir = xreq_out.dir;
  assign xreq.first = xreq_out.first;
  assign xreq.chunk = xreq_out.chunk;
  assign xreq.byte_off = xreq_out.byte_off;
  assign xreq.nbytes = xreq_out.nbytes;
  assign xreq.total_bytes = xreq_out.total_bytes;
  assign xreq.prp1 = xreq_out.prp1;
  assign xreq.prp2 = xreq_out.prp2;
  assign xreq.layout = xreq_out.layout;

  // A new read command clears what the host write side remembers of the context
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      xdone.open_valid <= 1'b0;
    end else begin
      xdone.open_valid <= alloc_valid && alloc_is_read;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      xdone.open_ctx <= alloc_ctx;
    end
  end

  // COMPLETION GATE
  unv_cmd_gate #(
      .NUM_CTX(NUM_CTX)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .clear_next          (clear_next),
      .ftl_discard         (ctrl.ftl_discard),
      .ftl_cpl_valid       (ftl_cpl_valid),
      .ftl_cpl_ready       (ftl_cpl_ready),
      .ftl_cpl_take        (ftl_cpl_take),
      .ftl_cpl_tag         (ftl_cpl_tag),
      .ftl_cpl_status      (ftl_cpl_status),
      .fwcpl_valid         (fwcpl.valid),
      .fwcpl_ready         (fwcpl.ready),
      .fwcpl_ctx           (fwcpl.ctx),
      .fwcpl_status        (fwcpl.status),
      .fwcpl_dw0           (fwcpl.dw0),
      .fwcpl_dw1           (fwcpl.dw1),
      .fwxfer_busy         (fwxfer_busy),
      .cplreq_valid        (cplreq.valid),
      .cplreq_ready        (cplreq.ready),
      .cplreq_req          (cplreq.req),
      .cplreq_pos          (cpl_pos),
      .cplreq_done_valid   (cplreq.done_valid),
      .cplreq_done_ctx     (cplreq.done_ctx),
      .cplreq_pre_valid    (cplreq.pre_valid),
      .cplreq_pre_sqid     (cplreq.pre_sqid),
      .walk_end_valid      (xreq.end_valid),
      .walk_end_ctx        (xreq.end_ctx),
      .list_wait           (xreq.list_wait),
      .alloc_valid         (alloc_valid),
      .alloc_ctx           (alloc_ctx),
      .alloc_sqid          (alloc_sqid),
      .alloc_cid           (alloc_cid),
      .alloc_uncounted     (alloc_uncounted),
      .alloc_bits          (alloc_bits),
      .alloc_read_bits     (alloc_read_bits),
      .alloc_uncounted_bits(alloc_uncounted_bits),
      .fail_valid          (fail_valid),
      .fail_ready          (fail_ready),
      .fail_ctx            (fail_ctx),
      .fail_status         (fail_status),
      .fail_dw0            (fail_dw0),
      .release_valid       (release_valid),
      .release_ready       (release_ready),
      .release_ctx         (release_ctx),
      .release_chunk       (release_chunk),
      .release_issue       (release_issue),
      .release_err         (release_err),
      .release_status      (release_status),
      .release_pos         (release_pos),
      .term_valid          (term_valid),
      .term_ready          (term_ready),
      .term_ctx            (term_ctx),
      .query_ctx           (query_ctx),
      .query_exclude       (query_exclude),
      .query_chunk         (query_chunk),
      .query_busy          (query_busy),
      .query_pending       (query_pending),
      .ftl_evt_valid       (ftl_evt_valid),
      .ftl_evt_ctx         (ftl_evt_ctx),
      .ftl_evt_err         (ftl_evt_err),
      .ret_valid           (ret_valid),
      .ret_ctx             (ret_ctx),
      .ret_credit          (ret_credit),
      .flush_active        (flush_active),
      .flush_ctx           (flush_ctx),
      .decode_busy         (decode_busy),
      .cmd_busy            (ctrl.cmd_busy),
      .flush_done          (ctrl.flush_done)
  );

  // READ PAUSE
  unv_cmd_pause #(
      .CAP_MAX(RD_PAUSE_UNITS)
  ) u_pause (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .ftl_discard       (ctrl.ftl_discard),
      .rd_quota          (fwcfg.rd_quota),
      .open_valid        (ing.open_valid),
      .open_ctx          (ing.open_ctx),
      .open_chunk        (ing.open_chunk),
      .issued_valid      (xdone.issued_valid),
      .issued_chunk      (xdone.issued_chunk),
      .free_valid        (chunk.free_valid),
      .free_dir          (chunk.free_dir),
      .free_chunk        (chunk.free_chunk),
      .ftl_rd_pause_valid(ftl_rd_pause_valid),
      .ftl_rd_pause_ready(ftl_rd_pause_ready),
      .ftl_rd_pause_tag  (ftl_rd_pause_tag),
      .ftl_rd_pause_on   (ftl_rd_pause_on)
  );

  // ERROR LOG
  unv_cmd_errlog #(
      .NUM_CTX(NUM_CTX)
  ) u_errlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .clear_next   (clear_next),
      .info_valid   (info_valid),
      .info_ctx     (info_ctx),
      .info_hw      (info_hw),
      .info_nsid    (info_nsid),
      .info_slba    (info_slba),
      .info_location(info_location),
      .cpl_valid    (cplreq.valid && cplreq.ready),
      .cpl_ctx      (cplreq.req.ctx),
      .cpl_sqid     (cplreq.req.sqid),
      .cpl_cid      (cplreq.req.cid),
      .cpl_status   (cplreq.req.status),
      .cpl_pos      (cpl_pos),
      .errlog       (errlog)
  );

endmodule
