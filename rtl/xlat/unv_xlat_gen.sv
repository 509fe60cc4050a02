// Segment generator: cuts one request into host segments, one a cycle.
module unv_xlat_gen
  import unv_pkg::*;
#(
    parameter int unsigned ENGINE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // JOB
    input  logic                             job_valid,
    output logic                             job_ready,
    input  logic        [         CTX_W-1:0] job_ctx,
    input  unv_dir_e                         job_dir,
    input  logic        [       CHUNK_W-1:0] job_chunk,
    input  logic                             job_err,
    input  unv_status_t                      job_status,
    input  logic        [3*(HADDR_W-12)-1:0] job_frames,
    input  logic        [              11:0] job_page_off,
    input  logic        [              11:0] job_data_boff,
    input  logic        [               5:0] job_pi_boff,
    input  logic        [        XLEN_W-1:0] job_nbytes,
    input  logic        [               3:0] job_nblocks,
    input  logic                             job_lba4k,
    input  logic                             job_ext_pi,
    input  logic                             job_sep_pi,
    input  logic        [       HADDR_W-1:0] job_pi_addr,
    input  logic                             job_sgl,
    input  logic                             job_msgl,
    input  logic        [      ENGINE_W-1:0] job_engine,
    input  logic                             job_cont,        // a parked request goes on
    input  logic        [               2:0] job_cont_phase,
    input  logic        [        XLEN_W-1:0] job_cont_left,
    input  logic        [               6:0] job_cont_sep,

    // DESCRIPTORS OF THE SGL ENGINE IN USE, DATA WALK FIRST
    output logic        [ENGINE_W-1:0] engine,
    output logic                       owns,            // an SGL job runs or is being reported
    input  logic        [         1:0] head_valid,
    input  logic        [         1:0] head_more,       // a descriptor waits behind the head
    input  unv_xdesc_e                 head_kind  [2],
    input  logic        [ HADDR_W-1:0] head_addr  [2],
    input  logic        [        31:0] head_len   [2],
    output logic        [         1:0] pop,
    output logic        [         1:0] wb,
    output logic        [ HADDR_W-1:0] wb_addr,
    output logic        [        31:0] wb_len,
    output logic                       done,
    output logic                       done_err,
    output unv_status_t                done_status,

    // REQUEST PARKED FOR WANT OF DESCRIPTORS, WITH WHERE IT STANDS
    output logic               park,
    output logic [        2:0] park_phase,
    output logic [ XLEN_W-1:0] park_left,
    output logic [        6:0] park_sep,
    output logic [        3:0] park_blocks,
    output logic [       11:0] park_data_boff,
    output logic [        5:0] park_pi_boff,
    output logic [HADDR_W-1:0] park_pi_addr,

    // SEGMENTS
    output logic                          seg_valid,
    input  logic                          seg_ready,
    output logic            [  CTX_W-1:0] seg_ctx,
    output unv_dir_e                      seg_dir,
    output logic            [HADDR_W-1:0] seg_haddr,
    output logic            [ XLEN_W-1:0] seg_len,
    output unv_seg_target_e               seg_target,
    output logic            [CHUNK_W-1:0] seg_chunk,
    output logic            [       11:0] seg_boff,
    output logic                          seg_last,
    output logic                          seg_more,
    output logic                          seg_err,
    output unv_status_t                   seg_status
);

  localparam int unsigned FrameW = HADDR_W - 12;
  localparam logic [XLEN_W-1:0] PiBytes = XLEN_W'(8);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_ERR,
    PH_DATA,
    PH_EXT_PI,
    PH_SEP_PI,
    PH_SWAP,  // data descriptor back to its walk, metadata walk next
    PH_FLUSH,  // descriptor in use back to its walk, engine told
    PH_PARK  // descriptors ran out, the engine keeps the rest of the request
  } phase_e;

  phase_e phase;
  phase_e resume_phase;

  logic [CTX_W-1:0] ctx;
  unv_dir_e dir;
  logic [CHUNK_W-1:0] chunk;
  unv_status_t status;
  logic [FrameW-1:0] frames[3];
  logic [1:0] page_index;
  logic [11:0] page_off;
  logic [11:0] data_boff;
  logic [5:0] pi_boff;
  logic [XLEN_W-1:0] piece_left;
  logic [3:0] blocks_left;
  logic lba4k;
  logic ext_pi;
  logic sep_pi;
  logic sgl;
  logic msgl;
  logic [HADDR_W-1:0] pi_addr;
  logic [6:0] sep_left;

  // DESCRIPTOR IN USE
  // Its length is split at bit 13 and the upper part's decrement is kept ready, so a step
  // needs only a 13-bit subtract.
  logic x_valid;
  logic x_meta;
  unv_xdesc_e x_kind;
  logic [FrameW-1:0] x_page;
  logic [11:0] x_off;
  logic [12:0] x_low;
  logic [18:0] x_high;
  logic [18:0] x_high_less;
  logic x_big;  // x_high is not zero
  logic x_big_less;  // x_high_less is not zero

  logic out_free;
  logic cursor_phase;
  logic x_phase;  // the step takes its host bytes from the descriptor in use
  logic x_load;
  logic x_mark;
  logic step;
  logic [FrameW-1:0] frame_now;
  logic [11:0] off_now;

  // A PRP request spans at most three host pages
  assign frame_now = !sgl ? ((page_index == 2'd0) ? frames[0] :
      (page_index == 2'd1) ? frames[1] : frames[2]) : x_page;
  assign off_now = sgl ? x_off : page_off;

  assign cursor_phase = (phase == PH_DATA) || (phase == PH_EXT_PI) || (phase == PH_SEP_PI && msgl);
  assign x_phase = sgl && cursor_phase;
  assign x_load = x_phase && !x_valid && head_valid[x_meta];
  assign x_mark = x_phase && x_valid && (x_kind == XD_MARK);

  assign out_free = !seg_valid || seg_ready;
  assign step = out_free && (phase == PH_ERR || phase == PH_DATA || phase == PH_EXT_PI ||
      phase == PH_SEP_PI) && (!x_phase || x_valid);
  assign job_ready = (phase == PH_IDLE) && job_valid;
  // A PRP job leaves engine pointing at no SGL engine of its own
  assign owns = sgl && ((phase != PH_IDLE) || done);

  // NEXT SEGMENT
  logic [XLEN_W-1:0] to_page_end;
  logic [XLEN_W-1:0] to_pi_page_end;
  logic [XLEN_W-1:0] limit;
  logic [XLEN_W-1:0] length;
  logic piece_done;
  logic x_done;
  logic [12:0] off_sum;
  logic [13:0] low_diff;

  // Bytes to the end of the host page are kept in registers beside the offsets
  logic [12:0] page_left;
  logic [12:0] x_page_left;
  logic [12:0] pi_page_left;

  assign to_page_end = XLEN_W'(sgl ? x_page_left : page_left);
  assign to_pi_page_end = XLEN_W'(pi_page_left);

  always_comb begin
    if (phase == PH_SEP_PI) begin
      limit = XLEN_W'(sep_left);
      if (!msgl && to_pi_page_end < limit) begin
        limit = to_pi_page_end;
      end else if (msgl && to_page_end < limit) begin
        limit = to_page_end;
      end
    end else begin
      limit = piece_left;
      if (to_page_end < limit) begin
        limit = to_page_end;
      end
    end
    length = limit;
    if (x_phase && !x_big && (XLEN_W'(x_low) < limit)) begin
      length = XLEN_W'(x_low);
    end
  end

  assign x_done = x_phase && !x_mark && !x_big && (XLEN_W'(x_low) == length);
  assign piece_done = (phase == PH_SEP_PI) ? (XLEN_W'(sep_left) == length) : (piece_left == length);
  assign off_sum = 13'(off_now) + 13'(length);
  assign low_diff = {1'b0, x_low} - 14'(length);

  // LAST SEGMENT OF THE REQUEST
  logic request_done;
  always_comb begin
    case (phase)
      PH_ERR: request_done = 1'b1;
      PH_DATA: request_done = x_mark || (piece_done && !ext_pi && !sep_pi);
      PH_EXT_PI: request_done = x_mark || (piece_done && (blocks_left == 4'd1));
      PH_SEP_PI: request_done = x_mark || piece_done;
      default: request_done = 1'b0;
    endcase
  end

  // PARKING
  // A step that uses up the last queued descriptor of a walk that the request still needs
  // ends a piece. The request is handed back to its engine and offered again once the walk
  // has more, so a slow segment read never holds this generator.
  phase_e phase_after;
  logic   park_now;

  always_comb begin
    phase_after = phase;
    if (piece_done) begin
      case (phase)
        PH_DATA:   phase_after = ext_pi ? PH_EXT_PI : ((sgl && msgl) ? PH_SWAP : PH_SEP_PI);
        PH_EXT_PI: phase_after = PH_DATA;
        default:   phase_after = PH_IDLE;
      endcase
    end
  end

  assign park_now = step && x_done && !request_done && !head_more[x_meta] &&
      ((phase_after == PH_DATA) || (phase_after == PH_EXT_PI) ||
       (phase_after == PH_SEP_PI && msgl));

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase <= PH_IDLE;
    end else if (job_ready) begin
      phase <= job_err ? PH_ERR : (job_cont ? phase_e'(job_cont_phase) : PH_DATA);
    end else if (phase == PH_SWAP) begin
      phase <= PH_SEP_PI;
    end else if (phase == PH_FLUSH || phase == PH_PARK) begin
      phase <= PH_IDLE;
    end else if (step) begin
      if (request_done) begin
        phase <= (sgl && phase != PH_ERR) ? PH_FLUSH : PH_IDLE;
      end else if (park_now) begin
        phase <= PH_PARK;
      end else begin
        phase <= phase_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_now) begin
      resume_phase <= phase_after;
    end
  end

  assign park = (phase == PH_PARK);
  assign park_phase = resume_phase;
  assign park_left = piece_left;
  assign park_sep = sep_left;
  assign park_blocks = blocks_left;
  assign park_data_boff = data_boff;
  assign park_pi_boff = pi_boff;
  assign park_pi_addr = pi_addr;

  always_ff @(posedge clk) begin
    if (job_ready) begin
      ctx <= job_ctx;
      dir <= job_dir;
      chunk <= job_chunk;
      status <= job_status;
      for (int k = 0; k < 3; k++) begin
        frames[k] <= job_frames[k*FrameW+:FrameW];
      end
      page_index <= '0;
      page_off <= job_page_off;
      page_left <= 13'd4096 - 13'(job_page_off);
      data_boff <= job_data_boff;
      pi_boff <= job_pi_boff;
      if (job_cont) begin
        piece_left <= job_cont_left;
      end else begin
        piece_left <= job_ext_pi ? (job_lba4k ? XLEN_W'(4096) : XLEN_W'(512)) : job_nbytes;
      end
      blocks_left <= job_nblocks;
      lba4k <= job_lba4k;
      ext_pi <= job_ext_pi;
      sep_pi <= job_sep_pi;
      sgl <= job_sgl;
      msgl <= job_msgl;
      engine <= job_engine;
      pi_addr <= job_pi_addr;
      pi_page_left <= 13'd4096 - 13'(job_pi_addr[11:0]);
      if (job_cont) begin
        sep_left <= job_cont_sep;
      end else begin
        sep_left <= {job_nblocks[2:0] == 3'd0 ? 4'd8 : {1'b0, job_nblocks[2:0]}, 3'b000};
      end
    end else if (step && !x_mark) begin
      if (!sgl && (phase == PH_DATA || phase == PH_EXT_PI)) begin
        if (off_sum[12]) begin
          page_index <= page_index + 1'b1;
          page_off   <= '0;
          page_left  <= 13'd4096;
        end else begin
          page_off  <= off_sum[11:0];
          page_left <= page_left - 13'(length);
        end
      end

      case (phase)
        PH_DATA: begin
          data_boff  <= data_boff + length[11:0];
          piece_left <= piece_done ? PiBytes : piece_left - length;
        end
        PH_EXT_PI: begin
          pi_boff <= pi_boff + length[5:0];
          blocks_left <= piece_done ? blocks_left - 1'b1 : blocks_left;
          piece_left <= piece_done ? (lba4k ? XLEN_W'(4096) : XLEN_W'(512)) : piece_left - length;
        end
        PH_SEP_PI: begin
          pi_boff  <= pi_boff + length[5:0];
          sep_left <= sep_left - length[6:0];
          if (length == to_pi_page_end) begin
            pi_addr <= {pi_addr[HADDR_W-1:12] + 1'b1, 12'h000};
            pi_page_left <= 13'd4096;
          end else begin
            pi_addr[11:0] <= pi_addr[11:0] + length[11:0];
            pi_page_left  <= pi_page_left - 13'(length);
          end
        end
        default: ;
      endcase
    end
  end

  // DESCRIPTOR IN USE
  // A used-up descriptor is popped and the next head is copied a cycle later, which keeps the
  // copy off the step's length path.

  always_comb begin
    pop = '0;
    pop[x_meta] = step && x_done;
    wb = '0;
    wb[x_meta] = ((phase == PH_SWAP) || (phase == PH_FLUSH)) && x_valid;
  end

  assign wb_addr = {x_page, x_off};
  assign wb_len  = {x_high, x_low};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_valid <= 1'b0;
    end else if (job_ready) begin
      x_valid <= 1'b0;
      x_meta  <= job_cont && (phase_e'(job_cont_phase) == PH_SEP_PI);
    end else if (phase == PH_SWAP) begin
      x_valid <= 1'b0;
      x_meta  <= 1'b1;
    end else if (x_load) begin
      x_valid <= 1'b1;
    end else if (step && x_done) begin
      x_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    unv_xdesc_e kind;
    logic [HADDR_W-1:0] addr;
    logic [31:0] len;
    kind = head_kind[x_meta];
    addr = head_addr[x_meta];
    len  = head_len[x_meta];
    if (x_load) begin
      x_kind <= kind;
      x_page <= addr[HADDR_W-1:12];
      x_off <= addr[11:0];
      x_page_left <= 13'd4096 - 13'(addr[11:0]);
      x_low <= len[12:0];
      x_high <= len[31:13];
      x_high_less <= len[31:13] - 1'b1;
      x_big <= (len[31:13] != '0);
      x_big_less <= (len[31:13] > 19'd1);
    end else if (step && x_phase && !x_mark) begin
      if (off_sum[12]) begin
        x_page <= x_page + 1'b1;
        x_off <= '0;
        x_page_left <= 13'd4096;
      end else begin
        x_off <= off_sum[11:0];
        x_page_left <= x_page_left - 13'(length);
      end
      x_low <= low_diff[12:0];
      if (low_diff[13]) begin
        x_high <= x_high_less;
        x_high_less <= x_high_less - 1'b1;
        x_big <= x_big_less;
        x_big_less <= (x_high_less > 19'd1);
      end
    end
  end

  // ENGINE REPORT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done <= 1'b0;
      done_err <= 1'b0;
    end else begin
      done <= (phase == PH_FLUSH);
      if (job_ready) begin
        done_err <= 1'b0;
      end else if (step && x_mark) begin
        done_err <= 1'b1;
        done_status <= unv_status_t'({x_page[2:0], x_off});
      end
    end
  end

  // OUTPUT REGISTER
  logic seg_discard;
  assign seg_discard = x_phase && (x_kind == XD_BUCKET);

  logic seg_valid_next;

  assign seg_valid_next = !clear_next && (out_free ? step : seg_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
    end else begin
      seg_valid <= seg_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      seg_ctx <= ctx;
      seg_dir <= dir;
      seg_chunk <= chunk;
      seg_last <= request_done || park_now;
      seg_more <= park_now;
      seg_err <= (phase == PH_ERR) || x_mark;
      seg_status <= (phase == PH_ERR) ? status :
          (x_mark ? unv_status_t'({x_page[2:0], x_off}) : STATUS_OK);
      if (phase == PH_ERR || x_mark) begin
        seg_haddr <= '0;
        seg_len <= '0;
        seg_target <= SEG_DATA;
        seg_boff <= '0;
      end else if (phase == PH_SEP_PI && !msgl) begin
        seg_haddr <= pi_addr;
        seg_len <= length;
        seg_target <= SEG_PI;
        seg_boff <= {6'd0, pi_boff};
      end else begin
        seg_haddr <= {frame_now, off_now};
        seg_len <= length;
        seg_target <= seg_discard ? SEG_DISCARD : ((phase == PH_DATA) ? SEG_DATA : SEG_PI);
        seg_boff <= (phase == PH_DATA) ? data_boff : {6'd0, pi_boff};
      end
    end
  end

endmodule
