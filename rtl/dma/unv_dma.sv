// Host AXI4 master: read tags and landing, ordered writes and splitting.
module unv_dma
  import unv_pkg::*;
#(
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned NUM_CTX   = 1024
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic             [  HID_W-1:0] m_host_awid,
    output logic             [HADDR_W-1:0] m_host_awaddr,
    output logic             [        7:0] m_host_awlen,
    output logic             [        2:0] m_host_awsize,
    output logic             [        1:0] m_host_awburst,
    output logic                           m_host_awvalid,
    input  logic                           m_host_awready,
    output logic             [HDATA_W-1:0] m_host_wdata,
    output logic             [HSTRB_W-1:0] m_host_wstrb,
    output logic                           m_host_wlast,
    output logic                           m_host_wvalid,
    input  logic                           m_host_wready,
    input  logic             [  HID_W-1:0] m_host_bid,
    input  logic             [        1:0] m_host_bresp,
    input  logic                           m_host_bvalid,
    output logic                           m_host_bready,
    output logic             [  HID_W-1:0] m_host_arid,
    output logic             [HADDR_W-1:0] m_host_araddr,
    output logic             [        7:0] m_host_arlen,
    output logic             [        2:0] m_host_arsize,
    output logic             [        1:0] m_host_arburst,
    output logic                           m_host_arvalid,
    input  logic                           m_host_arready,
    input  logic             [  HID_W-1:0] m_host_rid,
    input  logic             [HDATA_W-1:0] m_host_rdata,
    input  logic             [        1:0] m_host_rresp,
    input  logic                           m_host_rlast,
    input  logic                           m_host_rvalid,
    output logic                           m_host_rready,
    input  logic             [  MPS_W-1:0] ep_max_payload,
    input  logic             [  MPS_W-1:0] ep_max_read_req,
    input  logic                           ep_bus_master_en,
           unv_ctrl_if.dma                 ctrl,
           unv_rd_if.dma                   fetch_rd,
           unv_rd_if.dma                   list_rd,
           unv_seg_if.dma                  seg,
           unv_xdone_if.dma                xdone,
           unv_blkchk_if.dma               blkchk,
           unv_bufwr_if.src                land_wr,
           unv_bufrd_if.src                src_rd,
           unv_hwr_if.dma                  cqe_wr,
           unv_hwr_if.dma                  irq_wr,
           unv_event_if.src                evt
);

  localparam logic [2:0] SizeBeat = 3'd5;  // 32 bytes a beat
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned SegDepth = 32;
  localparam int unsigned UnitSegs = 20;  // an extended-LBA unit with its page cuts

  logic clear;
  logic clear_next;
  logic clear_start;
  logic clear_func;
  logic unused_clear;
  logic hold_new;

  // CLEAR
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

  assign clear_next = ctrl.clear_next;
  assign unused_clear = clear_start ^ clear_func;
  assign hold_new = ctrl.quiesce || !ep_bus_master_en;

  // SEGMENT INPUT
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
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

  seg_t seg_in;
  seg_t rd_seg;
  seg_t wr_seg;
  logic rd_seg_empty;
  logic wr_seg_empty;
  localparam int unsigned SegCountW = $clog2(SegDepth + 1);
  logic [$clog2(SegDepth+1)-1:0] rd_seg_count;
  logic [$clog2(SegDepth+1)-1:0] wr_seg_count;
  logic rd_seg_ready;
  logic wr_seg_ready;
  logic rd_seg_push;
  logic wr_seg_push;
  logic rd_seg_pop;
  logic wr_seg_pop;

  assign seg_in = '{
          ctx: seg.ctx,
          haddr: seg.haddr,
          len: seg.len,
          target: seg.target,
          chunk: seg.chunk,
          boff: seg.boff,
          last: seg.last,
          more: seg.more,
          err: seg.err,
          status: seg.status
      };

  // Each direction has its own queue, so segments of one never wait behind the other's.
  // unv_xlat starts a request only while its direction's queue has room for a whole unit.
  // Otherwise the generator would sit on a full queue, which happens when read data waits for
  // the FTL or host reads wait for tags, and hold up the other direction.
  // The port's ready is a flop and covers both queues, so that no path runs from the offered
  // direction to the ready. A queue that fills holds both directions until it takes a segment
  // out.
  assign rd_seg_push = seg.valid && seg.ready && (seg.dir == DIR_H2C);
  assign wr_seg_push = seg.valid && seg.ready && (seg.dir != DIR_H2C);
  assign rd_seg_pop = !rd_seg_empty && rd_seg_ready;
  assign wr_seg_pop = !wr_seg_empty && wr_seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      seg.ready <= 1'b0;
    end else begin
      seg.ready <= (SegCountW'(rd_seg_count + rd_seg_push - rd_seg_pop) < SegCountW'(SegDepth)) &&
          (SegCountW'(wr_seg_count + wr_seg_push - wr_seg_pop) < SegCountW'(SegDepth));
    end
  end

  unv_fifo #(
      .WIDTH($bits(seg_t)),
      .DEPTH(SegDepth)
  ) u_rd_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(rd_seg_push),
      .push_data(seg_in),
      .pop(rd_seg_pop),
      .head(rd_seg),
      .empty(rd_seg_empty),
      .full(),
      .count(rd_seg_count),
      .entries(),
      .entry_valid()
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      seg.h2c_room <= 1'b0;
      seg.c2h_room <= 1'b0;
    end else begin
      seg.h2c_room <= (rd_seg_count <= ($clog2(SegDepth + 1))'(SegDepth - UnitSegs));
      seg.c2h_room <= (wr_seg_count <= ($clog2(SegDepth + 1))'(SegDepth - UnitSegs));
    end
  end

  unv_fifo #(
      .WIDTH($bits(seg_t)),
      .DEPTH(SegDepth)
  ) u_wr_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(wr_seg_push),
      .push_data(seg_in),
      .pop(wr_seg_pop),
      .head(wr_seg),
      .empty(wr_seg_empty),
      .full(),
      .count(wr_seg_count),
      .entries(),
      .entry_valid()
  );

  // READ SIDE
  logic rd_done_valid;
  logic rd_done_ready;
  logic [CTX_W-1:0] rd_done_ctx;
  logic [CHUNK_W-1:0] rd_done_chunk;
  unv_status_t rd_done_status;
  logic rd_busy;

  unv_dma_rd #(
      .NUM_RTAGS(NUM_RTAGS)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .clear_next  (clear_next),
      .hold_new    (hold_new),
      .max_read_req(ep_max_read_req),
      .seg_valid   (!rd_seg_empty),
      .seg_ready   (rd_seg_ready),
      .seg_ctx     (rd_seg.ctx),
      .seg_haddr   (rd_seg.haddr),
      .seg_len     (rd_seg.len),
      .seg_target  (rd_seg.target),
      .seg_chunk   (rd_seg.chunk),
      .seg_boff    (rd_seg.boff),
      .seg_last    (rd_seg.last),
      .seg_more    (rd_seg.more),
      .seg_err     (rd_seg.err),
      .seg_status  (rd_seg.status),
      .done_valid  (rd_done_valid),
      .done_ready  (rd_done_ready),
      .done_ctx    (rd_done_ctx),
      .done_chunk  (rd_done_chunk),
      .done_status (rd_done_status),
      .fail_valid  (seg.fail_valid),
      .fail_ctx    (seg.fail_ctx),
      .fetch_rd    (fetch_rd),
      .list_rd     (list_rd),
      .arid        (m_host_arid),
      .araddr      (m_host_araddr),
      .arlen       (m_host_arlen),
      .arvalid     (m_host_arvalid),
      .arready     (m_host_arready),
      .rid         (m_host_rid),
      .rdata       (m_host_rdata),
      .rresp       (m_host_rresp),
      .rlast       (m_host_rlast),
      .rvalid      (m_host_rvalid),
      .rready      (m_host_rready),
      .land_valid  (land_wr.valid),
      .land_ready  (land_wr.ready),
      .land_done   (land_wr.done),
      .land_pi     (land_wr.pi),
      .land_addr   (land_wr.addr),
      .land_data   (land_wr.data),
      .land_be     (land_wr.be),
      .busy        (rd_busy)
  );

  assign m_host_arsize  = SizeBeat;
  assign m_host_arburst = BurstIncr;

  // WRITE SIDE
  logic wr_done_valid;
  logic wr_done_ready;
  logic [CTX_W-1:0] wr_done_ctx;
  logic [CHUNK_W-1:0] wr_done_chunk;
  unv_status_t wr_done_status;
  logic wr_busy;

  // Read units wait here for their blocks' checks
  logic rel_valid;
  logic rel_ready;
  logic [CTX_W-1:0] rel_ctx;
  logic [HADDR_W-1:0] rel_haddr;
  logic [XLEN_W-1:0] rel_len;
  unv_seg_target_e rel_target;
  logic [CHUNK_W-1:0] rel_chunk;
  logic [11:0] rel_boff;
  logic rel_last;
  logic rel_more;
  logic rel_err;
  logic rel_drop;
  logic rel_join;
  logic rel_mark;
  logic rel_bytes;
  logic [12:0] rel_stop;
  logic [12:0] rel_end;
  logic [11:0] rel_skew;
  logic [BLK_IN_UNIT_W:0] rel_need;
  unv_status_t rel_status;

  unv_dma_rel #(
      .NUM_CTX(NUM_CTX)
  ) u_rel (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (!wr_seg_empty),
      .in_ready  (wr_seg_ready),
      .in_ctx    (wr_seg.ctx),
      .in_haddr  (wr_seg.haddr),
      .in_len    (wr_seg.len),
      .in_target (wr_seg.target),
      .in_chunk  (wr_seg.chunk),
      .in_boff   (wr_seg.boff),
      .in_last   (wr_seg.last),
      .in_more   (wr_seg.more),
      .in_err    (wr_seg.err),
      .in_status (wr_seg.status),
      .blkchk    (blkchk),
      .open_valid(xdone.open_valid),
      .open_ctx  (xdone.open_ctx),
      .out_valid (rel_valid),
      .out_ready (rel_ready),
      .out_ctx   (rel_ctx),
      .out_haddr (rel_haddr),
      .out_len   (rel_len),
      .out_target(rel_target),
      .out_chunk (rel_chunk),
      .out_boff  (rel_boff),
      .out_last  (rel_last),
      .out_more  (rel_more),
      .out_err   (rel_err),
      .out_drop  (rel_drop),
      .out_join  (rel_join),
      .out_mark  (rel_mark),
      .out_bytes (rel_bytes),
      .out_stop  (rel_stop),
      .out_end   (rel_end),
      .out_skew  (rel_skew),
      .out_need  (rel_need),
      .out_status(rel_status)
  );

  unv_dma_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .clear_next    (clear_next),
      .hold_new      (hold_new),
      .max_payload   (ep_max_payload),
      .seg_valid     (rel_valid),
      .seg_ready     (rel_ready),
      .seg_ctx       (rel_ctx),
      .seg_haddr     (rel_haddr),
      .seg_len       (rel_len),
      .seg_target    (rel_target),
      .seg_chunk     (rel_chunk),
      .seg_boff      (rel_boff),
      .seg_last      (rel_last),
      .seg_more      (rel_more),
      .seg_err       (rel_err),
      .seg_drop      (rel_drop),
      .seg_join      (rel_join),
      .seg_mark      (rel_mark),
      .seg_bytes     (rel_bytes),
      .seg_stop      (rel_stop),
      .seg_end       (rel_end),
      .seg_skew      (rel_skew),
      .seg_status    (rel_status),
      .seg_need      (rel_need),
      .open_valid    (blkchk.open_valid),
      .open_chunk    (blkchk.open_chunk),
      .land_valid    (blkchk.land_valid),
      .land_chunk    (blkchk.land_chunk),
      .land_count    (blkchk.land_count),
      .issued_valid  (xdone.issued_valid),
      .issued_ctx    (xdone.issued_ctx),
      .issued_chunk  (xdone.issued_chunk),
      .issued_drained(xdone.issued_drained),
      .done_valid    (wr_done_valid),
      .done_ready    (wr_done_ready),
      .done_ctx      (wr_done_ctx),
      .done_chunk    (wr_done_chunk),
      .done_status   (wr_done_status),
      .cqe_wr        (cqe_wr),
      .irq_wr        (irq_wr),
      .src_rd        (src_rd),
      .evt           (evt),
      .awaddr        (m_host_awaddr),
      .awlen         (m_host_awlen),
      .awvalid       (m_host_awvalid),
      .awready       (m_host_awready),
      .wdata         (m_host_wdata),
      .wstrb         (m_host_wstrb),
      .wlast         (m_host_wlast),
      .wvalid        (m_host_wvalid),
      .wready        (m_host_wready),
      .bresp         (m_host_bresp),
      .bvalid        (m_host_bvalid),
      .bready        (m_host_bready),
      .busy          (wr_busy)
  );

  assign m_host_awid = AWID_ORDERED;
  assign m_host_awsize = SizeBeat;
  assign m_host_awburst = BurstIncr;

  // One write ID, so every B is for the oldest write and the ID needs no check
  logic unused_bid;
  assign unused_bid = ^m_host_bid;

  // REQUEST REPORTS: the two directions take turns when both wait
  logic turn_write;

  always_comb begin
    rd_done_ready = 1'b0;
    wr_done_ready = 1'b0;
    if (rd_done_valid && (!wr_done_valid || !turn_write)) begin
      rd_done_ready = 1'b1;
    end else if (wr_done_valid) begin
      wr_done_ready = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      xdone.valid <= 1'b0;
    end else begin
      xdone.valid <= rd_done_ready || wr_done_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      turn_write <= 1'b0;
    end else begin
      if (rd_done_ready) begin
        turn_write <= 1'b1;
      end else if (wr_done_ready) begin
        turn_write <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done_ready) begin
      xdone.ctx <= rd_done_ctx;
      xdone.dir <= DIR_H2C;
      xdone.chunk <= rd_done_chunk;
      xdone.status <= rd_done_status;
    end else if (wr_done_ready) begin
      xdone.ctx <= wr_done_ctx;
      xdone.dir <= DIR_C2H;
      xdone.chunk <= wr_done_chunk;
      xdone.status <= wr_done_status;
    end
  end

  // DRAIN STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.dma_busy <= 1'b0;
    end else begin
      ctrl.dma_busy <= rd_busy || wr_busy;
    end
  end

endmodule
