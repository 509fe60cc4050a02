// SQE intake, context allocation, decode checks, fused pairs, abort matching and FTL issue.
module unv_cmd_decode
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter int unsigned WQ_DEPTH = 2,
    localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned AllocColW = CtxAddrW / 2,
    localparam int unsigned AllocRows = 1 << (CtxAddrW - AllocColW),
    localparam int unsigned AllocCols = 1 << AllocColW
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    clear_next,
    input logic                    quiesce,
    input logic                    shutdown,
    input logic                    fetch_cfs,
    input logic                    cmd_busy,
    input logic       [       3:0] mdts,
    input unv_nsfmt_t [NS_MAX-1:0] ns,

    // Queue pointers for the abort slots
    input logic [NQ-1:0]            sq_valid,
    input logic [NQ-1:0][QSZ_W-1:0] sq_tail,
    input logic [NQ-1:0][QSZ_W-1:0] sq_head,
    input logic [NQ-1:0][QSZ_W-1:0] sq_size,

    // SQE intake and context credits
    input  logic                 sqe_pending,
    input  logic                 sqe_valid,
    output logic                 sqe_ready,
    input  logic     [QID_W-1:0] sqe_sqid,
    input  unv_sqe_t             sqe_entry,
    output logic                 sqe_ctx_free,

    // Firmware mailbox
    output logic                 mbox_valid,
    input  logic                 mbox_ready,
    output logic     [CTX_W-1:0] mbox_ctx,
    output logic     [QID_W-1:0] mbox_sqid,
    output unv_sqe_t             mbox_sqe,

    // Read check settings for the PI unit
    output logic                   cfg_valid,
    output logic       [CTX_W-1:0] cfg_ctx,
    output logic                   cfg_lba4k,
    output logic       [NLB_W-1:0] cfg_nlb,
    output logic                   cfg_pi_en,
    output unv_picfg_t             cfg_picfg,

    // FTL command port
    output logic                 ftl_cmd_valid,
    input  logic                 ftl_cmd_ready,
    output logic [    CTX_W-1:0] ftl_cmd_tag,
    output logic [   NSID_W-1:0] ftl_cmd_nsid,
    output logic [    LBA_W-1:0] ftl_cmd_slba,
    output logic [    NLB_W-1:0] ftl_cmd_nlb,
    output logic [FTL_OPC_W-1:0] ftl_cmd_opc,
    output logic                 ftl_cmd_fua,
    output logic                 ftl_cmd_pi,

    // FTL completions taken and completion requests released, seen by the lock
    input logic                    ftl_done_valid,
    input logic        [CTX_W-1:0] ftl_done_ctx,
    input logic                    cpl_done_valid,
    input logic        [CTX_W-1:0] cpl_done_ctx,
    input unv_status_t             cpl_done_status,

    // Context allocation, seen by the gate and the data path
    output logic                      alloc_valid,
    output logic          [CTX_W-1:0] alloc_ctx,
    output logic          [QID_W-1:0] alloc_sqid,
    output logic          [     15:0] alloc_cid,
    output logic                      alloc_is_read,
    output logic                      alloc_uncounted,
    output unv_cmd_data_t             alloc_data,

    // The same context split into a one-hot row and column, the column zero without an
    // allocation, so the per-context flags decode it from flops
    output logic [AllocRows-1:0] alloc_row,
    output logic [AllocRows-1:0] alloc_read_row,
    output logic [AllocRows-1:0] alloc_uncounted_row,
    output logic [AllocCols-1:0] alloc_col,

    // Identity of each delivered command for the error log
    output logic              info_valid,
    output logic [ CTX_W-1:0] info_ctx,
    output logic              info_hw,
    output logic [NSID_W-1:0] info_nsid,
    output logic [ LBA_W-1:0] info_slba,
    output logic [      15:0] info_location,

    // Commands the hardware completes without the FTL
    output logic                    fail_valid,
    input  logic                    fail_ready,
    output logic        [CTX_W-1:0] fail_ctx,
    output unv_status_t             fail_status,
    output logic        [     31:0] fail_dw0,

    // Write-direction commands to the unit generator
    output logic                                   wq_push,
    output unv_cmd_wcmd_t                          wq_cmd,
    input  logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,

    // Contexts coming back
    input logic             ret_valid,
    input logic [CTX_W-1:0] ret_ctx,
    input logic             ret_credit,

    output logic             decode_busy,
    output logic             flush_active,
    output logic [CTX_W-1:0] flush_ctx
);

  localparam int unsigned SqeRecW = QID_W + SQE_W;

  typedef unv_cand_t cand_t;

  // FREE CONTEXTS
  logic pref_pop;
  logic pref_valid;
  logic [CTX_W-1:0] pref_head;

  unv_cmd_free #(
      .NUM_CTX(NUM_CTX)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .clear_next(clear_next),
      .ret_valid (ret_valid),
      .ret_ctx   (ret_ctx),
      .ret_credit(ret_credit),
      .ctx_free  (sqe_ctx_free),
      .pref_pop  (pref_pop),
      .pref_valid(pref_valid),
      .pref_head (pref_head)
  );

  // SQE INTAKE
  logic [SqeRecW-1:0] sqe_head_rec;
  logic sqe_empty;
  logic sqe_full_unused;
  logic [1:0] sqe_count;
  logic [1:0] sqe_count_next;
  logic [SqeRecW-1:0] sqe_entries[2];
  logic [1:0] sqe_entry_valid;
  logic sqe_pop;
  logic [1:0][QID_W-1:0] queued_sqid;

  unv_fifo #(
      .WIDTH(SqeRecW),
      .DEPTH(2)
  ) u_sqe_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (sqe_valid && sqe_ready),
      .push_data  ({sqe_sqid, sqe_entry}),
      .pop        (sqe_pop),
      .head       (sqe_head_rec),
      .empty      (sqe_empty),
      .full       (sqe_full_unused),
      .count      (sqe_count),
      .entries    (sqe_entries),
      .entry_valid(sqe_entry_valid)
  );

  // The ready flop says the intake will have room next cycle
  assign sqe_count_next = clear ? 2'd0 : sqe_count + 2'(sqe_valid && sqe_ready) - 2'(sqe_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sqe_ready <= 1'b0;
    end else begin
      sqe_ready <= !clear_next && (sqe_count_next != 2'd2);
    end
  end
  assign queued_sqid[0] = sqe_entries[0][SQE_W+:QID_W];
  assign queued_sqid[1] = sqe_entries[1][SQE_W+:QID_W];

  // INTAKE HEAD
  unv_sqe_t head_entry;
  logic [QID_W-1:0] head_sqid;
  logic [1:0] head_fuse;
  logic head_io;
  logic head_abort_cmd;

  assign {head_sqid, head_entry} = sqe_head_rec;
  assign head_fuse = sqe_fuse(head_entry);
  assign head_io = (head_sqid != '0);
  assign head_abort_cmd = !head_io && (sqe_opc(head_entry) == ADM_ABORT);

  // ABORT SLOTS
  logic abort_arm_valid;
  logic abort_arm_ready;
  logic [1:0] abort_queued;
  logic abort_arming;
  cand_t pop_cand;
  cand_t slot_armed;
  logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid;
  logic [ABORT_SLOTS-1:0][15:0] slot_cid;
  cand_t slot_mark;
  cand_t slot_match;
  cand_t cand_live;
  cand_t slot_finish;
  cand_t match_hold;
  logic abort_cpl_valid;
  logic abort_cpl_ready;
  logic [CTX_W-1:0] abort_cpl_ctx;
  unv_status_t abort_cpl_status;
  logic [31:0] abort_cpl_dw0;

  // Intake entries of the target SQ behind the Abort
  always_comb begin
    abort_queued = '0;
    for (int i = 0; i < 2; i++) begin
      if (sqe_entry_valid[i] && (sqe_entries[i][SQE_W+:QID_W] == QID_W'(sqe_dw(
              head_entry, 10
          ))) && (sqe_dw(
              head_entry, 10
          ) [15:QID_W] == '0)) begin
        abort_queued = abort_queued + 2'd1;
      end
    end
  end

  unv_cmd_abort #(
      .NQ(NQ)
  ) u_abort (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .arm_valid (abort_arm_valid),
      .arm_ready (abort_arm_ready),
      .arm_ctx   (pref_head),
      .arm_sqid  (sqe_dw(head_entry, 10) [15:0]),
      .arm_cid   (sqe_dw(head_entry, 10) [31:16]),
      .arm_queued(abort_queued),
      .arming    (abort_arming),
      .sq_valid  (sq_valid),
      .sq_tail   (sq_tail),
      .sq_head   (sq_head),
      .sq_size   (sq_size),
      .pop_valid (sqe_pop),
      .pop_sqid  (head_sqid),
      .pop_cand  (pop_cand),
      .armed     (slot_armed),
      .slot_sqid (slot_sqid),
      .slot_cid  (slot_cid),
      .mark      (slot_mark),
      .match     (slot_match),
      .cand_live (cand_live),
      .hold      (match_hold),
      .finish    (slot_finish),
      .cpl_valid (abort_cpl_valid),
      .cpl_ready (abort_cpl_ready),
      .cpl_ctx   (abort_cpl_ctx),
      .cpl_status(abort_cpl_status),
      .cpl_dw0   (abort_cpl_dw0)
  );

  // PAIRING ENTRIES
  logic pair_hit;
  logic pair_drop;
  logic pair_drop_deleted;
  logic [QID_W-1:0] pair_hit_sqid;
  logic [CTX_W-1:0] pair_hit_ctx;
  unv_sqe_t pair_hit_sqe;
  cand_t pair_hit_cand;
  logic pair_take;
  logic pair_full;
  logic pair_park;
  cand_t pair_cand_live;
  logic pair_busy;

  unv_cmd_pair #(
      .NQ(NQ)
  ) u_pair (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .sq_valid     (sq_valid),
      .shutdown     (shutdown),
      .fetch_cfs    (fetch_cfs),
      .fetch_pending(sqe_pending),
      .queued_valid (sqe_entry_valid),
      .queued_sqid  (queued_sqid),
      .lookup_sqid  (head_sqid),
      .hit          (pair_hit),
      .hit_ctx      (pair_hit_ctx),
      .hit_sqe      (pair_hit_sqe),
      .hit_cand     (pair_hit_cand),
      .hit_sqid     (pair_hit_sqid),
      .take         (pair_take),
      .full         (pair_full),
      .drop         (pair_drop),
      .drop_deleted (pair_drop_deleted),
      .park         (pair_park),
      .park_sqid    (head_sqid),
      .park_ctx     (pref_head),
      .park_sqe     (head_entry),
      .park_cand    (pop_cand),
      .mark         (slot_mark),
      .slot_sqid    (slot_sqid),
      .finish       (slot_finish),
      .cand_live    (pair_cand_live),
      .busy         (pair_busy)
  );

  // The pair formed at injection, waiting for its Write at the intake head
  logic pair_open;
  logic pair_mismatch;

  // INJECTION OF A WAITING FIRST HALF
  // A first half leaves its entry into a register one cycle before it enters decode, so the
  // lookup by SQ stays off the decode and pop paths. The intake head waits meanwhile.
  logic head_hit;
  logic load_inject;
  logic inject;  // the injection register is decoded this cycle
  logic s1_take_hw;
  unv_sqe_t inject_sqe;
  logic [CTX_W-1:0] inject_ctx;
  logic [QID_W-1:0] inject_sqid;
  cand_t inject_cand;
  logic inject_forms;  // the intake head is its second half
  logic inject_differ;
  logic inject_deleted;

  assign head_hit = !sqe_empty && head_io && pair_hit;
  assign load_inject = !inject && (head_hit || (pair_drop && !pair_open));
  assign pair_take = load_inject;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      inject <= 1'b0;
      inject_cand <= '0;
    end else begin
      if (load_inject) begin
        inject <= 1'b1;
      end else if (s1_take_hw) begin
        inject <= 1'b0;
      end
      inject_cand <= load_inject ? cand_update(
          pair_hit_cand, pair_hit_sqid, slot_mark, slot_finish, slot_sqid
      ) : cand_update(
          inject_cand, inject_sqid, slot_mark, slot_finish, slot_sqid
      );
    end
  end

  always_ff @(posedge clk) begin
    if (load_inject) begin
      inject_sqe <= pair_hit_sqe;
      inject_ctx <= pair_hit_ctx;
      inject_sqid <= pair_hit_sqid;
      inject_forms <= head_hit && (head_fuse == 2'b10);
      inject_differ <= (sqe_opc(
          pair_hit_sqe
      ) != OPC_COMPARE) || (sqe_opc(
          head_entry
      ) != OPC_WRITE) || (sqe_nsid(
          pair_hit_sqe
      ) != sqe_nsid(
          head_entry
      )) || (sqe_slba(
          pair_hit_sqe
      ) != sqe_slba(
          head_entry
      )) || (sqe_nlb(
          pair_hit_sqe
      ) != sqe_nlb(
          head_entry
      ));
      inject_deleted <= !head_hit && pair_drop_deleted;
    end
  end

  // FIRST STAGE: FIELDS, NAMESPACE AND LIMIT CHECKS
  // The decoder sees the intake head, or a waiting first half being injected ahead of it.
  unv_sqe_t entry;
  logic is_read;
  logic to_firmware;
  unv_status_t own_status;
  logic [15:0] own_errloc;
  unv_cmd_dec_t fields;
  unv_cmd_dec_t s1;
  logic [15:0] s1_errloc;  // for the error log
  cand_t s1_cand;

  assign entry = inject ? inject_sqe : head_entry;
  unv_cmd_fields #(
      .SGL_EN(SGL_EN),
      .PI_EN (PI_EN)
  ) u_fields (
      .entry      (entry),
      .io         (head_io),
      .mdts       (mdts),
      .ns         (ns),
      .fields     (fields),
      .is_read    (is_read),
      .to_firmware(to_firmware),
      .own_status (own_status),
      .own_errloc (own_errloc)
  );

  // Fused pair state of the intake head
  logic head_second;
  logic head_orphan;

  assign head_second = head_io && (head_fuse == 2'b10) && pair_open;
  assign head_orphan = head_io && (head_fuse == 2'b10) && !pair_open;

  // Abort matches where the command is delivered
  cand_t s1_match;
  cand_t issue_match;

  always_comb begin
    for (int k = 0; k < ABORT_SLOTS; k++) begin
      s1_match[k] = (inject ? inject_cand[k] : pop_cand[k]) && slot_armed[k] &&
          (sqe_cid(entry) == slot_cid[k]);
    end
  end

  // Routes of the intake head
  logic route_abort;
  logic route_park;
  logic route_fw;
  logic s1_take_fw;
  logic s1_take_abort;
  logic s1_take_park;
  logic s1_free;
  logic head_free;
  logic s2_valid;
  logic s2_move;

  assign route_abort = head_abort_cmd;
  assign route_park = head_io && (head_fuse == 2'b01) && !pair_full;
  assign route_fw = to_firmware && !route_abort && (!head_io || head_fuse == 2'b00) && !(|s1_match);

  // The intake head moves only when no first half of its SQ waits and none is being injected
  assign s1_free = !abort_arming;
  assign head_free = s1_free && !sqe_empty && !inject && !head_hit && pref_valid;
  assign s1_take_abort = head_free && route_abort && abort_arm_ready;
  assign s1_take_park = head_free && route_park;
  assign s1_take_fw = head_free && route_fw && (!mbox_valid || mbox_ready);
  assign s1_take_hw = (inject ? s1_free : (head_free && !route_abort && !route_park && !route_fw))
      && (!s2_valid || s2_move);
  assign sqe_pop = s1_take_abort || s1_take_park || s1_take_fw || (s1_take_hw && !inject);
  assign pair_park = s1_take_park;
  assign abort_arm_valid = head_free && route_abort;
  assign slot_match = (s1_take_hw ? s1_match : '0) | issue_match;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_open <= 1'b0;
      pair_mismatch <= 1'b0;
    end else if (s1_take_hw && inject) begin
      pair_open <= inject_forms;
      pair_mismatch <= inject_differ;
    end else if (sqe_pop) begin
      pair_open <= 1'b0;
    end
  end

  always_comb begin
    s1 = fields;
    s1.ctx = inject ? inject_ctx : pref_head;
    s1.sqid = inject ? inject_sqid : head_sqid;
    s1.cid = sqe_cid(entry);
    s1.status = own_status;
    s1_errloc = own_errloc;

    // Fused and abort outcomes, strongest last
    if (inject) begin
      s1.fuse = inject_forms ? FUSE_FIRST : FUSE_NONE;
      if (inject_deleted) begin
        s1.status = mk_status(SCT_GENERIC, SC_ABORT_SQ_DELETED);
        s1_errloc = ERRLOC_NONE;
      end else if (!inject_forms) begin
        s1.status = mk_status(SCT_GENERIC, SC_FUSED_MISSING);
        s1_errloc = ERRLOC_FUSE;
      end else if (inject_differ) begin
        s1.status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
        s1_errloc = ERRLOC_FUSE;
      end
    end else if (head_second) begin
      s1.fuse = FUSE_SECOND;
      if (pair_mismatch) begin
        s1.status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
        s1_errloc = ERRLOC_FUSE;
      end
    end else if (head_orphan || (head_io && head_fuse == 2'b01)) begin
      s1.status = mk_status(SCT_GENERIC, SC_FUSED_MISSING);
      s1_errloc = ERRLOC_FUSE;
    end else if (head_io && head_fuse == 2'b11) begin
      s1.status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
      s1_errloc = ERRLOC_FUSE;
    end
    if (|s1_match) begin
      s1.status = mk_status(SCT_GENERIC, SC_ABORT_REQUESTED);
      s1_errloc = ERRLOC_NONE;
    end
  end

  assign s1_cand = (inject ? inject_cand : pop_cand) & ~slot_finish;

  // ERROR LOG IDENTITY
  // Written at delivery, and again when a waiting first half is injected with its outcome.
  assign info_valid = sqe_pop || (s1_take_hw && inject);
  assign info_ctx = s1.ctx;
  assign info_hw = inject || !route_fw;
  assign info_nsid = (!inject && route_abort) ? '0 : fields.nsid;
  assign info_slba = (!inject && route_abort) ? '0 : s1.slba;
  assign info_location = s1_errloc;

  // SECOND AND THIRD STAGES: SLBA PLUS NLB AGAINST THE NAMESPACE SIZE
  cand_t s2_cand;
  logic s3_valid;
  unv_cmd_dec_t s3;
  cand_t s3_cand;
  unv_status_t s3_status;
  logic [LBA_W-1:0] s3_elba;
  logic issue_accept;
  logic issue_valid;
  logic grant_s3;

  unv_cmd_range u_range (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s1_take     (s1_take_hw),
      .s1          (s1),
      .s1_cand     (s1_cand),
      .s2_valid    (s2_valid),
      .s2_move     (s2_move),
      .s2_cand     (s2_cand),
      .slot_mark   (slot_mark),
      .slot_finish (slot_finish),
      .slot_sqid   (slot_sqid),
      .s3_valid    (s3_valid),
      .s3          (s3),
      .s3_status   (s3_status),
      .s3_elba     (s3_elba),
      .s3_cand     (s3_cand),
      .issue_accept(issue_accept),
      .grant_s3    (grant_s3)
  );

  // CONTEXT ALLOCATION
  logic flush_take;
  logic [CtxAddrW-1:0] pref_addr;
  logic [AllocRows-1:0] pref_row;
  logic head_read;
  logic head_uncounted;

  assign pref_addr = CtxAddrW'(pref_head);
  assign pref_row = AllocRows'(1) << (pref_addr >> AllocColW);
  assign head_read = is_read && !to_firmware;
  assign head_uncounted = to_firmware && !head_io && (sqe_opc(head_entry) == ADM_AER);

  assign pref_pop = sqe_pop || flush_take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      alloc_valid <= 1'b0;
    end else begin
      alloc_valid <= sqe_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (sqe_pop) begin
      alloc_ctx <= pref_head;
      alloc_sqid <= head_sqid;
      alloc_cid <= sqe_cid(head_entry);
      alloc_is_read <= head_read;
      alloc_uncounted <= head_uncounted;
      alloc_data <= s1.data;
    end
  end

  // The rows follow the intake head every cycle and only the column waits for the pop, which
  // keeps the pop's load small
  always_ff @(posedge clk) begin
    alloc_row <= pref_row;
    alloc_read_row <= head_read ? pref_row : '0;
    alloc_uncounted_row <= head_uncounted ? pref_row : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      alloc_col <= '0;
    end else begin
      alloc_col <= sqe_pop ? (AllocCols'(1) << pref_addr[AllocColW-1:0]) : '0;
    end
  end

  // FIRMWARE MAILBOX
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      mbox_valid <= 1'b0;
    end else if (s1_take_fw) begin
      mbox_valid <= 1'b1;
    end else if (mbox_ready) begin
      mbox_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_take_fw) begin
      mbox_ctx  <= pref_head;
      mbox_sqid <= head_sqid;
      mbox_sqe  <= head_entry;
    end
  end

  // ISSUE STAGE, WAIT LIST AND FTL COMMAND
  cand_t issue_cand;
  cand_t wait_cand;
  logic  issue_busy;

  unv_cmd_issue #(
      .NUM_CTX (NUM_CTX),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .clear_next      (clear_next),
      .quiesce         (quiesce),
      .shutdown        (shutdown),
      .cmd_busy        (cmd_busy),
      .s3_valid        (s3_valid),
      .s3              (s3),
      .s3_status       (s3_status),
      .s3_elba         (s3_elba),
      .s3_cand         (s3_cand),
      .issue_accept    (issue_accept),
      .grant_s3        (grant_s3),
      .slot_armed      (slot_armed),
      .slot_sqid       (slot_sqid),
      .slot_cid        (slot_cid),
      .slot_mark       (slot_mark),
      .slot_finish     (slot_finish),
      .issue_valid     (issue_valid),
      .issue_cand      (issue_cand),
      .issue_match     (issue_match),
      .match_hold      (match_hold),
      .wait_cand       (wait_cand),
      .abort_cpl_valid (abort_cpl_valid),
      .abort_cpl_ready (abort_cpl_ready),
      .abort_cpl_ctx   (abort_cpl_ctx),
      .abort_cpl_status(abort_cpl_status),
      .abort_cpl_dw0   (abort_cpl_dw0),
      .pref_valid      (pref_valid),
      .pref_head       (pref_head),
      .intake_idle     (sqe_empty && !inject && !pair_busy),
      .flush_take      (flush_take),
      .cfg_valid       (cfg_valid),
      .cfg_ctx         (cfg_ctx),
      .cfg_lba4k       (cfg_lba4k),
      .cfg_nlb         (cfg_nlb),
      .cfg_pi_en       (cfg_pi_en),
      .cfg_picfg       (cfg_picfg),
      .ftl_cmd_valid   (ftl_cmd_valid),
      .ftl_cmd_ready   (ftl_cmd_ready),
      .ftl_cmd_tag     (ftl_cmd_tag),
      .ftl_cmd_nsid    (ftl_cmd_nsid),
      .ftl_cmd_slba    (ftl_cmd_slba),
      .ftl_cmd_nlb     (ftl_cmd_nlb),
      .ftl_cmd_opc     (ftl_cmd_opc),
      .ftl_cmd_fua     (ftl_cmd_fua),
      .ftl_cmd_pi      (ftl_cmd_pi),
      .ftl_done_valid  (ftl_done_valid),
      .ftl_done_ctx    (ftl_done_ctx),
      .cpl_done_valid  (cpl_done_valid),
      .cpl_done_ctx    (cpl_done_ctx),
      .cpl_done_status (cpl_done_status),
      .fail_valid      (fail_valid),
      .fail_ready      (fail_ready),
      .fail_ctx        (fail_ctx),
      .fail_status     (fail_status),
      .fail_dw0        (fail_dw0),
      .wq_push         (wq_push),
      .wq_cmd          (wq_cmd),
      .wq_free         (wq_free),
      .ret_valid       (ret_valid),
      .ret_ctx         (ret_ctx),
      .ret_credit      (ret_credit),
      .busy            (issue_busy),
      .flush_active    (flush_active),
      .flush_ctx       (flush_ctx)
  );

  // ABORT CANDIDATES IN FLIGHT
  assign cand_live = pair_cand_live | (inject ? inject_cand : '0) | (s2_valid ? s2_cand : '0)
      | (s3_valid ? s3_cand : '0)
      | (issue_valid ? issue_cand : '0) | wait_cand;

  assign decode_busy = !sqe_empty || inject || s2_valid || s3_valid || issue_busy || pair_busy;

endmodule
