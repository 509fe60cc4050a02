// Segment generator: cuts one request into host segments, one a cycle.
module unv_xlat_gen
  import unv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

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
    PH_SEP_PI
  } phase_e;

  phase_e phase;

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
  logic [HADDR_W-1:0] pi_addr;
  logic [FrameW-1:0] pi_next_frame;
  logic [6:0] sep_left;

  logic out_free;
  logic step;
  logic [FrameW-1:0] frame_now;

  // A request spans at most three host pages
  assign frame_now = (page_index == 2'd0) ? frames[0] :
      (page_index == 2'd1) ? frames[1] : frames[2];

  assign out_free = !seg_valid || seg_ready;
  assign step = out_free && (phase != PH_IDLE);
  assign job_ready = (phase == PH_IDLE) && job_valid;

  // NEXT SEGMENT
  logic [XLEN_W-1:0] to_page_end;
  logic [XLEN_W-1:0] to_pi_page_end;
  logic [XLEN_W-1:0] length;
  logic piece_done;
  logic [12:0] page_off_sum;

  assign to_page_end = XLEN_W'(13'd4096 - 13'(page_off));
  assign to_pi_page_end = XLEN_W'(13'd4096 - 13'(pi_addr[11:0]));

  always_comb begin
    if (phase == PH_SEP_PI) begin
      length = XLEN_W'(sep_left);
      if (to_pi_page_end < length) begin
        length = to_pi_page_end;
      end
    end else begin
      length = piece_left;
      if (to_page_end < length) begin
        length = to_page_end;
      end
    end
  end

  assign piece_done = (phase == PH_SEP_PI) ? (XLEN_W'(sep_left) == length) : (piece_left == length);
  assign page_off_sum = 13'(page_off) + 13'(length);

  // LAST SEGMENT OF THE REQUEST
  logic request_done;
  always_comb begin
    case (phase)
      PH_ERR: request_done = 1'b1;
      PH_DATA: request_done = piece_done && !ext_pi && !sep_pi;
      PH_EXT_PI: request_done = piece_done && (blocks_left == 4'd1);
      PH_SEP_PI: request_done = piece_done;
      default: request_done = 1'b0;
    endcase
  end

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase <= PH_IDLE;
    end else if (job_ready) begin
      phase <= job_err ? PH_ERR : PH_DATA;
    end else if (step) begin
      if (request_done) begin
        phase <= PH_IDLE;
      end else if (piece_done) begin
        case (phase)
          PH_DATA:   phase <= ext_pi ? PH_EXT_PI : PH_SEP_PI;
          PH_EXT_PI: phase <= PH_DATA;
          default:   phase <= PH_IDLE;
        endcase
      end
    end
  end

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
      data_boff <= job_data_boff;
      pi_boff <= job_pi_boff;
      piece_left <= job_ext_pi ? (job_lba4k ? XLEN_W'(4096) : XLEN_W'(512)) : job_nbytes;
      blocks_left <= job_nblocks;
      lba4k <= job_lba4k;
      ext_pi <= job_ext_pi;
      sep_pi <= job_sep_pi;
      pi_addr <= job_pi_addr;
      pi_next_frame <= job_pi_addr[HADDR_W-1:12] + 1'b1;
      sep_left <= {job_nblocks[2:0] == 3'd0 ? 4'd8 : {1'b0, job_nblocks[2:0]}, 3'b000};
    end else if (step) begin
      if (phase == PH_DATA || phase == PH_EXT_PI) begin
        if (page_off_sum[12]) begin
          page_index <= page_index + 1'b1;
          page_off   <= '0;
        end else begin
          page_off <= page_off_sum[11:0];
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
            pi_addr <= {pi_next_frame, 12'h000};
          end else begin
            pi_addr[11:0] <= pi_addr[11:0] + length[11:0];
          end
        end
        default: ;
      endcase
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seg_valid <= 1'b0;
    end else if (out_free) begin
      seg_valid <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      seg_ctx <= ctx;
      seg_dir <= dir;
      seg_chunk <= chunk;
      seg_last <= request_done;
      seg_err <= (phase == PH_ERR);
      seg_status <= (phase == PH_ERR) ? status : STATUS_OK;
      case (phase)
        PH_ERR: begin
          seg_haddr <= '0;
          seg_len <= '0;
          seg_target <= SEG_DATA;
          seg_boff <= '0;
        end
        PH_SEP_PI: begin
          seg_haddr <= pi_addr;
          seg_len <= length;
          seg_target <= SEG_PI;
          seg_boff <= {6'd0, pi_boff};
        end
        PH_EXT_PI: begin
          seg_haddr <= {frame_now, page_off};
          seg_len <= length;
          seg_target <= SEG_PI;
          seg_boff <= {6'd0, pi_boff};
        end
        default: begin
          seg_haddr <= {frame_now, page_off};
          seg_len <= length;
          seg_target <= SEG_DATA;
          seg_boff <= data_boff;
        end
      endcase
    end
  end

endmodule
