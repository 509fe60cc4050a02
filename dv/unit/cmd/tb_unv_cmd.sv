// Smoke testbench for the command unit, with models of its partner units and the FTL.
module tb_unv_cmd #(
    parameter int unsigned NUM_CTX = 64
);
  import unv_pkg::*;

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned WriteChunks = 10;  // chunks 1 to 10 for writes, the rest for reads

  // Kinds of commands and of injected faults
  typedef enum int {
    KIND_HW,
    KIND_FW,
    KIND_FAIL
  } kind_e;

  typedef enum int {
    INJ_NONE,
    INJ_XDONE,  // host transfer error on one unit or block
    INJ_PI,  // PI check fails on one unit or block
    INJ_FTL  // FTL returns an error status
  } inj_e;

  typedef struct {
    int          id;
    logic [7:0]  sqid;
    logic [15:0] cid;
    logic [7:0]  opc;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic [3:0]  prinfo;
    logic [1:0]  psdt;
    logic [1:0]  fuse;
    logic        fua;
    logic [63:0] prp1;
    logic [63:0] prp2;
    logic [31:0] eilbrt;
    kind_e       kind;
    unv_status_t exp_status;
    inj_e        inj;
    int          inj_index;
    unv_status_t ftl_status;
    int          unit_count;
    int          blocks;
    logic        lba4k;
    logic        pi;
    logic [31:0] dw0;
    logic        fw_xfer;
    logic [31:0] total_bytes;
  } cmd_t;

  // CLOCK, RESET, INTERFACES
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  unv_ctrl_if ctrl ();
  unv_fwcfg_if fwcfg ();
  unv_sqe_if sqe ();
  unv_mbox_if mbox ();
  unv_fwcpl_if fwcpl ();
  unv_fwxfer_if fwxfer ();
  unv_xreq_if xreq ();
  unv_xdone_if xdone ();
  unv_chunk_if chunk ();
  unv_egr_if egr ();
  unv_ing_if ing ();
  unv_cplreq_if cplreq ();
  unv_errlog_if errlog ();
  unv_qstate_if #(.NQ(5)) qstate ();

  // Queue pointers are only read by the abort slots, which this bench does not arm
  assign qstate.sq_valid = '1;
  assign qstate.sq_tail  = '0;
  assign qstate.sq_head  = '0;
  assign qstate.sq_size  = '1;

  logic ftl_cmd_valid;
  logic ftl_cmd_ready;
  logic [CTX_W-1:0] ftl_cmd_tag;
  logic [NSID_W-1:0] ftl_cmd_nsid;
  logic [LBA_W-1:0] ftl_cmd_slba;
  logic [NLB_W-1:0] ftl_cmd_nlb;
  logic [FTL_OPC_W-1:0] ftl_cmd_opc;
  logic ftl_cmd_fua;
  logic ftl_cmd_pi;
  logic ftl_cpl_valid;
  logic ftl_cpl_ready;
  logic [CTX_W-1:0] ftl_cpl_tag;
  logic [STATUS_W-1:0] ftl_cpl_status;
  logic ftl_rd_pause_valid;
  logic [CTX_W-1:0] ftl_rd_pause_tag;
  logic ftl_rd_pause_on;

  unv_cmd #(
      .NQ     (5),
      .NUM_CTX(NUM_CTX),
      .SGL_EN (1'b1),
      .PI_EN  (1'b1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl.cmd),
      .fwcfg         (fwcfg.unit),
      .qstate        (qstate.reader),
      .sqe           (sqe.cmd),
      .mbox          (mbox.cmd),
      .fwcpl         (fwcpl.cmd),
      .fwxfer        (fwxfer.cmd),
      .xreq          (xreq.cmd),
      .xdone         (xdone.cmd),
      .chunk         (chunk.client),
      .egr           (egr.cmd),
      .ing           (ing.cmd),
      .cplreq        (cplreq.cmd),
      .errlog        (errlog.cmd),
      .ftl_cmd_valid (ftl_cmd_valid),
      .ftl_cmd_ready (ftl_cmd_ready),
      .ftl_cmd_tag   (ftl_cmd_tag),
      .ftl_cmd_nsid  (ftl_cmd_nsid),
      .ftl_cmd_slba  (ftl_cmd_slba),
      .ftl_cmd_nlb   (ftl_cmd_nlb),
      .ftl_cmd_opc   (ftl_cmd_opc),
      .ftl_cmd_fua   (ftl_cmd_fua),
      .ftl_cmd_pi    (ftl_cmd_pi),
      .ftl_cpl_valid (ftl_cpl_valid),
      .ftl_cpl_ready (ftl_cpl_ready),
      .ftl_cpl_tag   (ftl_cpl_tag),
      .ftl_cpl_status(ftl_cpl_status),
      .ftl_rd_pause_valid(ftl_rd_pause_valid),
      .ftl_rd_pause_ready(1'b1),
      .ftl_rd_pause_tag(ftl_rd_pause_tag),
      .ftl_rd_pause_on(ftl_rd_pause_on)
  );

  // TEST STATE
  int errors = 0;
  int cycle = 0;
  int num_cmds;
  int seed;
  int max_cycles;
  bit trace;
  int clear_at;  // cycle of a controller reset in mid-traffic, 0 for none
  int wr_quota;  // write quota firmware gives, which sets a command's share of write chunks
  int shutdown_fetch;  // SQEs of a fetch still out when the shutdown comes, 0 for none
  int lost = 0;
  cmd_t cmds[$];
  int send_next = 0;
  int credits;
  int completed = 0;
  int cqe_writes = 0;
  int drain_cycles = 0;

  // FTL completion to completion request, in cycles; the unit's share of the budget is three
  int ftl_cpl_cycle[int];
  int latency_min = 1 << 30;
  bit walk_ended[int];  // the walk end of the context was sent
  bit list_wait_q = 1'b0;
  bit cplreq_open_q = 1'b0;  // the completion port can take a new request
  int latency_max = 0;
  bit cplreq_seen[int];
  int cqe_seen[int];  // by command id
  int expect_ftl[$];  // hardware commands in SQ order
  int expect_mbox[$];
  int ctx_cmd[int];  // context to command id, while the context is in use
  int cid_cmd[int];  // CID to command id

  // Per-context model state
  int wr_xreq_units[int];  // write units requested so far
  int wr_egr_units[int];  // data units seen on egress
  bit wr_ended[int];  // abandoned at the FTL by the unit
  bit wr_pi_ended[int];  // a PI check ended the command at the FTL
  bit ftl_cpl_queued[int];
  int rd_xreq_units[int];  // next read unit expected to ask for its segments
  int xdone_pending[int];  // requests without their report yet (read units: their issue)
  bit cfg_seen[int];
  unv_picfg_t cfg_picfg[int];

  // Chunk model
  int pool_write[$];
  int pool_read[$];
  int chunk_owner[int];  // chunk to context while held
  bit chunk_is_read[int];
  int chunk_blocks_left[int];  // read chunk: block reports still to be taken
  int chunk_unit[int];  // read chunk: unit of its command
  bit chunk_requested[int];  // read chunk: its segments were asked for
  bit chunk_drained[int];  // read chunk: its host writes are dropped
  bit chunk_issue_due[int];  // read chunk: the issue report is scheduled
  bit chunk_issued_ok[int];  // read chunk: writes issued, none dropped
  bit chunk_read_done[int];  // read chunk: buffer reads reported
  bit chunk_work_done[int];  // write chunk: egress done or landed and dropped
  bit chunk_landed[int];

  // Timed events
  typedef struct {
    int                 due;
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic [CHUNK_W-1:0] chunk;
    unv_status_t        status;
  } xdone_t;
  xdone_t xdone_q[$];

  typedef struct {
    int                 due;
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    unv_status_t        status;
  } egr_done_t;
  egr_done_t egr_done_q[$];

  typedef struct {
    int               due;
    logic [CTX_W-1:0] ctx;
    unv_status_t      status;
  } ftl_cpl_t;
  ftl_cpl_t ftl_cpl_q[$];

  typedef struct {
    int               due;
    logic [CTX_W-1:0] ctx;
  } done_t;
  done_t cpl_done_q[$];

  typedef struct {
    int                 due;
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
    logic               drained;
    unv_status_t        status;   // of the buffer reads' report that follows
  } issued_t;
  issued_t issued_q[$];

  // Read packets waiting for a chunk: context and unit
  typedef struct {
    int ctx;
    int unit;
  } packet_t;
  packet_t packet_q[$];
  typedef struct {
    logic [CTX_W-1:0]         ctx;
    logic [CHUNK_W-1:0]       chunk;
    logic [BLK_IN_UNIT_W-1:0] idx;
    logic                     last;
    unv_status_t              status;
    logic                     final_cpl;  // the FTL completes once this report is taken
    int                       opened;     // cycle the packet opened; its reports come later
  } blk_t;
  blk_t blk_q[$];
  blk_t blk_shown;

  // Firmware model
  int fw_q[$];  // contexts handed to firmware
  int fw_state = 0;
  int fw_ctx;
  int fw_wait;
  bit xfer_done_cmd[int];  // by command id
  int fw_xfer_ctx;

  // Shutdown
  bit shutdown_phase = 0;
  bit fetch_held = 0;  // the last SQEs are granted and on their way
  int cqe_last = 0;  // last cycle a CQE write taken by cpl is still on its way
  int read_cycle;
  int landed_cycle;
  int deliver_cycle;
  int shutdown_cycle;
  bit flush_seen = 0;
  bit flush_done_seen = 0;
  int flush_ctx;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 50) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // REFERENCE DECODE
  // Namespace 1: 512 B with PI type 1 in separate metadata. Namespace 2: 4 KiB, no metadata,
  // 2^40 + 5 blocks. Namespace 3 is inactive. Namespace 4: 512 B, PI type 3.
  localparam logic [63:0] Ns1Size = 64'h0000_0000_0010_0000;
  localparam logic [63:0] Ns2Size = 64'h0000_0100_0000_0005;
  localparam logic [63:0] Ns4Size = 64'h0000_0000_0001_0000;
  localparam logic [3:0] Mdts = 4'd5;  // 128 KiB

  function automatic unv_nsfmt_t ns_format(input int index);
    unv_nsfmt_t fmt;
    fmt = '0;
    case (index)
      0: begin
        fmt.active = 1'b1;
        fmt.ms8 = 1'b1;
        fmt.pit = 2'd1;
        fmt.nsze = Ns1Size;
      end
      1: begin
        fmt.active = 1'b1;
        fmt.lba4k  = 1'b1;
        fmt.nsze   = Ns2Size;
      end
      3: begin
        fmt.active = 1'b1;
        fmt.ms8 = 1'b1;
        fmt.ext = 1'b1;
        fmt.pit = 2'd3;
        fmt.nsze = Ns4Size;
      end
      default: fmt = '0;
    endcase
    return fmt;
  endfunction

  function automatic void reference(ref cmd_t c);
    unv_nsfmt_t fmt;
    bit has_data;
    bit hw_opc;
    logic [64:0] last;
    fmt = '0;
    if (c.nsid >= 1 && c.nsid <= NS_MAX) fmt = ns_format(int'(c.nsid) - 1);
    has_data = (c.opc == OPC_READ || c.opc == OPC_WRITE || c.opc == OPC_COMPARE);
    hw_opc = has_data || c.opc == OPC_FLUSH || c.opc == OPC_WRITE_ZEROES;
    c.lba4k = fmt.lba4k;
    c.pi = (fmt.pit != 0) && c.opc != OPC_FLUSH;
    c.blocks = int'(c.nlb) + 1;
    c.unit_count = fmt.lba4k ? c.blocks : (c.blocks + 7) / 8;
    c.total_bytes = fmt.lba4k ? 32'(c.blocks) * 4096 : 32'(c.blocks) * 512;
    c.exp_status = STATUS_OK;
    if (c.sqid != 0 && c.fuse == 2'b01) begin
      // A first half whose next SQE is not a second half
      c.kind = KIND_FAIL;
      c.exp_status = mk_status(SCT_GENERIC, SC_FUSED_MISSING);
      return;
    end
    if (c.sqid == 0 || !hw_opc) begin
      c.kind = KIND_FW;
      return;
    end
    c.kind = KIND_FAIL;
    last   = {1'b0, c.slba} + 65'(c.nlb);
    if (!(fmt.active || (c.opc == OPC_FLUSH && c.nsid == 32'hFFFF_FFFF))) begin
      c.exp_status = mk_status(SCT_GENERIC, SC_INVALID_NS);
    end else if ((has_data && c.psdt != 0)
        || (fmt.pit == 3 && c.prinfo[0] && c.opc != OPC_FLUSH)
        || (has_data && c.total_bytes > (32'd4096 << Mdts))) begin
      c.exp_status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
    end else if (c.opc != OPC_FLUSH && last >= {1'b0, fmt.nsze}) begin
      c.exp_status = mk_status(SCT_GENERIC, SC_LBA_RANGE);
    end else begin
      c.kind = KIND_HW;
      if (c.inj == INJ_XDONE) c.exp_status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      else if (c.inj == INJ_PI) c.exp_status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
      else c.exp_status = c.ftl_status;
    end
  endfunction

  // COMMAND MIX
  function automatic cmd_t make_cmd(input int id);
    cmd_t c;
    int   pick;
    c = '{default: 0, kind: KIND_HW, inj: INJ_NONE};
    c.id = id;
    c.sqid = 8'(1 + $urandom % 4);
    c.cid = 16'(id);
    c.prp1 = {32'h1000_0000, 20'(id), 12'h000};
    c.prp2 = {32'h2000_0000, 20'(id), 12'h000};
    c.eilbrt = $urandom;
    c.fua = chance(20);
    c.inj = INJ_NONE;
    c.ftl_status = STATUS_OK;
    pick = $urandom % 100;
    c.nsid = chance(50) ? 32'd1 : 32'd2;
    c.slba = 64'(id) * 64;
    c.nlb = chance(70) ? 16'($urandom % 12) : 16'($urandom % 40);
    if (c.nsid == 2) c.nlb = 16'($urandom % 4);
    if (pick < 35) c.opc = OPC_READ;
    else if (pick < 65) c.opc = OPC_WRITE;
    else if (pick < 70) c.opc = OPC_COMPARE;
    else if (pick < 74) c.opc = OPC_WRITE_ZEROES;
    else if (pick < 78) begin
      c.opc  = OPC_FLUSH;
      c.slba = '0;
      c.nlb  = '0;
      c.fua  = 1'b0;
      if (chance(50)) c.nsid = 32'hFFFF_FFFF;
    end else if (pick < 84) begin
      c.sqid = 8'd0;
      c.opc  = chance(50) ? ADM_IDENTIFY : ADM_GET_FEAT;
    end else if (pick < 86) begin
      c.opc = OPC_DSM;
    end else if (pick < 87) begin
      c.opc  = OPC_WRITE;
      c.fuse = 2'b01;
    end else begin
      // Decode errors
      c.opc = chance(50) ? OPC_READ : OPC_WRITE;
      case ($urandom % 7)
        0: c.nsid = 32'd0;
        1: c.nsid = 32'd3;
        2: c.nsid = 32'd40;
        3: c.psdt = 2'b11;
        4: c.nlb = 16'd256;  // 128 KiB plus one block
        5: begin
          c.nsid = 32'd2;
          c.slba = Ns2Size - 64'(c.nlb);
        end
        default: begin
          c.nsid   = 32'd4;
          c.prinfo = 4'b0001;
        end
      endcase
    end
    if (c.nsid == 2 && c.opc == OPC_READ && chance(20)) begin
      // Last blocks of the namespace, across the 32-bit boundary of the high word
      c.slba = Ns2Size - 64'(c.nlb) - 64'd1;
    end
    if (c.opc == OPC_READ || c.opc == OPC_WRITE || c.opc == OPC_COMPARE) begin
      if (c.nsid == 1 && c.fuse == 0 && c.psdt == 0) c.prinfo = chance(50) ? 4'b0111 : 4'b0000;
    end
    pick = $urandom % 100;
    if (c.opc == OPC_WRITE || c.opc == OPC_COMPARE || c.opc == OPC_READ) begin
      if (pick < 8) c.inj = INJ_XDONE;
      else if (pick < 14) c.inj = INJ_PI;
      else if (pick < 20) c.inj = INJ_FTL;
    end else if (c.opc == OPC_FLUSH || c.opc == OPC_WRITE_ZEROES) begin
      if (pick < 15) c.inj = INJ_FTL;
    end
    if (c.inj == INJ_FTL) c.ftl_status = mk_status(SCT_MEDIA, SC_UNRECOVERED_READ);
    reference(c);
    if (c.inj != INJ_NONE) begin
      c.inj_index = $urandom % (c.opc == OPC_READ ? c.blocks : c.unit_count);
    end
    c.fw_xfer = chance(50);
    c.dw0 = $urandom;
    if (c.kind == KIND_FW && chance(20)) c.exp_status = mk_status(SCT_GENERIC, SC_INVALID_OPCODE);
    return c;
  endfunction

  // FIELD CHECKS
  function automatic logic [31:0] reftag_of(input cmd_t c, input int block);
    unv_nsfmt_t fmt;
    fmt = ns_format(int'(c.nsid) - 1);
    return ((fmt.pit == 2) ? c.eilbrt : c.slba[31:0]) + 32'(block);
  endfunction

  // The last command of each SQ up to index last is made unfused
  task automatic unfuse_last(int last);
    for (int q = 1; q <= 4; q++) begin
      for (int i = last; i >= 0; i--) begin
        if (cmds[i].sqid == 8'(q)) begin
          if (cmds[i].fuse != 0) begin
            cmds[i].fuse = 2'b00;
            reference(cmds[i]);
          end
          break;
        end
      end
    end
  endtask

  // MAIN CYCLE LOOP
  // Inputs are driven after the falling edge, and handshakes are judged 1 ns later, so every
  // transfer seen here takes effect at the next rising edge.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("cmds=%d", num_cmds)) num_cmds = 600;
    if (!$value$plusargs("trace=%d", trace)) trace = 1'b0;
    if (!$value$plusargs("clear_at=%d", clear_at)) clear_at = 0;
    if (!$value$plusargs("wr_quota=%d", wr_quota)) wr_quota = WriteChunks;
    if (!$value$plusargs("shutdown_fetch=%d", shutdown_fetch)) shutdown_fetch = 0;
    void'($urandom(seed));
    for (int i = 0; i < num_cmds; i++) begin
      cmds.push_back(make_cmd(i));
      cid_cmd[i] = i;
    end
    // A first half needs a later SQE of its SQ to resolve it
    unfuse_last(num_cmds - 1);
    // The unit must go idle before the held fetch, so no first half waits for a held SQE
    if (shutdown_fetch > 0) unfuse_last(num_cmds - shutdown_fetch - 1);
    for (int i = 0; i < num_cmds; i++) begin
      if (cmds[i].kind == KIND_HW) expect_ftl.push_back(i);
      if (cmds[i].kind == KIND_FW) expect_mbox.push_back(i);
    end
    for (int c = 1; c <= WriteChunks; c++) pool_write.push_back(c);
    for (int c = WriteChunks + 1; c < NumChunks; c++) pool_read.push_back(c);
    credits = NUM_CTX;
  end

  // Namespace table and settings
  always_comb begin
    for (int i = 0; i < NS_MAX; i++) fwcfg.ns[i] = ns_format(i);
    fwcfg.mdts = Mdts;
    fwcfg.arb_burst = '0;
    fwcfg.arb_lpw = '0;
    fwcfg.arb_mpw = '0;
    fwcfg.arb_hpw = '0;
    fwcfg.coal_thr = '0;
    fwcfg.coal_time = '0;
    fwcfg.coal_dis = '0;
    fwcfg.wr_quota = (CHUNK_W + 1)'(wr_quota);
    fwcfg.rd_quota = '0;
  end

  initial begin
    rst_n = 1'b0;
    ctrl.run = 1'b0;
    ctrl.quiesce = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b1;
    ctrl.clear_func_next = 1'b1;
    ctrl.gen = '0;
    ctrl.iosqes = 4'd6;
    ctrl.iocqes = 4'd4;
    ctrl.ams = '0;
    ctrl.shutdown = 1'b0;
    ctrl.dma_busy = 1'b0;
    ctrl.fetch_cfs = 1'b0;
    sqe.valid = 1'b0;
    sqe.sqid = '0;
    sqe.entry = '0;
    sqe.pending = 1'b0;
    mbox.ready = 1'b0;
    fwcpl.valid = 1'b0;
    fwcpl.ctx = '0;
    fwcpl.status = '0;
    fwcpl.dw0 = '0;
    fwcpl.dw1 = '0;
    fwxfer.valid = 1'b0;
    fwxfer.ctx = '0;
    fwxfer.dir = DIR_C2H;
    fwxfer.offset = '0;
    fwxfer.len = '0;
    fwxfer.total = '0;
    xreq.ready = 1'b0;
    xreq.list_wait = 1'b0;
    xdone.valid = 1'b0;
    xdone.ctx = '0;
    xdone.dir = DIR_H2C;
    xdone.chunk = '0;
    xdone.status = '0;
    xdone.issued_valid = 1'b0;
    xdone.issued_ctx = '0;
    xdone.issued_chunk = '0;
    xdone.issued_drained = 1'b0;
    chunk.alloc_ready = 1'b0;
    chunk.alloc_chunk = '0;
    egr.ready = 1'b0;
    egr.done_valid = 1'b0;
    egr.done_ctx = '0;
    egr.done_chunk = '0;
    egr.done_status = '0;
    egr.done_pos = '0;
    ing.blk_valid = 1'b0;
    ing.blk_ctx = '0;
    ing.blk_chunk = '0;
    ing.blk_idx = '0;
    ing.blk_last = 1'b0;
    ing.blk_status = '0;
    ing.blk_pos = '0;
    ing.open_valid = 1'b0;
    ing.open_ctx = '0;
    ing.open_chunk = '0;
    cplreq.ready = 1'b0;
    cplreq.done_valid = 1'b0;
    cplreq.done_ctx = '0;
    cplreq.busy = 1'b0;
    ftl_cmd_ready = 1'b0;
    ftl_cpl_valid = 1'b0;
    ftl_cpl_tag = '0;
    ftl_cpl_status = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.clear_start_next = 1'b0;
    repeat (NUM_CTX + 63) @(negedge clk);
    ctrl.clear_next = 1'b0;
    ctrl.clear_func_next = 1'b0;
    ctrl.run   = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      if (cycle == clear_at) controller_reset();
      drive();
      #1;
      sample ();
      if (cycle > max_cycles) begin
        $display("TEST FAILED: watchdog after %0d cycles, %0d of %0d commands completed",
                 max_cycles, completed, num_cmds);
        $fatal(1, "watchdog");
      end
      if (flush_done_seen && completed == num_cmds) begin
        drain_cycles++;
        if (drain_cycles == 30) finish_checks();
      end
    end
  end

  // DRIVE
  bit sqe_taken;
  bit fwxfer_taken;
  bit fwcpl_taken;
  bit ftl_cpl_taken;
  bit blk_taken;

  // HELD FETCH
  // The last SQEs are granted once the unit is idle. The read address follows after up to 20
  // cycles, the read is out 20 to 300 cycles (host reads busy), and the SQEs are delivered 3
  // to 40 cycles after its last beat. The shutdown comes at any cycle from the grant until
  // delivery starts, so the flush must wait for commands the unit has not yet seen.
  task automatic held_fetch();
    if (!fetch_held && send_next == num_cmds - shutdown_fetch && !sqe.valid
        && completed == send_next) begin
      fetch_held = 1'b1;
      read_cycle = cycle + 1 + int'($urandom % 20);
      landed_cycle = read_cycle + 20 + int'($urandom % 281);
      deliver_cycle = landed_cycle + 3 + int'($urandom % 38);
      shutdown_cycle = cycle + int'($urandom % (deliver_cycle - cycle));
      $display("cycle %0d: fetch of %0d SQEs granted, read %0d to %0d, delivery %0d, shutdown %0d",
               cycle, shutdown_fetch, read_cycle, landed_cycle, deliver_cycle, shutdown_cycle);
    end
    sqe.pending = fetch_held && send_next < num_cmds;
    ctrl.dma_busy = fetch_held && cycle >= read_cycle && cycle < landed_cycle;
    if (fetch_held && cycle == shutdown_cycle) begin
      shutdown_phase = 1'b1;
      ctrl.shutdown  = 1'b1;
    end
  endtask

  task automatic drive();
    // Transfers judged last cycle took place at the rising edge in between
    if (sqe_taken) sqe.valid = 1'b0;
    if (fwxfer_taken) fwxfer.valid = 1'b0;
    if (fwcpl_taken) fwcpl.valid = 1'b0;
    if (ftl_cpl_taken) ftl_cpl_valid = 1'b0;
    if (blk_taken) ing.blk_valid = 1'b0;
    sqe_taken = 1'b0;
    fwxfer_taken = 1'b0;
    fwcpl_taken = 1'b0;
    ftl_cpl_taken = 1'b0;
    blk_taken = 1'b0;

    if (shutdown_fetch > 0) held_fetch();

    // SQE source, holding valid until taken
    if (!sqe.valid && send_next < num_cmds && credits > 0 && chance(70)
        && (shutdown_fetch == 0 || send_next < num_cmds - shutdown_fetch
            || (fetch_held && cycle >= deliver_cycle))) begin
      cmd_t c;
      unv_sqe_t e;
      c = cmds[send_next];
      e = '0;
      e[7:0] = c.opc;
      e[9:8] = c.fuse;
      e[15:14] = c.psdt;
      e[31:16] = c.cid;
      e[63:32] = c.nsid;
      e[191:128] = 64'h3000_0000_0000_0000 + 64'(c.id * 4096);
      e[255:192] = c.prp1;
      e[319:256] = c.prp2;
      e[383:320] = c.slba;
      e[399:384] = c.nlb;
      e[413:410] = c.prinfo;
      e[414] = c.fua;
      e[479:448] = c.eilbrt;
      e[511:480] = 32'h0000_1234;
      sqe.valid = 1'b1;
      sqe.sqid = c.sqid;
      sqe.entry = e;
    end

    // Shutdown once every command has completed, unless a held fetch brings it earlier
    if (completed == num_cmds && send_next == num_cmds && !shutdown_phase) begin
      shutdown_phase = 1'b1;
      ctrl.shutdown  = 1'b1;
    end

    // Completion unit busy while a taken completion's CQE write is on its way
    cplreq.busy = cycle <= cqe_last;

    ftl_cmd_ready = chance(70);
    mbox.ready = chance(50);
    xreq.ready = chance(70);
    xreq.list_wait = chance(20);
    egr.ready = chance(60);
    cplreq.ready = chance(60);

    // FTL completions, in any order
    if (!ftl_cpl_valid && ftl_cpl_q.size() > 0) begin
      int pick;
      pick = $urandom % ftl_cpl_q.size();
      if (ftl_cpl_q[pick].due <= cycle) begin
        ftl_cpl_valid = 1'b1;
        ftl_cpl_tag = ftl_cpl_q[pick].ctx;
        ftl_cpl_status = ftl_cpl_q[pick].status;
        ftl_cpl_q.delete(pick);
      end
    end

    // Pulses last one cycle
    xdone.valid = 1'b0;
    xdone.issued_valid = 1'b0;
    ing.open_valid = 1'b0;
    egr.done_valid = 1'b0;
    cplreq.done_valid = 1'b0;
    chunk.alloc_ready = 1'b0;

    for (int i = 0; i < xdone_q.size(); i++) begin
      if (xdone_q[i].due <= cycle) begin
        xdone.valid = 1'b1;
        xdone.ctx = xdone_q[i].ctx;
        xdone.dir = xdone_q[i].dir;
        xdone.chunk = xdone_q[i].chunk;
        xdone.status = xdone_q[i].status;
        xdone_q.delete(i);
        break;
      end
    end
    for (int i = 0; i < issued_q.size(); i++) begin
      if (issued_q[i].due <= cycle) begin
        xdone.issued_valid = 1'b1;
        xdone.issued_ctx = issued_q[i].ctx;
        xdone.issued_chunk = issued_q[i].chunk;
        xdone.issued_drained = issued_q[i].drained;
        // The buffer reads' report never comes before the issue report
        begin
          xdone_t d;
          d.due = cycle + 1 + int'($urandom % 30);
          d.ctx = issued_q[i].ctx;
          d.dir = DIR_C2H;
          d.chunk = issued_q[i].chunk;
          d.status = issued_q[i].status;
          xdone_q.push_back(d);
        end
        issued_q.delete(i);
        break;
      end
    end
    for (int i = 0; i < egr_done_q.size(); i++) begin
      if (egr_done_q[i].due <= cycle) begin
        egr.done_valid = 1'b1;
        egr.done_ctx = egr_done_q[i].ctx;
        egr.done_chunk = egr_done_q[i].chunk;
        egr.done_status = egr_done_q[i].status;
        egr_done_q.delete(i);
        break;
      end
    end
    for (int i = 0; i < cpl_done_q.size(); i++) begin
      if (cpl_done_q[i].due <= cycle) begin
        cplreq.done_valid = 1'b1;
        cplreq.done_ctx   = cpl_done_q[i].ctx;
        cpl_done_q.delete(i);
        break;
      end
    end

    // Write chunks from the write quota
    if (chunk.alloc_valid && pool_write.size() > 0 && chance(50)) begin
      int pick;
      pick = $urandom % pool_write.size();
      chunk.alloc_ready = 1'b1;
      chunk.alloc_chunk = CHUNK_W'(pool_write[pick]);
      pool_write.delete(pick);
    end

    // Read packets take a chunk from the read quota and report their blocks in order
    if (packet_q.size() > 0 && pool_read.size() > 0 && chance(40)) begin
      packet_t p;
      cmd_t c;
      int chunk_id;
      int first;
      int count;
      int pick;
      p = packet_q.pop_front();
      c = cmds[ctx_cmd[p.ctx]];
      pick = $urandom % pool_read.size();
      chunk_id = pool_read[pick];
      pool_read.delete(pick);
      chunk_owner[chunk_id] = p.ctx;
      chunk_is_read[chunk_id] = 1'b1;
      first = c.lba4k ? p.unit : p.unit * 8;
      count = c.lba4k ? 1 : ((c.blocks - first < 8) ? c.blocks - first : 8);
      chunk_blocks_left[chunk_id] = count;
      chunk_unit[chunk_id] = p.unit;
      chunk_requested[chunk_id] = 1'b0;
      chunk_drained[chunk_id] = 1'b0;
      chunk_issue_due[chunk_id] = 1'b0;
      chunk_issued_ok[chunk_id] = 1'b0;
      chunk_read_done[chunk_id] = 1'b0;
      ing.open_valid = 1'b1;
      ing.open_ctx = CTX_W'(p.ctx);
      ing.open_chunk = CHUNK_W'(chunk_id);
      for (int b = 0; b < count; b++) begin
        blk_t k;
        k.ctx = CTX_W'(p.ctx);
        k.chunk = CHUNK_W'(chunk_id);
        k.idx = BLK_IN_UNIT_W'(b);
        k.last = (b == count - 1);
        k.status = (c.inj == INJ_PI && c.inj_index == first + b) ?
            mk_status(SCT_MEDIA, SC_GUARD_CHECK) : STATUS_OK;
        k.final_cpl = (c.inj == INJ_FTL) && (p.unit == c.unit_count - 1) && (b == count - 1);
        k.opened = cycle;
        blk_q.push_back(k);
      end
      // The completion follows the last packet, possibly before its blocks are reported. A
      // failing FTL completes only after its last report, because the unit cannot tell how
      // many packets such an FTL sent.
      if (p.unit == c.unit_count - 1 && c.inj != INJ_FTL) begin
        ftl_cpl_t f;
        f.due = cycle + int'($urandom % 20);
        f.ctx = CTX_W'(p.ctx);
        f.status = c.ftl_status;
        ftl_cpl_q.push_back(f);
      end
    end

    if (!ing.blk_valid && blk_q.size() > 0 && blk_q[0].opened < cycle && chance(60)) begin
      blk_t k;
      k = blk_q.pop_front();
      blk_shown = k;
      ing.blk_valid = 1'b1;
      ing.blk_ctx = k.ctx;
      ing.blk_chunk = k.chunk;
      ing.blk_idx = k.idx;
      ing.blk_last = k.last;
      ing.blk_status = k.status;
    end

    // The host write side reports a unit issued once its blocks are checked, or at once when
    // its writes are dropped, and its buffer reads some cycles later
    foreach (chunk_requested[k]) begin
      if (chunk_requested[k] && !chunk_issue_due[k]
          && (chunk_drained[k] || chunk_blocks_left[k] == 0) && chance(
              30
          )) begin
        issued_t i;
        cmd_t c;
        c = cmds[ctx_cmd[chunk_owner[k]]];
        chunk_issue_due[k] = 1'b1;
        i.due = cycle + 1 + int'($urandom % 8);
        i.ctx = CTX_W'(chunk_owner[k]);
        i.chunk = CHUNK_W'(k);
        i.drained = chunk_drained[k];
        i.status = (c.inj == INJ_XDONE && inj_unit(c) == chunk_unit[k]) ?
            mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR) : STATUS_OK;
        issued_q.push_back(i);
      end
    end

    fw_drive();
  endtask

  function automatic int inj_unit(input cmd_t c);
    return c.lba4k ? c.inj_index : c.inj_index / 8;
  endfunction

  // FIRMWARE MODEL
  // Firmware takes a command, may move one unit of data for it, and posts its completion. Half
  // the time it posts before the transfer has finished, which the gate must hold back.
  task automatic fw_drive();
    case (fw_state)
      0: begin
        if (fw_q.size() > 0) begin
          fw_ctx   = fw_q.pop_front();
          fw_wait  = int'($urandom % 30);
          fw_state = 1;
        end
      end
      1: begin
        if (fw_wait > 0) fw_wait--;
        else if (cmds[ctx_cmd[fw_ctx]].fw_xfer) begin
          fwxfer.valid = 1'b1;
          fwxfer.ctx = CTX_W'(fw_ctx);
          fwxfer.dir = chance(50) ? DIR_C2H : DIR_H2C;
          fwxfer.offset = '0;
          fwxfer.len = XLEN_W'(4096);
          fwxfer.total = 32'd4096;
          fw_state = 2;
        end else begin
          fw_state = 3;
        end
      end
      2: ;
      3: begin
        cmd_t c;
        c = cmds[ctx_cmd[fw_ctx]];
        fwcpl.valid = 1'b1;
        fwcpl.ctx = CTX_W'(fw_ctx);
        fwcpl.status = c.exp_status;
        fwcpl.dw0 = c.dw0;
        fwcpl.dw1 = 32'hD1D1_0000 | 32'(c.id);
        fw_state = 4;
      end
      default: ;
    endcase
  endtask

  // SAMPLE
  task automatic sample ();
    if (trace) begin
      $display({"%0d sqe %b%b ftl %b%b mbox %b%b xreq %b%b egr %b%b alloc %b%b blk %b%b",
                " cpl %b%b ftlcpl %b%b"}, cycle, sqe.valid, sqe.ready, ftl_cmd_valid,
                 ftl_cmd_ready, mbox.valid, mbox.ready, xreq.valid, xreq.ready, egr.valid,
                 egr.ready, chunk.alloc_valid, chunk.alloc_ready, ing.blk_valid, ing.blk_ready,
                 cplreq.valid, cplreq.ready, ftl_cpl_valid, ftl_cpl_ready);
      $display("   pref %0d stored %0d s2 %b s3 %b issue %b out %b fail %b empty %b",
               dut.u_decode.u_free.pref_count, dut.u_decode.u_free.free_stored,
               dut.u_decode.s2_valid, dut.u_decode.s3_valid, dut.u_decode.issue_valid,
               dut.u_decode.u_issue.out_valid, dut.u_decode.fail_valid, dut.u_decode.sqe_empty);
    end
    // Context credits
    if (sqe.ctx_free) begin
      credits++;
      if (credits > NUM_CTX) fail("context credit returned twice");
    end

    if (sqe.valid && sqe.ready) begin
      credits--;
      send_next++;
      sqe_taken = 1'b1;
    end

    // Firmware mailbox
    if (mbox.valid && mbox.ready) begin
      int id;
      if (expect_mbox.size() == 0) begin
        fail("unexpected mailbox entry");
      end else begin
        id = expect_mbox.pop_front();
        if (mbox.sqid != cmds[id].sqid || sqe_cid(
                mbox.sqe
            ) != cmds[id].cid || sqe_opc(
                mbox.sqe
            ) != cmds[id].opc) begin
          fail($sformatf("mailbox entry is not command %0d", id));
        end
        if (ctx_cmd.exists(int'(mbox.ctx))) fail("mailbox context already in use");
        ctx_cmd[int'(mbox.ctx)] = id;
        xdone_pending[int'(mbox.ctx)] = 0;
        fw_q.push_back(int'(mbox.ctx));
      end
    end

    // Firmware transfer and completion handshakes
    if (fwxfer.done_valid) begin
      if (int'(fwxfer.done_ctx) != fw_xfer_ctx)
        fail("firmware transfer done for the wrong context");
      xfer_done_cmd[ctx_cmd[fw_xfer_ctx]] = 1'b1;
      if (fw_state == 5) fw_state = 3;
    end
    if (fwxfer.valid && fwxfer.ready) begin
      fwxfer_taken = 1'b1;
      fw_xfer_ctx  = int'(fwxfer.ctx);
      if (chance(50)) fw_state = 3;
      else fw_state = 5;
    end
    if (fwcpl.valid && fwcpl.ready) begin
      fwcpl_taken = 1'b1;
      fw_state = 0;
    end

    // FTL command port
    if (ftl_cmd_valid && ftl_cmd_ready) begin
      ftl_command();
    end

    // PI settings for reads
    if (ing.cfg_valid) begin
      cfg_seen[int'(ing.cfg_ctx)]  = 1'b1;
      cfg_picfg[int'(ing.cfg_ctx)] = ing.cfg_picfg;
    end

    if (ftl_cpl_valid && ftl_cpl_ready) begin
      ftl_cpl_taken = 1'b1;
      ftl_cpl_cycle[int'(ftl_cpl_tag)] = cycle;
      cplreq_seen[int'(ftl_cpl_tag)] = 1'b0;
    end
    if (cplreq.valid && ftl_cpl_cycle.exists(
            int'(cplreq.req.ctx)
        ) && !cplreq_seen[int'(cplreq.req.ctx)]) begin
      int latency;
      latency = cycle - ftl_cpl_cycle[int'(cplreq.req.ctx)];
      cplreq_seen[int'(cplreq.req.ctx)] = 1'b1;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end

    // A completion is released only after its walk end, and never while a list read waits
    if (xreq.end_valid) begin
      walk_ended[int'(xreq.end_ctx)] = 1'b1;
    end
    if (cplreq.valid && cplreq_open_q && list_wait_q) begin
      fail("completion request released while a list read waits for AR");
    end
    list_wait_q = xreq.list_wait;
    cplreq_open_q = !cplreq.valid || cplreq.ready;

    if (ctrl.flush_done) begin
      if (!shutdown_phase || !flush_seen) fail("flush done without a shutdown flush");
      flush_done_seen = 1'b1;
    end

    // Segment requests
    if (xreq.valid && xreq.ready) begin
      segment_request();
    end

    // Egress
    if (egr.valid && egr.ready) begin
      egress();
    end

    // Chunk release
    if (chunk.free_valid) begin
      chunk_free();
    end

    if (ing.blk_valid && ing.blk_ready) begin
      blk_taken = 1'b1;
      if (blk_shown.final_cpl) begin
        ftl_cpl_t f;
        f.due = cycle + 2;
        f.ctx = blk_shown.ctx;
        f.status = cmds[ctx_cmd[int'(blk_shown.ctx)]].ftl_status;
        ftl_cpl_q.push_back(f);
      end
    end

    // Completions
    if (cplreq.valid && cplreq.ready) begin
      completion();
    end
  endtask

  task automatic ftl_command();
    int   id;
    cmd_t c;
    int   tag;
    tag = int'(ftl_cmd_tag);
    if (fetch_held && cycle < deliver_cycle) begin
      fail("FTL command while the unit waits for SQEs fetched before the shutdown");
    end
    if (shutdown_phase && ftl_cmd_nsid == 32'hFFFF_FFFF && ftl_cmd_opc == FTL_FLUSH
        && expect_ftl.size() == 0) begin
      ftl_cpl_t f;
      if (flush_seen) fail("second shutdown flush");
      if (completed != num_cmds) begin
        fail($sformatf("shutdown flush with %0d of %0d commands completed", completed, num_cmds));
      end
      if (cycle <= cqe_last) fail("shutdown flush before the last CQE write left");
      if (ctx_cmd.exists(tag)) fail("shutdown flush on a context in use");
      flush_seen = 1'b1;
      flush_ctx = tag;
      f.due = cycle + 5;
      f.ctx = CTX_W'(tag);
      f.status = STATUS_OK;
      ftl_cpl_q.push_back(f);
      return;
    end
    if (expect_ftl.size() == 0) begin
      fail("unexpected FTL command");
      return;
    end
    id = expect_ftl.pop_front();
    c  = cmds[id];
    if (ftl_cmd_nsid != c.nsid || ftl_cmd_slba != c.slba || ftl_cmd_nlb != c.nlb
        || ftl_cmd_fua != c.fua || ftl_cmd_pi != c.pi) begin
      fail($sformatf("FTL command fields differ for command %0d", id));
    end
    case (c.opc)
      OPC_READ: if (ftl_cmd_opc != FTL_READ) fail("FTL opcode");
      OPC_WRITE: if (ftl_cmd_opc != FTL_WRITE) fail("FTL opcode");
      OPC_COMPARE: if (ftl_cmd_opc != FTL_COMPARE) fail("FTL opcode");
      OPC_WRITE_ZEROES: if (ftl_cmd_opc != FTL_WZEROES) fail("FTL opcode");
      default: if (ftl_cmd_opc != FTL_FLUSH) fail("FTL opcode");
    endcase
    if (ctx_cmd.exists(tag)) fail($sformatf("FTL tag %0d already in use", tag));
    ctx_cmd[tag] = id;
    wr_xreq_units[tag] = 0;
    wr_egr_units[tag] = 0;
    wr_ended[tag] = 1'b0;
    wr_pi_ended[tag] = 1'b0;
    ftl_cpl_queued[tag] = 1'b0;
    rd_xreq_units[tag] = 0;
    xdone_pending[tag] = 0;
    if (c.opc == OPC_READ) begin
      if (!cfg_seen.exists(tag) || !cfg_seen[tag]) begin
        fail("read issued before its PI settings");
      end else if (c.pi && cfg_picfg[tag].reftag != reftag_of(c, 0)) begin
        fail("read PI settings carry the wrong reference tag");
      end
      cfg_seen[tag] = 1'b0;
      for (int u = 0; u < c.unit_count; u++) begin
        packet_t p;
        p.ctx  = tag;
        p.unit = u;
        packet_q.push_back(p);
      end
    end else if (c.opc == OPC_FLUSH || c.opc == OPC_WRITE_ZEROES) begin
      ftl_cpl_t f;
      f.due = cycle + int'($urandom % 40);
      f.ctx = CTX_W'(tag);
      f.status = c.ftl_status;
      ftl_cpl_q.push_back(f);
      ftl_cpl_queued[tag] = 1'b1;
    end
  endtask

  task automatic segment_request();
    int tag;
    cmd_t c;
    xdone_t d;
    tag = int'(xreq.ctx);
    if (!ctx_cmd.exists(tag)) begin
      fail("segment request for a context not in use");
      return;
    end
    c = cmds[ctx_cmd[tag]];
    d.due = cycle + 3 + int'($urandom % 60);
    d.ctx = xreq.ctx;
    d.dir = xreq.dir;
    d.chunk = xreq.chunk;
    d.status = STATUS_OK;
    xdone_pending[tag] = xdone_pending[tag] + 1;
    if (c.kind == KIND_FW) begin
      if (xreq.chunk != FW_CHUNK || xreq.prp1 != c.prp1 || xreq.prp2 != c.prp2
          || xreq.nbytes != 13'd4096 || !xreq.first) begin
        fail("firmware transfer request fields");
      end
    end else if (xreq.dir == DIR_H2C) begin
      int unit;
      unit = wr_xreq_units[tag];
      if (c.opc != OPC_WRITE && c.opc != OPC_COMPARE) fail("host read for a command without one");
      if (!chunk_owner.exists(int'(xreq.chunk)) || chunk_owner[int'(xreq.chunk)] != -1) begin
        fail("write unit in a chunk that is not fresh");
      end
      chunk_owner[int'(xreq.chunk)] = tag;
      if (xreq.byte_off != 32'(unit) * 4096 || xreq.first != (unit == 0)
          || xreq.total_bytes != c.total_bytes || xreq.prp1 != c.prp1 || xreq.prp2 != c.prp2) begin
        fail($sformatf("write unit %0d request fields of command %0d", unit, c.id));
      end
      if (xreq.nbytes != 13'((c.total_bytes - 32'(unit) * 4096 > 4096) ? 4096
                                 : c.total_bytes - 32'(unit) * 4096)) begin
        fail("write unit length");
      end
      if (xreq.layout.lba4k != c.lba4k
          || xreq.layout.pi_xfer != (!c.lba4k && !(c.pi && c.prinfo[3]))) begin
        fail("write unit layout");
      end
      if (c.inj == INJ_XDONE && c.inj_index == unit) begin
        d.status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      end
      wr_xreq_units[tag] = unit + 1;
    end else begin
      int unit;
      int chunk_id;
      int left;
      unit = int'(xreq.byte_off) / 4096;
      chunk_id = int'(xreq.chunk);
      left = int'(c.total_bytes) - unit * 4096;
      if (c.opc != OPC_READ) fail("host write for a command without one");
      if (!chunk_owner.exists(
              chunk_id
          ) || chunk_owner[chunk_id] != tag || !chunk_is_read[chunk_id] ||
              chunk_unit[chunk_id] != unit) begin
        fail($sformatf(
             "read unit %0d of command %0d asks for chunk %0d, not its own", unit, c.id, chunk_id));
        return;
      end
      // A unit of a command that has failed may go without a request
      if (unit < rd_xreq_units[tag] || (unit > rd_xreq_units[tag] && c.inj == INJ_NONE)
          || xreq.first != (unit == 0) || xreq.byte_off != 32'(unit) * 4096
          || xreq.nbytes != 13'((left > 4096) ? 4096 : left) || xreq.total_bytes != c.total_bytes
          || xreq.prp1 != c.prp1 || xreq.prp2 != c.prp2 || xreq.layout.lba4k != c.lba4k) begin
        fail($sformatf(
             "read unit %0d of command %0d: offset %h first %b length %0d total %0d",
             unit,
             c.id,
             xreq.byte_off,
             xreq.first,
             xreq.nbytes,
             xreq.total_bytes
             ));
      end
      rd_xreq_units[tag] = unit + 1;
      chunk_requested[chunk_id] = 1'b1;
      // Once a unit fails, it and every later unit drop their writes
      chunk_drained[chunk_id] = (c.inj == INJ_XDONE || c.inj == INJ_PI) && unit >= inj_unit(c);
      return;
    end
    xdone_q.push_back(d);
  endtask

  task automatic egress();
    int tag;
    cmd_t c;
    egr_done_t d;
    tag = int'(egr.ctx);
    if (!ctx_cmd.exists(tag)) begin
      fail("egress for a context not in use");
      return;
    end
    c = cmds[ctx_cmd[tag]];
    if (wr_ended[tag]) begin
      fail($sformatf(
           "egress after command %0d (inj %0d at %0d) was abandoned: abandon %b unit %0d",
           c.id,
           c.inj,
           c.inj_index,
           egr.abandon,
           wr_egr_units[tag]
           ));
    end
    if (egr.abandon) begin
      if (c.inj != INJ_XDONE) fail($sformatf("abandon for command %0d without a host error", c.id));
      wr_ended[tag] = 1'b1;
      // The abandon beat leaves like a packet and gets its own done
      d.due = cycle + 2 + int'($urandom % 30);
      d.ctx = egr.ctx;
      d.chunk = egr.chunk;
      d.status = STATUS_OK;
      egr_done_q.push_back(d);
    end else begin
      int unit;
      int first;
      unit  = wr_egr_units[tag];
      first = c.lba4k ? unit : unit * 8;
      if (!chunk_owner.exists(int'(egr.chunk)) || chunk_owner[int'(egr.chunk)] != tag) begin
        fail("egress of a chunk the command does not hold");
      end else if (!chunk_landed[int'(egr.chunk)]) begin
        fail("egress before the unit landed");
      end
      if (egr.nblk != 4'(c.lba4k ? 1 : ((c.blocks - first < 8) ? c.blocks - first : 8))) begin
        fail("egress block count");
      end
      if (c.pi && egr.picfg.reftag != reftag_of(c, first)) fail("egress reference tag");
      if (egr.pi_en != c.pi || egr.lba4k != c.lba4k) fail("egress format");
      if (c.inj == INJ_XDONE && unit >= c.inj_index) fail("failed unit sent to the FTL");
      d.due = cycle + 2 + int'($urandom % 30);
      d.ctx = egr.ctx;
      d.chunk = egr.chunk;
      d.status = (c.inj == INJ_PI && c.inj_index == unit) ? mk_status(SCT_MEDIA, SC_GUARD_CHECK) :
          STATUS_OK;
      egr_done_q.push_back(d);
      wr_egr_units[tag] = unit + 1;
      // Units already handed over when the PI unit ends a command are dropped by it
      if (d.status != STATUS_OK) wr_pi_ended[tag] = 1'b1;
    end
    // The FTL completes once it has every unit or the command has been abandoned
    if (!ftl_cpl_queued[tag]
        && (wr_ended[tag] || wr_pi_ended[tag] || wr_egr_units[tag] == c.unit_count)) begin
      ftl_cpl_t f;
      f.due = cycle + 5 + int'($urandom % 20);
      f.ctx = egr.ctx;
      f.status = (wr_ended[tag] || wr_pi_ended[tag]) ? mk_status(SCT_MEDIA, SC_UNRECOVERED_READ) :
          c.ftl_status;
      ftl_cpl_q.push_back(f);
      ftl_cpl_queued[tag] = 1'b1;
    end
  endtask

  task automatic chunk_free();
    int id;
    id = int'(chunk.free_chunk);
    if (!chunk_owner.exists(id)) begin
      fail($sformatf("chunk %0d freed while not held", id));
      return;
    end
    if (chunk_is_read[id]) begin
      if (chunk.free_dir != DIR_C2H) fail("read chunk freed to the write quota");
      if (chunk_blocks_left[id] != 0) begin
        fail($sformatf(
             "read chunk %0d freed with %0d blocks still landing", id, chunk_blocks_left[id]));
      end
      if (chunk_requested[id] && !chunk_read_done[id]) begin
        fail($sformatf("read chunk %0d freed before its buffer reads were made", id));
      end
      pool_read.push_back(id);
    end else begin
      if (chunk.free_dir != DIR_H2C) fail("write chunk freed to the read quota");
      if (chunk_owner[id] >= 0) begin
        cmd_t c;
        c = cmds[ctx_cmd[chunk_owner[id]]];
        if (!chunk_landed[id]) fail("write chunk freed before its unit landed");
        if (!chunk_work_done[id] && c.inj != INJ_XDONE && c.inj != INJ_PI) begin
          fail("write chunk dropped from a command that has not failed");
        end
      end
      pool_write.push_back(id);
    end
    chunk_owner.delete(id);
    chunk_is_read.delete(id);
    chunk_work_done.delete(id);
    chunk_landed.delete(id);
  endtask

  task automatic completion();
    int tag;
    int id;
    int written;
    done_t d;
    tag = int'(cplreq.req.ctx);
    if (!walk_ended.exists(tag) || !walk_ended[tag]) fail("completion request without its walk end");
    walk_ended[tag] = 1'b0;
    if (!cid_cmd.exists(int'(cplreq.req.cid))) begin
      fail("completion for an unknown CID");
      return;
    end
    id = cid_cmd[int'(cplreq.req.cid)];
    if (cqe_seen.exists(id)) fail($sformatf("second completion for command %0d", id));
    cqe_seen[id] = 1;
    completed++;
    if (cplreq.req.sqid != cmds[id].sqid) fail("completion SQ ID");
    if (cplreq.req.status != cmds[id].exp_status) begin
      fail($sformatf(
           "command %0d opc %0h inj %0d: status %h, expected %h",
           id,
           cmds[id].opc,
           cmds[id].inj,
           cplreq.req.status,
           cmds[id].exp_status
           ));
    end
    if (cmds[id].kind == KIND_FW) begin
      if (cplreq.req.dw0 != cmds[id].dw0) fail("firmware completion DW0");
      if (cmds[id].fw_xfer && !xfer_done_cmd.exists(id)) begin
        fail($sformatf("firmware command %0d completed before its transfer", id));
      end
    end else if (cplreq.req.dw0 != '0 || cplreq.req.dw1 != '0) begin
      fail("hardware completion with DW0 or DW1 set");
    end
    if (cmds[id].kind != KIND_FAIL) begin
      if (!ctx_cmd.exists(tag) || ctx_cmd[tag] != id) fail("completion on the wrong context");
    end else begin
      if (ctx_cmd.exists(tag)) fail("failed command completed on a context in use");
      ctx_cmd[tag] = id;
      xdone_pending[tag] = 0;
    end
    if (xdone_pending[tag] != 0) begin
      fail($sformatf(
           "command %0d (opc %0h kind %0d inj %0d) completed with %0d transfers open",
           id,
           cmds[id].opc,
           cmds[id].kind,
           cmds[id].inj,
           xdone_pending[tag]
           ));
    end
    // A read may complete while its chunks are still read out, once every write is issued
    foreach (chunk_owner[k]) begin
      if (chunk_owner[k] == tag && !(chunk_is_read[k] && chunk_issued_ok[k])) begin
        fail($sformatf("completion of command %0d while it holds chunk %0d", id, k));
      end
    end
    d.due = cycle + 1 + int'($urandom % 10);
    d.ctx = cplreq.req.ctx;
    cpl_done_q.push_back(d);
    written = cycle + 2 + int'($urandom % 20);
    if (written > cqe_last) cqe_last = written;
  endtask

  // RESET IN MID-TRAFFIC
  // The FTL abort comes first, with a stale completion from its second cycle that must be
  // taken and dropped, then the clear. Commands in flight are lost and give no completion. The first SQE after the
  // clear is offered in the cycle the clear falls.
  task automatic controller_reset();
    sqe.valid = 1'b0;
    cplreq.busy = 1'b0;
    cqe_last = 0;
    fwxfer.valid = 1'b0;
    fwcpl.valid = 1'b0;
    ing.blk_valid = 1'b0;
    ing.open_valid = 1'b0;
    xdone.valid = 1'b0;
    xdone.issued_valid = 1'b0;
    egr.done_valid = 1'b0;
    cplreq.done_valid = 1'b0;
    chunk.alloc_ready = 1'b0;
    xreq.ready = 1'b0;
    egr.ready = 1'b0;
    cplreq.ready = 1'b0;
    mbox.ready = 1'b0;
    ftl_cmd_ready = 1'b0;
    ctrl.quiesce = 1'b1;
    ctrl.ftl_discard = 1'b1;
    @(negedge clk);
    ftl_cpl_valid = 1'b1;
    ftl_cpl_tag = '0;
    ftl_cpl_status = '0;
    repeat (7) @(negedge clk);
    ftl_cpl_valid = 1'b0;
    ctrl.ftl_discard = 1'b0;
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b1;
    @(negedge clk);
    ctrl.clear_start_next = 1'b0;
    repeat (NUM_CTX + 63) @(negedge clk);
    cycle += NUM_CTX + 72;

    // Model state starts again
    for (int id = 0; id < send_next; id++) begin
      if (!cqe_seen.exists(id)) begin
        cqe_seen[id] = 1;
        completed++;
        lost++;
      end
    end
    while (expect_ftl.size() > 0 && expect_ftl[0] < send_next) void'(expect_ftl.pop_front());
    while (expect_mbox.size() > 0 && expect_mbox[0] < send_next) void'(expect_mbox.pop_front());
    ctx_cmd.delete();
    xdone_pending.delete();
    cfg_seen.delete();
    ftl_cpl_cycle.delete();
    xdone_q.delete();
    egr_done_q.delete();
    ftl_cpl_q.delete();
    cpl_done_q.delete();
    packet_q.delete();
    blk_q.delete();
    fw_q.delete();
    fw_state = 0;
    chunk_owner.delete();
    chunk_is_read.delete();
    chunk_blocks_left.delete();
    chunk_unit.delete();
    chunk_requested.delete();
    chunk_drained.delete();
    chunk_issue_due.delete();
    chunk_issued_ok.delete();
    chunk_read_done.delete();
    issued_q.delete();
    chunk_work_done.delete();
    chunk_landed.delete();
    pool_write.delete();
    pool_read.delete();
    for (int c = 1; c <= WriteChunks; c++) pool_write.push_back(c);
    for (int c = WriteChunks + 1; c < NumChunks; c++) pool_read.push_back(c);
    credits = NUM_CTX;
    sqe_taken = 1'b0;
    fwxfer_taken = 1'b0;
    fwcpl_taken = 1'b0;
    ftl_cpl_taken = 1'b0;
    blk_taken = 1'b0;
    ctrl.clear_next = 1'b0;
    ctrl.quiesce = 1'b0;
    $display("controller reset at cycle %0d, %0d commands lost", clear_at, lost);
  endtask

  // END OF TEST
  task automatic finish_checks();
    if (credits != NUM_CTX) begin
      fail($sformatf(
           "%0d context credits returned of %0d after %0d CQE writes, %0d pending",
           credits,
           NUM_CTX,
           cqe_writes,
           cpl_done_q.size()
           ));
    end
    if (pool_write.size() != WriteChunks) fail("write chunks not returned");
    if (pool_read.size() != NumChunks - 1 - WriteChunks) fail("read chunks not returned");
    if (ctrl.cmd_busy) fail("command unit still busy");
    if (expect_ftl.size() != 0 || expect_mbox.size() != 0) fail("commands never issued");
    $display("FTL completion to completion request: %0d to %0d cycles", latency_min, latency_max);
    if (latency_min != 3) fail($sformatf("fastest completion took %0d cycles, not 3", latency_min));
    if (errors == 0) begin
      $display("%0d commands in %0d cycles", num_cmds, cycle);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "cmd test failed");
    end
    $finish;
  endtask

  // Reports that free model state: xdone and egress done pulses
  always @(negedge clk) begin
    #2;
    if (xdone.valid) begin
      int tag;
      int id;
      tag = int'(xdone.ctx);
      id  = int'(xdone.chunk);
      if (xdone.chunk != FW_CHUNK && xdone.dir == DIR_C2H) begin
        chunk_read_done[id] = 1'b1;
      end else begin
        xdone_pending[tag] = xdone_pending[tag] - 1;
        if (xdone.chunk != FW_CHUNK) chunk_landed[id] = 1'b1;
      end
    end
    if (xdone.issued_valid) begin
      xdone_pending[int'(xdone.issued_ctx)] = xdone_pending[int'(xdone.issued_ctx)] - 1;
      chunk_issued_ok[int'(xdone.issued_chunk)] = !xdone.issued_drained;
    end
    if (ing.blk_valid && ing.blk_ready) begin
      chunk_blocks_left[int'(ing.blk_chunk)] = chunk_blocks_left[int'(ing.blk_chunk)] - 1;
    end
    if (egr.done_valid) begin
      chunk_work_done[int'(egr.done_chunk)] = 1'b1;
    end
    if (chunk.alloc_ready && chunk.alloc_valid) begin
      chunk_owner[int'(chunk.alloc_chunk)] = -1;
      chunk_is_read[int'(chunk.alloc_chunk)] = 1'b0;
      chunk_work_done[int'(chunk.alloc_chunk)] = 1'b0;
      chunk_landed[int'(chunk.alloc_chunk)] = 1'b0;
    end
    if (cplreq.done_valid) begin
      ctx_cmd.delete(int'(cplreq.done_ctx));
      ftl_cpl_cycle.delete(int'(cplreq.done_ctx));
      cqe_writes++;
    end
  end

endmodule
