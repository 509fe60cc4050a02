// SGL walker engine: the data and metadata descriptor walks of one context.
module unv_xlat_sgl
  import unv_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,  // data walk queue, a power of two
    parameter int unsigned META_ENTRIES = 8,  // metadata walk queue
    localparam int unsigned CountW = 28,
    localparam int unsigned SlotW = HADDR_W - 3,
    localparam int unsigned SaveW = 1 + 2 + HADDR_W + 32 + SlotW + CountW + 1 + 32 + 1 + STATUS_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // REQUEST
    input  logic                      start,
    input  logic                      start_first,
    input  logic                      start_reload,
    input  logic        [  CTX_W-1:0] req_ctx,
    input  unv_dir_e                  req_dir,
    input  logic        [CHUNK_W-1:0] req_chunk,
    input  logic        [       11:0] req_byte_off,
    input  logic        [       31:0] req_blk_first,
    input  logic        [       31:0] req_lin,
    input  logic        [       12:0] req_host_len,
    input  logic        [       32:0] req_pi_low,
    input  logic        [ XLEN_W-1:0] req_nbytes,
    input  logic        [HADDR_W-1:0] req_prp1,
    input  logic        [HADDR_W-1:0] req_prp2,
    input  unv_layout_t               req_layout,
    input  logic        [  SaveW-1:0] reload_state,   // context RAM word, the cycle after start
    input  logic                      fail,           // a data read of the bound context failed
    input  logic                      stop,           // the bound context's walk ends
    output logic                      busy,
    output logic                      bound,
    output logic        [  CTX_W-1:0] bound_ctx,
    output logic                      read_pending,
    output logic        [  SaveW-1:0] save_state,

    // SEGMENT READS, DATA WALK FIRST
    output logic [        1:0] list_req,
    input  logic [        1:0] list_grant,
    output logic [HADDR_W-1:0] list_addr     [2],
    output logic [ XLEN_W-1:0] list_len      [2],
    input  logic [        1:0] list_rsp_valid,
    input  logic [HDATA_W-1:0] list_rsp_data,
    input  logic               list_rsp_last,
    input  logic               list_rsp_err,

    // JOB TO THE SEGMENT GENERATOR
    output logic                      job_valid,
    input  logic                      job_ready,
    output logic        [  CTX_W-1:0] job_ctx,
    output unv_dir_e                  job_dir,
    output logic        [CHUNK_W-1:0] job_chunk,
    output logic                      job_err,
    output unv_status_t               job_status,
    output logic        [       11:0] job_data_boff,
    output logic        [        5:0] job_pi_boff,
    output logic        [ XLEN_W-1:0] job_nbytes,
    output logic        [        3:0] job_nblocks,
    output logic                      job_lba4k,
    output logic                      job_ext_pi,
    output logic                      job_sep_pi,
    output logic                      job_msgl,
    output logic        [HADDR_W-1:0] job_pi_addr,
    output logic                      job_cont,        // the rest of a parked request
    output logic        [        2:0] job_cont_phase,
    output logic        [ XLEN_W-1:0] job_cont_left,
    output logic        [        6:0] job_cont_sep,

    // DESCRIPTORS WHILE THE GENERATOR RUNS THE JOB, DATA WALK FIRST
    output logic        [        1:0] head_valid,
    output logic        [        1:0] head_more,
    output unv_xdesc_e                head_kind     [2],
    output logic        [HADDR_W-1:0] head_addr     [2],
    output logic        [       31:0] head_len      [2],
    input  logic        [        1:0] pop,
    input  logic        [        1:0] wb,
    input  logic        [HADDR_W-1:0] wb_addr,
    input  logic        [       31:0] wb_len,
    input  logic                      done,
    input  logic                      done_err,
    input  unv_status_t               done_status,
    input  logic                      park,
    input  logic        [        2:0] park_phase,
    input  logic        [ XLEN_W-1:0] park_left,
    input  logic        [        6:0] park_sep,
    input  logic        [        3:0] park_blocks,
    input  logic        [       11:0] park_data_boff,
    input  logic        [        5:0] park_pi_boff,
    input  logic        [HADDR_W-1:0] park_pi_addr
);

  localparam logic [1:0] ModeInline = 2'd0;
  localparam logic [1:0] ModeFetch = 2'd1;
  localparam logic [1:0] ModeReload = 2'd2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_ALIGN_DATA,
    ST_SKIP_DATA,
    ST_ALIGN_META,
    ST_SKIP_META,
    ST_WAIT,
    ST_OFFER,
    ST_RUN,
    ST_SETTLE,
    ST_PARKED  // the rest of the request waits for descriptors
  } state_e;

  state_e state;

  // REQUEST REGISTERS
  logic [CTX_W-1:0] ctx;
  unv_dir_e dir;
  logic [CHUNK_W-1:0] chunk;
  logic [11:0] byte_off;
  logic [XLEN_W-1:0] nbytes;
  logic [127:0] sgl1;
  logic lba4k;
  logic [63:0] mptr;
  logic first_req;
  logic reload_req;
  logic ext_pi;
  logic sep_pi;
  logic use_meta;  // separate metadata through a metadata SGL
  logic [31:0] blk_first;
  logic [3:0] nblocks;
  logic [31:0] data_start;
  logic [12:0] data_len;
  logic [31:0] data_end;
  logic [31:0] meta_start;
  logic [31:0] meta_end;
  logic [32:0] pi_sum_low;
  logic [HADDR_W-1:0] pi_addr;

  // WALK POSITION
  logic [31:0] data_pos;
  logic [31:0] meta_pos;
  logic sticky_err;
  unv_status_t sticky_status;

  logic [4:0] req_shift;
  logic req_ext_pi;
  logic req_sep_pi;
  assign req_shift  = req_layout.lba4k ? 5'd12 : 5'd9;
  assign req_ext_pi = req_layout.ms8 && req_layout.ext && req_layout.pi_xfer;
  assign req_sep_pi = req_layout.ms8 && !req_layout.ext && req_layout.pi_xfer;

  logic unused_layout;
  assign unused_layout = req_layout.sgl;

  assign busy = (state != ST_IDLE);
  assign bound_ctx = ctx;

  always_ff @(posedge clk) begin
    if (start) begin
      ctx <= req_ctx;
      dir <= req_dir;
      chunk <= req_chunk;
      byte_off <= req_byte_off;
      nbytes <= req_nbytes;
      sgl1 <= {req_prp2, req_prp1};
      lba4k <= req_layout.lba4k;
      mptr <= req_layout.mptr;
      first_req <= start_first;
      reload_req <= start_reload;
      ext_pi <= req_ext_pi;
      sep_pi <= req_sep_pi;
      use_meta <= req_sep_pi && req_layout.msgl;
      blk_first <= req_blk_first;
      pi_sum_low <= req_pi_low;
      nblocks <= 4'(req_nbytes >> req_shift);
      data_start <= req_lin;
      data_len <= req_host_len;
    end

    if (state == ST_PREP1) begin
      data_end   <= data_start + 32'(data_len);
      meta_start <= {blk_first[28:0], 3'b000};
    end

    if (state == ST_PREP2) begin
      meta_end <= meta_start + {25'd0, nblocks, 3'b000};
      pi_addr  <= {mptr[63:32] + 32'(pi_sum_low[32]) + {29'd0, blk_first[31:29]}, pi_sum_low[31:0]};
    end
  end

  // WALKERS
  logic [1:0] walk_start;
  logic [1:0] walk_mode[2];
  logic [1:0] skip;
  logic [31:0] skip_from[2];
  logic [31:0] skip_to[2];
  logic [1:0] skip_busy;
  logic [33:0] decode_pos[2];
  logic [1:0] marked;
  logic [1:0] full;
  logic [1:0] pending;

  logic save_head_valid;
  unv_xdesc_e save_head_kind;
  logic [HADDR_W-1:0] save_head_addr;
  logic [31:0] save_head_len;
  logic [SlotW-1:0] save_after_slot;
  logic [CountW-1:0] save_after_left;
  logic save_after_last;

  logic r_head_valid;
  unv_xdesc_e r_head_kind;
  logic [HADDR_W-1:0] r_head_addr;
  logic [31:0] r_head_len;
  logic [SlotW-1:0] r_after_slot;
  logic [CountW-1:0] r_after_left;
  logic r_after_last;
  logic [31:0] r_pos;
  logic r_sticky;
  unv_status_t r_status;

  // The context RAM word is registered before use
  logic [SaveW-1:0] reload_q;

  always_ff @(posedge clk) begin
    if (state == ST_PREP1) begin
      reload_q <= reload_state;
    end
  end

  assign {r_head_valid, r_head_kind, r_head_addr, r_head_len, r_after_slot, r_after_left,
          r_after_last, r_pos, r_sticky, r_status} = reload_q;

  assign save_state = {
    save_head_valid,
    save_head_kind,
    save_head_addr,
    save_head_len,
    save_after_slot,
    save_after_left,
    save_after_last,
    data_pos,
    sticky_err,
    sticky_status
  };

  assign read_pending = |pending;

  // WALK END
  // No segment read starts once the command has failed or its completion is released
  logic halted;
  logic walk_over;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      halted <= 1'b0;
    end else if (stop) begin
      halted <= 1'b1;
    end
  end

  assign walk_over = stop || halted || sticky_err;

  unv_xlat_desc #(
      .ENTRIES(ENTRIES),
      .META   (1'b0)
  ) u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .hold            (state == ST_PREP1 || state == ST_PREP2),
      .halt            (walk_over),
      .start           (walk_start[0]),
      .start_mode      (walk_mode[0]),
      .start_dir       (dir),
      .start_desc      (sgl1),
      .start_slot      (r_after_slot),
      .start_left      (r_after_left),
      .start_in_last   (r_after_last),
      .start_bad       (1'b0),
      .start_head_valid(r_head_valid),
      .start_head_kind (r_head_kind),
      .start_head_addr (r_head_addr),
      .start_head_len  (r_head_len),
      .start_pos       ((walk_mode[0] == ModeReload) ? r_pos : 32'd0),
      .head_valid      (head_valid[0]),
      .head_more       (head_more[0]),
      .head_kind       (head_kind[0]),
      .head_addr       (head_addr[0]),
      .head_len        (head_len[0]),
      .pop             (pop[0]),
      .wb              (wb[0]),
      .wb_addr         (wb_addr),
      .wb_len          (wb_len),
      .skip            (skip[0]),
      .skip_from       (skip_from[0][28:0]),
      .skip_to         (skip_to[0][28:0]),
      .skip_busy       (skip_busy[0]),
      .decode_pos      (decode_pos[0]),
      .marked          (marked[0]),
      .full            (full[0]),
      .pending         (pending[0]),
      .save_head_valid (save_head_valid),
      .save_head_kind  (save_head_kind),
      .save_head_addr  (save_head_addr),
      .save_head_len   (save_head_len),
      .save_after_slot (save_after_slot),
      .save_after_left (save_after_left),
      .save_after_last (save_after_last),
      .list_req        (list_req[0]),
      .list_grant      (list_grant[0]),
      .list_addr       (list_addr[0]),
      .list_len        (list_len[0]),
      .list_rsp_valid  (list_rsp_valid[0]),
      .list_rsp_data   (list_rsp_data),
      .list_rsp_last   (list_rsp_last),
      .list_rsp_err    (list_rsp_err)
  );

  // The metadata walk restarts at MPTR after a reload and skips to its place
  logic unused_meta_save;
  logic meta_save_valid;
  unv_xdesc_e meta_save_kind;
  logic [HADDR_W-1:0] meta_save_addr;
  logic [31:0] meta_save_len;
  logic [SlotW-1:0] meta_save_slot;
  logic [CountW-1:0] meta_save_left;
  logic meta_save_last;

  assign unused_meta_save = ^{meta_save_valid, meta_save_kind, meta_save_addr, meta_save_len,
                              meta_save_slot, meta_save_left, meta_save_last};

  unv_xlat_desc #(
      .ENTRIES(META_ENTRIES),
      .META   (1'b1)
  ) u_meta (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .hold            (state == ST_PREP1 || state == ST_PREP2),
      .halt            (walk_over),
      .start           (walk_start[1]),
      .start_mode      (walk_mode[1]),
      .start_dir       (dir),
      .start_desc      ('0),
      .start_slot      (mptr[HADDR_W-1:3]),
      .start_left      (CountW'(1)),
      .start_in_last   (1'b0),
      .start_bad       (!use_meta || mptr[2:0] != '0),
      .start_head_valid(1'b0),
      .start_head_kind (XD_DATA),
      .start_head_addr ('0),
      .start_head_len  ('0),
      .start_pos       ('0),
      .head_valid      (head_valid[1]),
      .head_more       (head_more[1]),
      .head_kind       (head_kind[1]),
      .head_addr       (head_addr[1]),
      .head_len        (head_len[1]),
      .pop             (pop[1]),
      .wb              (wb[1]),
      .wb_addr         (wb_addr),
      .wb_len          (wb_len),
      .skip            (skip[1]),
      .skip_from       (skip_from[1][28:0]),
      .skip_to         (skip_to[1][28:0]),
      .skip_busy       (skip_busy[1]),
      .decode_pos      (decode_pos[1]),
      .marked          (marked[1]),
      .full            (full[1]),
      .pending         (pending[1]),
      .save_head_valid (meta_save_valid),
      .save_head_kind  (meta_save_kind),
      .save_head_addr  (meta_save_addr),
      .save_head_len   (meta_save_len),
      .save_after_slot (meta_save_slot),
      .save_after_left (meta_save_left),
      .save_after_last (meta_save_last),
      .list_req        (list_req[1]),
      .list_grant      (list_grant[1]),
      .list_addr       (list_addr[1]),
      .list_len        (list_len[1]),
      .list_rsp_valid  (list_rsp_valid[1]),
      .list_rsp_data   (list_rsp_data),
      .list_rsp_last   (list_rsp_last),
      .list_rsp_err    (list_rsp_err)
  );

  // WALK CONTROL
  logic data_ahead;
  logic data_behind;
  logic meta_ahead;
  logic meta_behind;
  logic data_ready;
  logic meta_ready;

  assign data_ahead  = data_pos > data_start;
  assign data_behind = data_pos < data_start;
  assign meta_ahead  = meta_pos > meta_start;
  assign meta_behind = meta_pos < meta_start;
  assign data_ready  = (decode_pos[0] >= {2'b00, data_end}) || marked[0] || full[0];
  assign meta_ready  = !use_meta || (decode_pos[1] >= {2'b00, meta_end}) || marked[1] || full[1];

  always_comb begin
    walk_start = '0;
    walk_mode[0] = ModeInline;
    walk_mode[1] = ModeFetch;
    skip = '0;
    skip_from[0] = data_pos;
    skip_to[0] = data_start;
    skip_from[1] = meta_pos;
    skip_to[1] = meta_start;
    // A new command restarts both walks, since either may hold a read of the old one
    if (state == ST_PREP1 && first_req) begin
      walk_start = 2'b11;
    end else if (state == ST_PREP2 && reload_req) begin
      walk_start   = {use_meta, 1'b1};
      walk_mode[0] = ModeReload;
    end
    // A restart waits for the walk's read in flight, which would land on the new walk
    if (state == ST_ALIGN_DATA && !sticky_err) begin
      walk_start[0] = data_ahead && !pending[0];
      skip[0] = data_behind;
    end
    if (state == ST_ALIGN_META && !sticky_err && use_meta) begin
      walk_start[1] = meta_ahead && !pending[1];
      skip[1] = meta_behind;
    end
  end

  // REQUEST STATE MACHINE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_IDLE;
      job_valid <= 1'b0;
      bound <= 1'b0;
      sticky_err <= 1'b0;
      sticky_status <= STATUS_OK;
      data_pos <= '0;
      meta_pos <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            bound <= 1'b1;
            state <= ST_PREP1;
          end
        end
        ST_PREP1: begin
          if (first_req) begin
            sticky_err <= 1'b0;
            sticky_status <= STATUS_OK;
            data_pos <= '0;
            meta_pos <= '0;
          end
          state <= ST_PREP2;
        end
        ST_PREP2: begin
          if (reload_req) begin
            sticky_err <= r_sticky;
            sticky_status <= r_status;
            data_pos <= r_pos;
            meta_pos <= '0;
          end
          state <= ST_ALIGN_DATA;
        end
        ST_ALIGN_DATA: begin
          if (sticky_err) begin
            state <= ST_WAIT;
          end else if (data_ahead) begin
            if (!pending[0]) begin
              data_pos <= '0;
            end
          end else if (data_behind) begin
            data_pos <= data_start;
            state <= ST_SKIP_DATA;
          end else begin
            state <= ST_ALIGN_META;
          end
        end
        ST_SKIP_DATA: begin
          if (!skip_busy[0] && !skip[0]) begin
            state <= ST_ALIGN_META;
          end
        end
        ST_ALIGN_META: begin
          if (!use_meta) begin
            state <= ST_WAIT;
          end else if (meta_ahead) begin
            if (!pending[1]) begin
              meta_pos <= '0;
            end
          end else if (meta_behind) begin
            meta_pos <= meta_start;
            state <= ST_SKIP_META;
          end else begin
            state <= ST_WAIT;
          end
        end
        ST_SKIP_META: begin
          if (!skip_busy[1] && !skip[1]) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (sticky_err || (data_ready && meta_ready)) begin
            state <= ST_OFFER;
            job_valid <= 1'b1;
          end
        end
        ST_OFFER: begin
          if (job_ready) begin
            job_valid <= 1'b0;
            state <= job_err ? ST_IDLE : ST_RUN;
          end
        end
        ST_PARKED: begin
          if (sticky_err || (data_ready && meta_ready)) begin
            state <= ST_OFFER;
            job_valid <= 1'b1;
          end
        end
        ST_RUN: begin
          if (park) begin
            state <= ST_PARKED;
          end else if (done) begin
            data_pos <= data_end;
            meta_pos <= meta_end;
            if (done_err && !sticky_err) begin
              sticky_err <= 1'b1;
              sticky_status <= done_status;
            end
            state <= ST_SETTLE;
          end
        end
        default: state <= ST_IDLE;
      endcase

      // The command has failed, so what is left of it ends without waiting for its walk
      if (fail && !sticky_err) begin
        sticky_err <= 1'b1;
        sticky_status <= mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      end
    end
  end

  // JOB PAYLOAD
  always_ff @(posedge clk) begin
    if (state == ST_RUN && park) begin
      job_cont <= 1'b1;
      job_cont_phase <= park_phase;
      job_cont_left <= park_left;
      job_cont_sep <= park_sep;
      job_nblocks <= park_blocks;
      job_data_boff <= park_data_boff;
      job_pi_boff <= park_pi_boff;
      job_pi_addr <= park_pi_addr;
    end else if (state == ST_PARKED) begin
      job_err <= sticky_err;
      job_status <= sticky_status;
    end else if (state == ST_WAIT) begin
      job_cont <= 1'b0;
      job_ctx <= ctx;
      job_dir <= dir;
      job_chunk <= chunk;
      job_err <= sticky_err;
      job_status <= sticky_status;
      job_data_boff <= byte_off;
      job_pi_boff <= lba4k ? 6'd0 : {byte_off[11:9], 3'b000};
      job_nbytes <= nbytes;
      job_nblocks <= nblocks;
      job_lba4k <= lba4k;
      job_ext_pi <= ext_pi;
      job_sep_pi <= sep_pi;
      job_msgl <= use_meta;
      job_pi_addr <= pi_addr;
    end
  end

endmodule
