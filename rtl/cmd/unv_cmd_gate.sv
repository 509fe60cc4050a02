// Per-context completion gate, completion requests and context release.
module unv_cmd_gate
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,
    input logic ftl_discard,

    // FTL completions
    input  logic                ftl_cpl_valid,
    output logic                ftl_cpl_ready,
    output logic                ftl_cpl_take,   // a completion kept, not dropped
    input  logic [   CTX_W-1:0] ftl_cpl_tag,
    input  logic [STATUS_W-1:0] ftl_cpl_status,

    // Firmware completions
    input  logic                    fwcpl_valid,
    output logic                    fwcpl_ready,
    input  logic        [CTX_W-1:0] fwcpl_ctx,
    input  unv_status_t             fwcpl_status,
    input  logic        [     31:0] fwcpl_dw0,
    input  logic        [     31:0] fwcpl_dw1,
    input  logic                    fwxfer_busy,

    // Completion requests to the CQ path
    output logic cplreq_valid,
    input logic cplreq_ready,
    output unv_cplreq_t cplreq_req,
    output logic [NLB_W-1:0] cplreq_pos,  // failing block of the status, for the error log
    input logic cplreq_done_valid,
    input logic [CTX_W-1:0] cplreq_done_ctx,
    output logic cplreq_pre_valid,
    output logic [QID_W-1:0] cplreq_pre_sqid,

    // Walk end to translation
    output logic             walk_end_valid,
    output logic [CTX_W-1:0] walk_end_ctx,
    input  logic             list_wait,

    // Context allocation
    input logic               alloc_valid,
    input logic [  CTX_W-1:0] alloc_ctx,
    input logic [  QID_W-1:0] alloc_sqid,
    input logic [       15:0] alloc_cid,
    input logic               alloc_uncounted,
    input logic [NUM_CTX-1:0] alloc_bits,           // one-hot allocated context
    input logic [NUM_CTX-1:0] alloc_read_bits,      // the same for a read
    input logic [NUM_CTX-1:0] alloc_uncounted_bits,

    // Decode failures
    input  logic                    fail_valid,
    output logic                    fail_ready,
    input  logic        [CTX_W-1:0] fail_ctx,
    input  unv_status_t             fail_status,
    input  logic        [     31:0] fail_dw0,     // Abort answers carry DW0

    // Chunk release from the data path, or a read unit's writes issued
    input  logic                      release_valid,
    output logic                      release_ready,
    input  logic        [  CTX_W-1:0] release_ctx,
    input  logic        [CHUNK_W-1:0] release_chunk,
    input  logic                      release_issue,
    input  logic                      release_err,
    input  unv_status_t               release_status,
    input  logic        [  NLB_W-1:0] release_pos,

    // Unit generator gave up a failed command
    input  logic             term_valid,
    output logic             term_ready,
    input  logic [CTX_W-1:0] term_ctx,

    // Data path query
    output logic [  CTX_W-1:0] query_ctx,
    output logic               query_exclude,
    output logic [CHUNK_W-1:0] query_chunk,
    input  logic               query_busy,
    input  logic               query_pending,

    // FTL completion seen, for the data path
    output logic             ftl_evt_valid,
    output logic [CTX_W-1:0] ftl_evt_ctx,
    output logic             ftl_evt_err,

    // Contexts back to the free list
    output logic             ret_valid,
    output logic [CTX_W-1:0] ret_ctx,
    output logic             ret_credit,

    // Shutdown
    input  logic             flush_active,
    input  logic [CTX_W-1:0] flush_ctx,
    input  logic             decode_busy,
    output logic             cmd_busy,
    output logic             flush_done
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned BusyW = $clog2(NUM_CTX + 1);

  typedef enum logic [1:0] {
    SRC_EVENT,
    SRC_DATA,
    SRC_FTL
  } status_source_e;

  typedef enum logic [2:0] {
    EV_NONE,
    EV_RELEASE,
    EV_ISSUE,
    EV_FTL,
    EV_TERM,
    EV_FW,
    EV_FAIL
  } event_e;

  // PER-CONTEXT FLAGS
  logic [NUM_CTX-1:0] ftl_done_q;  // FTL completion taken
  logic [NUM_CTX-1:0] ftl_err_q;  // FTL completion carried an error
  logic [NUM_CTX-1:0] stored_q;  // an error status is held in the status table
  logic [NUM_CTX-1:0] sent_q;  // completion released
  logic [NUM_CTX-1:0] is_read_q;
  logic [NUM_CTX-1:0] uncounted_q;  // held by firmware, shutdown does not wait for it

  // FTL COMPLETION INTAKE
  logic ftl_in_valid;
  logic [CTX_W-1:0] ftl_in_tag;
  unv_status_t ftl_in_status;
  logic ftl_in_take;

  // One completion is held at a time, and the ready flop says the holding register will be
  // free next cycle. The discard copy lags the sequencer by a cycle, so the port drops beats
  // from the cycle after ftl_abort_req rises through the cycle before the clear, and the
  // ready flop closes with the clear announcement.
  logic discard_q;
  logic ftl_in_next;

  assign ftl_cpl_take = ftl_cpl_valid && ftl_cpl_ready && !discard_q;

  always_comb begin
    ftl_in_next = ftl_in_valid;
    if (clear) begin
      ftl_in_next = 1'b0;
    end else if (ftl_cpl_take) begin
      ftl_in_next = 1'b1;
    end else if (ftl_in_take) begin
      ftl_in_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      ftl_in_valid <= 1'b0;
      ftl_cpl_ready <= 1'b0;
    end else begin
      discard_q <= ftl_discard;
      ftl_in_valid <= ftl_in_next;
      ftl_cpl_ready <= ftl_discard || (!clear_next && !ftl_in_next);
    end
  end

  always_ff @(posedge clk) begin
    if (ftl_cpl_take) begin
      ftl_in_tag <= ftl_cpl_tag;
      ftl_in_status <= unv_status_t'(ftl_cpl_status);
    end
  end

  // FIRMWARE COMPLETION INTAKE
  // A posted completion waits here until every transfer firmware asked for has finished.
  logic fw_in_valid;
  logic [CTX_W-1:0] fw_in_ctx;
  unv_status_t fw_in_status;
  logic [31:0] fw_in_dw0;
  logic [31:0] fw_in_dw1;
  logic fw_in_take;

  logic fw_in_next;

  always_comb begin
    fw_in_next = fw_in_valid;
    if (clear) begin
      fw_in_next = 1'b0;
    end else if (fwcpl_valid && fwcpl_ready) begin
      fw_in_next = 1'b1;
    end else if (fw_in_take) begin
      fw_in_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_in_valid <= 1'b0;
      fwcpl_ready <= 1'b0;
    end else begin
      fw_in_valid <= fw_in_next;
      fwcpl_ready <= !clear_next && !fw_in_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fwcpl_valid && fwcpl_ready) begin
      fw_in_ctx <= fwcpl_ctx;
      fw_in_status <= fwcpl_status;
      fw_in_dw0 <= fwcpl_dw0;
      fw_in_dw1 <= fwcpl_dw1;
    end
  end

  // EVENT SELECTION
  // Chunk releases go first, so the buffer gets chunks back while completions wait.
  event_e ev;
  logic [CTX_W-1:0] ev_ctx;
  logic ev_open;
  logic ev_take;
  logic ev_flush;
  logic ev_err;
  unv_status_t ev_status;
  logic [NLB_W-1:0] ev_pos;
  logic [31:0] ev_dw0;
  logic [31:0] ev_dw1;
  logic [CtxAddrW-1:0] ev_addr;
  logic ev_ftl_done;
  logic ev_sent;
  logic pipe_free;
  logic sent_pending;  // a release not yet in sent_q
  logic [CtxAddrW-1:0] sent_pending_addr;

  always_comb begin
    ev = EV_NONE;
    ev_ctx = '0;
    ev_err = 1'b0;
    ev_status = STATUS_OK;
    ev_pos = '0;
    ev_dw0 = '0;
    ev_dw1 = '0;
    if (release_valid && release_issue) begin
      ev = EV_ISSUE;
      ev_ctx = release_ctx;
    end else if (release_valid) begin
      ev = EV_RELEASE;
      ev_ctx = release_ctx;
      ev_err = release_err;
      ev_status = release_status;
      ev_pos = release_pos;
    end else if (ftl_in_valid) begin
      ev = EV_FTL;
      ev_ctx = ftl_in_tag;
      ev_err = (ftl_in_status != STATUS_OK);
      ev_status = ftl_in_status;
    end else if (term_valid) begin
      ev = EV_TERM;
      ev_ctx = term_ctx;
    end else if (fw_in_valid && !fwxfer_busy) begin
      ev = EV_FW;
      ev_ctx = fw_in_ctx;
      ev_status = fw_in_status;
      ev_dw0 = fw_in_dw0;
      ev_dw1 = fw_in_dw1;
    end else if (fail_valid) begin
      ev = EV_FAIL;
      ev_ctx = fail_ctx;
      ev_status = fail_status;
      ev_dw0 = fail_dw0;
    end
    if (clear) begin
      ev = EV_NONE;
    end
  end

  assign ev_addr = CtxAddrW'(ev_ctx);
  assign ev_flush = (ev == EV_FTL) && flush_active && (ev_ctx == flush_ctx);
  assign ev_ftl_done = ftl_done_q[ev_addr] || (ev == EV_FTL);
  assign ev_sent = sent_q[ev_addr] || (sent_pending && (sent_pending_addr == ev_addr));

  assign query_ctx = ev_ctx;
  assign query_exclude = (ev == EV_RELEASE);
  assign query_chunk = release_chunk;

  // The gate: FTL done, and nothing of a write left in the data path. A read opens once every
  // unit has issued its host write addresses, which keeps the CQE behind its data on the one
  // write ID, and a failed read unit counts as not issued until its chunk is released.
  always_comb begin
    ev_open = 1'b0;
    unique case (ev)
      EV_RELEASE, EV_ISSUE, EV_FTL, EV_TERM: begin
        ev_open = !ev_flush && !ev_sent && ev_ftl_done
            && (is_read_q[ev_addr] ? !query_pending : !query_busy);
      end
      EV_FW, EV_FAIL: ev_open = 1'b1;
      default: ev_open = 1'b0;
    endcase
  end

  // Every event waits for room in the completion pipeline, so the take does not hang on the
  // gate's own lookup, which is the longest path here.
  assign ev_take = (ev != EV_NONE) && pipe_free;
  assign release_ready = ev_take && (ev == EV_RELEASE || ev == EV_ISSUE);
  assign ftl_in_take = ev_take && (ev == EV_FTL);
  assign term_ready = ev_take && (ev == EV_TERM);
  assign fw_in_take = ev_take && (ev == EV_FW);
  assign fail_ready = ev_take && (ev == EV_FAIL);

  // STATUS TABLE
  // The first data-path error of a context wins over the FTL status. A write that fails in
  // its data ends at the FTL through the abandon bit, so its FTL completion can overtake the
  // report of the error that caused it. The table holds the status the completion will carry:
  // every event whose own status would win writes it at the take, and a context whose data
  // error or FTL error is stored keeps that word.
  status_source_e ev_source;
  logic event_write;
  unv_status_t event_status;
  logic [NLB_W-1:0] event_pos;
  logic data_write;
  logic read_enable;
  unv_status_t status_rdata;
  logic [NLB_W-1:0] pos_rdata;
  logic [QID_W+16-1:0] ident_rdata;

  always_comb begin
    ev_source = SRC_EVENT;
    if (ev != EV_FW && ev != EV_FAIL) begin
      if (stored_q[ev_addr]) begin
        ev_source = SRC_DATA;
      end else if (!(ev == EV_RELEASE && ev_err) && ftl_err_q[ev_addr]) begin
        ev_source = SRC_FTL;
      end
    end
  end

  assign event_status = (ev == EV_FW || ev == EV_FAIL || ev_err) ? ev_status : STATUS_OK;
  assign event_pos = ev_err ? ev_pos : '0;
  assign event_write = ev_take && (ev_source == SRC_EVENT);
  assign data_write = ev_take && (ev == EV_RELEASE) && ev_err && !stored_q[ev_addr];
  assign read_enable = ev_take && ev_open;

  // The tables are read as stage one moves, from its registered context, because the event
  // choice can follow unv_cmd_data's inputs in the same cycle and must not reach the read
  // address. Their read registers are the request's second stage and hold while it waits.
  // Nothing is taken while stage one waits, so the only write between the take and the read
  // is the take's own.
  logic table_read;
  logic [CtxAddrW-1:0] table_addr;
  logic p1_valid;
  logic [CTX_W-1:0] p1_ctx;
  logic p1_move;

  assign table_read = p1_move;
  assign table_addr = CtxAddrW'(p1_ctx);

  // A read whose FTL completion finds its data still leaving names its SQ to the CQ path,
  // which then fetches the CQ base while the last writes go out
  logic prep_read;
  logic prep_q;
  logic [QID_W-1:0] hint_sqid;

  assign prep_read = ev_take && (ev == EV_FTL) && !ev_open && !ev_flush && is_read_q[ev_addr]
      && !ev_sent;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(NLB_W + STATUS_W)
  ) u_status (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_addr),
      .rdata({pos_rdata, status_rdata}),
      .we   (event_write),
      .waddr(ev_addr),
      .wdata({event_pos, event_status})
  );

  // CQE identity of each context
  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(QID_W + 16)
  ) u_ident (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_addr),
      .rdata(ident_rdata),
      .we   (alloc_valid),
      .waddr(CtxAddrW'(alloc_ctx)),
      .wdata({alloc_sqid, alloc_cid})
  );

  // SQ of each context for the hint, read from the FTL intake register while it holds a
  // completion. The identity table's read register belongs to the waiting request.
  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(QID_W)
  ) u_hint_sqid (
      .clk  (clk),
      .re   (ftl_in_valid),
      .raddr(CtxAddrW'(ftl_in_tag)),
      .rdata(hint_sqid),
      .we   (alloc_valid),
      .waddr(CtxAddrW'(alloc_ctx)),
      .wdata(alloc_sqid)
  );

  // FLAG UPDATES
  // A release is written into sent_q a cycle late, from sent_pending, so the gate's lookup
  // does not drive the decode of every context. ev_sent forwards it to the next event.
  logic [NUM_CTX-1:0] ev_bits;
  logic [NUM_CTX-1:0] pending_bits;

  always_comb begin
    ev_bits = '0;
    if (ev_take) begin
      ev_bits[ev_addr] = 1'b1;
    end
    pending_bits = '0;
    if (sent_pending) begin
      pending_bits[sent_pending_addr] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sent_pending <= 1'b0;
    end else begin
      sent_pending <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    sent_pending_addr <= ev_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ftl_done_q <= '0;
      ftl_err_q <= '0;
      stored_q <= '0;
      sent_q <= '0;
      is_read_q <= '0;
      uncounted_q <= '0;
    end else begin
      ftl_done_q <= (ftl_done_q & ~alloc_bits) | ((ev == EV_FTL) ? ev_bits : '0);
      ftl_err_q <= (ftl_err_q & ~alloc_bits) | ((ev == EV_FTL && ev_err) ? ev_bits : '0);
      stored_q <= (stored_q & ~alloc_bits) | (data_write ? ev_bits : '0);
      sent_q <= (sent_q | pending_bits) & ~alloc_bits;
      is_read_q <= (is_read_q & ~alloc_bits) | alloc_read_bits;
      uncounted_q <= (uncounted_q & ~alloc_bits) | alloc_uncounted_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ftl_evt_valid <= 1'b0;
    end else begin
      ftl_evt_valid <= ftl_in_take && !ev_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (ftl_in_take) begin
      ftl_evt_ctx <= ev_ctx;
      ftl_evt_err <= ev_err;
    end
  end

  // COMPLETION PIPELINE
  // Stage one holds the event; stage two is the request, whose identity and status come
  // straight from the read registers.
  logic [31:0] p1_dw0;
  logic [31:0] p1_dw1;
  logic [CTX_W-1:0] req_ctx;
  logic [31:0] req_dw0;
  logic [31:0] req_dw1;

  // A list or segment read granted before the walk end must be on AR ahead of the CQE. The
  // wait flag covers every read granted up to the release's own cycle, and translation grants
  // none of the context's after it.
  assign p1_move   = p1_valid && (!cplreq_valid || cplreq_ready) && !list_wait;
  assign pipe_free = !p1_valid || p1_move;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      p1_valid <= 1'b0;
    end else if (read_enable) begin
      p1_valid <= 1'b1;
    end else if (p1_move) begin
      p1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      cplreq_valid <= 1'b0;
    end else if (p1_move) begin
      cplreq_valid <= 1'b1;
    end else if (cplreq_ready) begin
      cplreq_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_take) begin
      p1_ctx <= ev_ctx;
      p1_dw0 <= ev_dw0;
      p1_dw1 <= ev_dw1;
    end
    if (p1_move) begin
      req_ctx <= p1_ctx;
      req_dw0 <= p1_dw0;
      req_dw1 <= p1_dw1;
    end
  end

  assign cplreq_req = '{
          ctx: req_ctx,
          sqid: ident_rdata[16+:QID_W],
          cid: ident_rdata[15:0],
          status: status_rdata,
          dw0: req_dw0,
          dw1: req_dw1
      };
  assign cplreq_pos = pos_rdata;

  // WALK END
  // The context's walks stop reading from the cycle after its completion is released
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_end_valid <= 1'b0;
    end else begin
      walk_end_valid <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      walk_end_ctx <= ev_ctx;
    end
  end

  // The hint leaves straight from its table's read register
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      prep_q <= 1'b0;
    end else begin
      prep_q <= prep_read;
    end
  end

  assign cplreq_pre_valid = prep_q;
  assign cplreq_pre_sqid  = hint_sqid;

  // CONTEXT RETURN
  // The CQE write pulse always wins; the flush context waits a cycle if both come together.
  logic flush_ret_pending;
  logic [CTX_W-1:0] flush_ret_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flush_ret_pending <= 1'b0;
      ret_valid <= 1'b0;
      ret_credit <= 1'b0;
    end else begin
      ret_valid  <= cplreq_done_valid || flush_ret_pending;
      ret_credit <= cplreq_done_valid;
      if (ev_take && ev_flush) begin
        flush_ret_pending <= 1'b1;
      end else if (!cplreq_done_valid) begin
        flush_ret_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      flush_done <= 1'b0;
    end else begin
      flush_done <= ev_take && ev_flush;
    end
  end

  always_ff @(posedge clk) begin
    ret_ctx <= cplreq_done_valid ? cplreq_done_ctx : flush_ret_ctx;
    if (ev_take && ev_flush) begin
      flush_ret_ctx <= ev_ctx;
    end
  end

  // SHUTDOWN WAIT
  // Contexts held by firmware for an AER, and completions already taken by the CQ path, do
  // not count.
  logic [BusyW-1:0] busy_count;
  logic busy_inc;
  logic busy_dec;

  assign busy_inc = alloc_valid && !alloc_uncounted;
  assign busy_dec = cplreq_valid && cplreq_ready && !uncounted_q[CtxAddrW'(cplreq_req.ctx)];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_count <= '0;
    end else begin
      busy_count <= busy_count + BusyW'(busy_inc) - BusyW'(busy_dec);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      cmd_busy <= 1'b0;
    end else begin
      cmd_busy <= (busy_count != '0) || busy_inc || decode_busy;
    end
  end

endmodule
