// SQE intake, context allocation, decode checks and FTL command issue.
module unv_cmd_decode
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter int unsigned WQ_DEPTH = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    quiesce,
    input logic                    shutdown,
    input logic                    cmd_busy,
    input logic       [       3:0] mdts,
    input unv_nsfmt_t [NS_MAX-1:0] ns,

    // SQE intake and context credits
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

    // Context allocation, seen by the gate and the data path
    output logic                      alloc_valid,
    output logic          [CTX_W-1:0] alloc_ctx,
    output logic          [QID_W-1:0] alloc_sqid,
    output logic          [     15:0] alloc_cid,
    output logic                      alloc_is_read,
    output logic                      alloc_uncounted,
    output unv_cmd_data_t             alloc_data,

    // Commands that fail decode go straight to the gate
    output logic                    fail_valid,
    input  logic                    fail_ready,
    output logic        [CTX_W-1:0] fail_ctx,
    output unv_status_t             fail_status,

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

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FreeCountW = $clog2(NUM_CTX + 1);
  localparam int unsigned SqeRecW = QID_W + SQE_W;
  localparam int unsigned WqCountW = $clog2(WQ_DEPTH + 1);
  localparam logic [NSID_W-1:0] NsidAll = '1;

  // Decoded command between the stages
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [NSID_W-1:0] nsid;
    logic [LBA_W-1:0]  slba;
    logic [NLB_W-1:0]  nlb;
    unv_ftl_op_e       opc;
    logic              fua;
    logic              pi_en;
    logic              lba4k;
    logic              wdata;        // Write or Compare, host data goes to the FTL
    unv_picfg_t        picfg;
    unv_cmd_data_t     data;
    unv_status_t       status;       // first failing check so far
    logic              range_check;
    logic [LBA_W-1:0]  nsze;
  } decoded_t;

  // FREE LIST
  logic free_write;
  logic [CTX_W-1:0] free_write_ctx;
  logic [CtxAddrW-1:0] free_write_ptr;
  logic [CtxAddrW-1:0] free_read_ptr;
  logic [FreeCountW-1:0] free_stored;
  logic free_read;
  logic free_read_q;
  logic [CTX_W-1:0] free_rdata;
  logic fill_active;
  logic [FreeCountW-1:0] fill_count;
  logic [1:0] pref_count;
  logic [1:0] pref_inflight;
  logic [CTX_W-1:0] pref_ctx[2];
  logic pref_pop;
  logic [CTX_W-1:0] pref_head;

  // Refill every context during clear, then recycle them as they come back
  logic clear_q;

  assign fill_active = clear && clear_q && (fill_count != FreeCountW'(NUM_CTX));
  assign free_write = fill_active || (ret_valid && !clear);
  assign free_write_ctx = fill_active ? CTX_W'(fill_count) : ret_ctx;
  assign free_read = !clear && (free_stored != '0)
      && ({1'b0, pref_count} + {1'b0, pref_inflight} < 3'd2);

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CTX_W)
  ) u_free_ram (
      .clk  (clk),
      .re   (free_read),
      .raddr(free_read_ptr),
      .rdata(free_rdata),
      .we   (free_write),
      .waddr(free_write_ptr),
      .wdata(free_write_ctx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      fill_count <= '0;
      free_write_ptr <= '0;
      free_read_ptr <= '0;
      free_stored <= '0;
      free_read_q <= 1'b0;
      pref_count <= '0;
      pref_inflight <= '0;
      sqe_ctx_free <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear && !clear_q) begin
        fill_count <= '0;
        free_write_ptr <= '0;
        free_read_ptr <= '0;
        free_stored <= '0;
      end else begin
        if (fill_active) begin
          fill_count <= fill_count + FreeCountW'(1);
        end
        if (free_write) begin
          free_write_ptr <= free_write_ptr + CtxAddrW'(1);
        end
        if (free_read) begin
          free_read_ptr <= free_read_ptr + CtxAddrW'(1);
        end
        free_stored <= free_stored + FreeCountW'(free_write) - FreeCountW'(free_read);
      end
      if (clear) begin
        free_read_q <= 1'b0;
        pref_count <= '0;
        pref_inflight <= '0;
      end else begin
        free_read_q <= free_read;
        pref_inflight <= pref_inflight + 2'(free_read) - 2'(free_read_q);
        pref_count <= pref_count + 2'(free_read_q) - 2'(pref_pop);
      end
      sqe_ctx_free <= ret_valid && ret_credit && !clear;
    end
  end

  // Two-entry prefetch of free contexts, head in slot 0
  always_ff @(posedge clk) begin
    if (pref_pop) begin
      // A full prefetch has no read in flight
      if (pref_count == 2'd2) begin
        pref_ctx[0] <= pref_ctx[1];
      end else if (free_read_q) begin
        pref_ctx[0] <= free_rdata;
      end
    end else if (free_read_q) begin
      if (pref_count == 2'd0) begin
        pref_ctx[0] <= free_rdata;
      end else begin
        pref_ctx[1] <= free_rdata;
      end
    end
  end

  assign pref_head = pref_ctx[0];

  // SQE INTAKE
  logic [SqeRecW-1:0] sqe_head_rec;
  logic sqe_empty;
  logic sqe_full;
  logic [1:0] sqe_count_unused;
  logic [SqeRecW-1:0] sqe_entries_unused[2];
  logic [1:0] sqe_valid_unused;
  logic sqe_pop;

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
      .full       (sqe_full),
      .count      (sqe_count_unused),
      .entries    (sqe_entries_unused),
      .entry_valid(sqe_valid_unused)
  );

  assign sqe_ready = !sqe_full && !clear;

  // FIRST STAGE: FIELDS, NAMESPACE AND LIMIT CHECKS
  unv_sqe_t entry;
  logic [QID_W-1:0] sqid;
  logic [7:0] opcode;
  logic [NSID_W-1:0] nsid;
  logic [NLB_W-1:0] nlb;
  logic [3:0] prinfo;
  logic is_read;
  logic is_write;
  logic is_compare;
  logic is_flush;
  logic is_wzeroes;
  logic has_data;
  logic to_firmware;
  logic nsid_in_table;
  logic [NS_IDX_W-1:0] ns_index;
  unv_nsfmt_t fmt;
  logic ns_ok;
  logic [NLB_W:0] blocks;
  logic [4:0] limit_shift;
  logic mdts_fail;
  logic psdt_fail;
  logic prinfo_fail;
  logic pi_on;
  unv_status_t first_status;
  decoded_t s1;
  logic [31:0] ref_base;

  assign {sqid, entry} = sqe_head_rec;
  assign opcode = sqe_opc(entry);
  assign nsid = sqe_nsid(entry);
  assign nlb = sqe_nlb(entry);
  assign prinfo = sqe_prinfo(entry);

  assign is_read = (opcode == OPC_READ);
  assign is_write = (opcode == OPC_WRITE);
  assign is_compare = (opcode == OPC_COMPARE);
  assign is_flush = (opcode == OPC_FLUSH);
  assign is_wzeroes = (opcode == OPC_WRITE_ZEROES);
  assign has_data = is_read || is_write || is_compare;
  assign to_firmware = (sqid == '0) || (sqe_fuse(
      entry
  ) != 2'b00) || !(has_data || is_flush || is_wzeroes);

  assign nsid_in_table = (nsid != '0) && (nsid <= NSID_W'(NS_MAX));
  assign ns_index = NS_IDX_W'(nsid - NSID_W'(1));
  assign fmt = ns[ns_index];
  assign ns_ok = (nsid_in_table && fmt.active) || (is_flush && nsid == NsidAll);
  assign pi_on = PI_EN && (fmt.pit != 2'd0);

  // MDTS is in 4 KiB pages; 512 B formats get eight blocks a page
  assign blocks = {1'b0, nlb} + (NLB_W + 1)'(1);
  assign limit_shift = {1'b0, mdts} + (fmt.lba4k ? 5'd0 : 5'd3);
  assign mdts_fail = has_data && (mdts != 4'd0) && (32'(blocks) > (32'd1 << limit_shift));
  // PSDT 01b and 10b take SGLs where they are built, 11b is reserved
  assign psdt_fail = has_data && ((sqe_psdt(entry) == 2'b11) ||
      (!SGL_EN && sqe_psdt(entry) != 2'b00));

  // A PI type needs the metadata, type 3 has no reference tag to check, and a build
  // without PI takes no metadata, PI type or PRINFO
  assign prinfo_fail = (has_data || is_wzeroes) &&
      (((fmt.pit != 2'd0) && !fmt.ms8) || ((fmt.pit == 2'd3) && prinfo[0]) ||
       (!PI_EN && (fmt.ms8 || (fmt.pit != 2'd0) || (prinfo != 4'd0))));

  always_comb begin
    first_status = STATUS_OK;
    if (!ns_ok) begin
      first_status = mk_status(SCT_GENERIC, SC_INVALID_NS);
    end else if (psdt_fail || prinfo_fail || mdts_fail) begin
      first_status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
    end
  end

  // Type 1 tags follow the LBA, types 2 and 3 start from CDW14
  assign ref_base = (fmt.pit == 2'd1) ? sqe_slba(entry) [31:0] : sqe_dw(entry, 14);

  always_comb begin
    s1 = '0;
    s1.ctx = pref_head;
    s1.nsid = nsid;
    s1.slba = sqe_slba(entry);
    s1.nlb = nlb;
    s1.fua = sqe_fua(entry) && !is_flush;
    s1.pi_en = PI_EN && fmt.ms8 && !is_flush;
    s1.lba4k = fmt.lba4k;
    s1.wdata = is_write || is_compare;
    if (is_read) begin
      s1.opc = FTL_READ;
    end else if (is_write) begin
      s1.opc = FTL_WRITE;
    end else if (is_wzeroes) begin
      s1.opc = FTL_WZEROES;
    end else if (is_compare) begin
      s1.opc = FTL_COMPARE;
    end else begin
      s1.opc = FTL_FLUSH;
    end
    s1.picfg.pit = pi_on ? fmt.pit : 2'd0;
    s1.picfg.pract = pi_on && prinfo[3];
    s1.picfg.prchk = pi_on ? prinfo[2:0] : 3'd0;
    s1.picfg.apptag = sqe_dw(entry, 15) [15:0];
    s1.picfg.appmask = sqe_dw(entry, 15) [31:16];
    s1.picfg.reftag = ref_base;
    s1.data.prp1 = sqe_prp1(entry);
    s1.data.prp2 = sqe_prp2(entry);
    s1.data.layout.lba4k = fmt.lba4k;
    s1.data.layout.ms8 = fmt.ms8;
    s1.data.layout.ext = fmt.ext;
    s1.data.layout.pi_xfer = fmt.ms8 && !(pi_on && prinfo[3]);
    s1.data.layout.sgl = SGL_EN && (sqe_psdt(entry) != 2'b00);
    s1.data.layout.msgl = SGL_EN && (sqe_psdt(entry) == 2'b10);
    s1.data.layout.mptr = sqe_mptr(entry);
    s1.data.total_bytes = fmt.lba4k ? (32'(blocks) << 12) : (32'(blocks) << 9);
    s1.data.nlb = nlb;
    s1.status = first_status;
    s1.range_check = !is_flush;
    s1.nsze = fmt.nsze;
    if (to_firmware) begin
      s1.data.layout = '0;
      s1.data.total_bytes = '0;
    end
  end

  // SECOND AND THIRD STAGES: SLBA PLUS NLB AGAINST THE NAMESPACE SIZE
  logic s2_valid;
  decoded_t s2;
  logic [32:0] s2_sum_lo;
  logic s3_valid;
  decoded_t s3;
  logic [32:0] s3_sum_hi;
  logic s3_lo_ge;
  logic s3_out_of_range;
  unv_status_t s3_status;
  logic s3_move;
  logic s2_move;
  logic s1_take_hw;
  logic s1_take_fw;
  logic issue_load;
  logic issue_valid;
  logic flush_take;

  assign s3_out_of_range = s3.range_check && (s3_sum_hi[32]
      || (s3_sum_hi[31:0] > s3.nsze[63:32])
      || ((s3_sum_hi[31:0] == s3.nsze[63:32]) && s3_lo_ge));

  always_comb begin
    s3_status = s3.status;
    if (s3.status == STATUS_OK && s3_out_of_range) begin
      s3_status = mk_status(SCT_GENERIC, SC_LBA_RANGE);
    end
  end

  assign s3_move = s3_valid && ((s3_status != STATUS_OK) ? (!fail_valid || fail_ready)
                                                         : (!issue_valid || issue_load));
  assign s2_move = s2_valid && (!s3_valid || s3_move);

  // A context must be waiting before an SQE leaves the intake
  assign s1_take_fw = !sqe_empty && (pref_count != 2'd0) && to_firmware && !clear
      && (!mbox_valid || mbox_ready);
  assign s1_take_hw = !sqe_empty && (pref_count != 2'd0) && !to_firmware && !clear
      && (!s2_valid || s2_move);
  assign sqe_pop = s1_take_fw || s1_take_hw;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (s1_take_hw) begin
        s2_valid <= 1'b1;
      end else if (s2_move) begin
        s2_valid <= 1'b0;
      end
      if (s2_move) begin
        s3_valid <= 1'b1;
      end else if (s3_move) begin
        s3_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_take_hw) begin
      s2 <= s1;
      s2_sum_lo <= {1'b0, s1.slba[31:0]} + 33'(s1.nlb);
    end
    if (s2_move) begin
      s3 <= s2;
      s3_sum_hi <= {1'b0, s2.slba[63:32]} + 33'(s2_sum_lo[32]);
      s3_lo_ge <= (s2_sum_lo[31:0] >= s2.nsze[31:0]);
    end
  end

  // CONTEXT ALLOCATION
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
      alloc_sqid <= sqid;
      alloc_cid <= sqe_cid(entry);
      alloc_is_read <= is_read && !to_firmware;
      alloc_uncounted <= to_firmware && (sqid == '0) && (opcode == ADM_AER);
      alloc_data <= s1.data;
    end
  end

  // FIRMWARE MAILBOX
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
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
      mbox_sqid <= sqid;
      mbox_sqe  <= entry;
    end
  end

  // DECODE FAILURES
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fail_valid <= 1'b0;
    end else if (s3_move && s3_status != STATUS_OK) begin
      fail_valid <= 1'b1;
    end else if (fail_ready) begin
      fail_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_move && s3_status != STATUS_OK) begin
      fail_ctx <= s3.ctx;
      fail_status <= s3_status;
    end
  end

  // ISSUE STAGE
  // Commands wait here before FTL issue; the PI settings of a read leave as it enters.
  decoded_t issue;
  logic out_valid;
  logic out_wdata;
  logic out_flush;
  logic out_move;
  logic out_free;
  logic [WqCountW-1:0] wq_reserved;

  assign out_move = out_valid && ftl_cmd_ready;
  assign out_free = !out_valid || out_move;
  assign wq_reserved = WqCountW'(out_valid && out_wdata);
  assign issue_load = issue_valid && !quiesce && out_free
      && (!issue.wdata || (wq_free > wq_reserved));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_valid <= 1'b0;
      cfg_valid   <= 1'b0;
    end else begin
      if (s3_move && s3_status == STATUS_OK) begin
        issue_valid <= 1'b1;
      end else if (issue_load) begin
        issue_valid <= 1'b0;
      end
      cfg_valid <= s3_move && (s3_status == STATUS_OK) && (s3.opc == FTL_READ);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_move && s3_status == STATUS_OK) begin
      issue <= s3;
      cfg_ctx <= s3.ctx;
      cfg_lba4k <= s3.lba4k;
      cfg_pi_en <= s3.pi_en;
      cfg_picfg <= s3.picfg;
    end
  end

  // SHUTDOWN FLUSH
  // The flush uses a context of its own, taken without a fetch credit and returned without one.
  logic flush_done_seen;

  assign flush_take = shutdown && !cmd_busy && !flush_active && !flush_done_seen && !clear
      && !quiesce && !issue_valid && out_free && (pref_count != 2'd0) && !sqe_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flush_active <= 1'b0;
      flush_done_seen <= 1'b0;
    end else begin
      if (flush_take) begin
        flush_active <= 1'b1;
      end else if (ret_valid && !ret_credit && flush_active && ret_ctx == flush_ctx) begin
        flush_active <= 1'b0;
        flush_done_seen <= 1'b1;
      end
      if (!shutdown) begin
        flush_done_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_take) begin
      flush_ctx <= pref_head;
    end
  end

  // FTL COMMAND
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (issue_load || flush_take) begin
      out_valid <= 1'b1;
    end else if (out_move) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      ftl_cmd_tag <= issue.ctx;
      ftl_cmd_nsid <= issue.nsid;
      ftl_cmd_slba <= issue.slba;
      ftl_cmd_nlb <= issue.nlb;
      ftl_cmd_opc <= issue.opc;
      ftl_cmd_fua <= issue.fua;
      ftl_cmd_pi <= issue.pi_en;
      out_wdata <= issue.wdata;
      out_flush <= 1'b0;
      wq_cmd.ctx <= issue.ctx;
      wq_cmd.data <= issue.data;
      wq_cmd.pi_en <= issue.pi_en;
      wq_cmd.picfg <= issue.picfg;
    end else if (flush_take) begin
      ftl_cmd_tag <= pref_head;
      ftl_cmd_nsid <= NsidAll;
      ftl_cmd_slba <= '0;
      ftl_cmd_nlb <= '0;
      ftl_cmd_opc <= FTL_FLUSH;
      ftl_cmd_fua <= 1'b0;
      ftl_cmd_pi <= 1'b0;
      out_wdata <= 1'b0;
      out_flush <= 1'b1;
    end
  end

  assign ftl_cmd_valid = out_valid;

  // The unit generator sees a write only once the FTL has taken its command
  assign wq_push = out_move && out_wdata;

  assign decode_busy = !sqe_empty || s2_valid || s3_valid || issue_valid || fail_valid
      || (out_valid && !out_flush);

endmodule
