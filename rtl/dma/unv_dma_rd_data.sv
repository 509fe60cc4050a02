// Read data of the host reads, each beat handed to the pieces of its read.
module unv_dma_rd_data
  import unv_pkg::*;
#(
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned TAG_W = 7,
    parameter int unsigned SLOT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // PIECE ISSUED
    input logic [  TAG_W-1:0] tag_next,
    input logic               issue,
    input logic               can_join,    // the piece joins the open read
    input logic [  TAG_W-1:0] acc_last,    // last piece of the open read
    input logic [        7:0] first_beat,  // the piece's beats in its read
    input logic [        7:0] last_beat,
    input logic               cur_pi,
    input logic [CHUNK_W-1:0] cur_chunk,
    input logic [       11:0] cur_boff,
    input logic [        4:0] cur_hlane,
    input logic [ XLEN_W-1:0] piece_len,
    input logic [ SLOT_W-1:0] ring_tail,

    // READ QUEUED
    input logic             ar_push,
    input logic [TAG_W-1:0] acc_first, // first piece of the read

    // DATA BEATS
    input  logic               beat_valid,
    output logic               beat_ready,
    input  logic [  TAG_W-1:0] beat_tag,
    input  logic [HDATA_W-1:0] beat_data,
    input  logic               beat_err,

    // BUFFER WRITES
    output logic                   land_valid,
    input  logic                   land_ready,
    input  logic [ BUF_DONE_W-1:0] land_done,
    output logic                   land_pi,
    output logic [BUF_WADDR_W-1:0] land_addr,
    output logic [    HDATA_W-1:0] land_data,
    output logic [    HSTRB_W-1:0] land_be,

    // PIECE LANDED
    output logic              done_valid,
    output logic [ TAG_W-1:0] done_tag,
    output logic [SLOT_W-1:0] done_slot,
    output logic              done_err,

    output logic busy
);

  localparam int unsigned LandDepth = 8;

  // PIECES OF A READ: links and beat spans by tag
  logic [TAG_W-1:0] link_next[NUM_RTAGS];
  logic [NUM_RTAGS-1:0] link_valid;
  logic [7:0] span_start[NUM_RTAGS];
  logic [7:0] span_end[NUM_RTAGS];
  logic [TAG_W-1:0] read_piece[NUM_RTAGS];  // by read ID: the piece now landing
  logic [NUM_RTAGS-1:0] read_link;  // and that piece's link
  logic [TAG_W-1:0] read_next[NUM_RTAGS];
  logic [7:0] read_beat[NUM_RTAGS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      link_valid <= '0;
    end else if (issue) begin
      link_valid[tag_next] <= 1'b0;
      if (can_join) begin
        link_valid[acc_last] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      span_start[tag_next] <= first_beat;
      span_end[tag_next]   <= last_beat;
      if (can_join) begin
        link_next[acc_last] <= tag_next;
      end
    end
  end

  // LANDING
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [HDATA_W-1:0] data;
    logic               err;
  } beat_t;

  logic unused_land_full;
  logic land_fifo_empty;
  logic land_fifo_valid;
  logic land_fifo_pop;
  beat_t land_in;
  beat_t land_head;
  logic [TAG_W-1:0] land_head_tag;
  logic [HDATA_W-1:0] land_head_data;
  logic land_head_err;
  logic land_busy;

  // LANDING HEAD
  // The oldest beat waits here with its piece, its beat number and its piece's link already
  // looked up, so the landing FIFO's read pointer reaches the piece and beat tables through
  // one lookup a cycle. The beat loaded behind a beat of the same read takes the values the
  // tables are written with in that cycle. The link of the piece after the head's is looked up
  // from the head register ahead of the choice, and each read keeps its landing piece's link
  // beside the piece, so that no link lookup waits on the piece chosen.
  logic land_take;
  logic head_valid;
  logic [TAG_W-1:0] head_tag;
  logic [HDATA_W-1:0] head_data;
  logic head_err;
  logic [TAG_W-1:0] head_piece;
  logic [7:0] head_beat;
  logic head_link;  // the piece continues in another tag
  logic [TAG_W-1:0] head_next;
  logic head_consume;
  logic head_load;
  logic head_forward;
  logic [TAG_W-1:0] load_piece;
  logic [7:0] load_beat;
  logic [TAG_W-1:0] after_piece;
  logic after_link;
  logic [TAG_W-1:0] after_next;
  logic [7:0] after_beat;
  logic next_link;  // link of the piece after the head's
  logic [TAG_W-1:0] next_next;
  logic step_piece;  // the head's piece ends on this beat and the next piece takes over

  // Each piece of a read sees exactly the beats it overlaps; a beat shared by pieces is
  // handed to them one after the other
  logic piece_ends;
  logic next_same_beat;

  assign piece_ends = (span_end[head_piece] == head_beat);
  assign next_same_beat = piece_ends && head_link && (span_start[head_next] == head_beat);
  assign head_consume = head_valid && land_take;
  assign next_link = link_valid[head_next];
  assign next_next = link_next[head_next];
  assign step_piece = piece_ends && head_link;
  assign after_piece = step_piece ? head_next : head_piece;
  assign after_link = step_piece ? next_link : head_link;
  assign after_next = step_piece ? next_next : head_next;
  assign after_beat = (piece_ends && !head_link) ? 8'd0 : head_beat + 8'd1;

  assign head_load = land_fifo_valid && (!head_valid || (head_consume && !next_same_beat));
  assign head_forward = head_valid && (head_tag == land_head_tag);
  assign load_piece = head_forward ? after_piece : read_piece[land_head_tag];
  assign load_beat = head_forward ? after_beat : read_beat[land_head_tag];
  assign land_fifo_pop = head_load;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
    end else if (head_consume && !next_same_beat) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_tag   <= land_head_tag;
      head_data  <= land_head_data;
      head_err   <= land_head_err;
      head_piece <= load_piece;
      head_beat  <= load_beat;
      head_link  <= head_forward ? after_link : read_link[land_head_tag];
      head_next  <= head_forward ? after_next : read_next[land_head_tag];
    end else if (head_consume && next_same_beat) begin
      head_piece <= head_next;
      head_link  <= next_link;
      head_next  <= next_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int t = 0; t < NUM_RTAGS; t++) begin
        read_beat[t] <= '0;
      end
    end else begin
      if (ar_push) begin
        read_beat[acc_last] <= '0;
      end
      if (head_consume && !next_same_beat) begin
        read_beat[head_tag] <= after_beat;
      end
    end
  end

  // A read's links are complete once it is queued, since nothing joins it after that
  always_ff @(posedge clk) begin
    if (ar_push) begin
      read_piece[acc_last] <= acc_first;
      read_link[acc_last]  <= link_valid[acc_first];
      read_next[acc_last]  <= link_next[acc_first];
    end
    if (head_consume && step_piece) begin
      read_piece[head_tag] <= head_next;
      read_link[head_tag]  <= next_link;
      read_next[head_tag]  <= next_next;
    end
  end

  // The landing descriptor is written a cycle after the issue, which keeps the piece's length off
  // the descriptor RAM's input. Its first beat cannot land before the read has left the AR FIFO.
  logic desc_we;
  logic [TAG_W-1:0] desc_tag;
  logic desc_pi;
  logic [CHUNK_W-1:0] desc_chunk;
  logic [11:0] desc_boff;
  logic [4:0] desc_hlane;
  logic [XLEN_W-1:0] desc_len;
  logic [SLOT_W-1:0] desc_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc_we <= 1'b0;
    end else begin
      desc_we <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      desc_tag   <= tag_next;
      desc_pi    <= cur_pi;
      desc_chunk <= cur_chunk;
      desc_boff  <= cur_boff;
      desc_hlane <= cur_hlane;
      desc_len   <= piece_len;
      desc_slot  <= ring_tail;
    end
  end

  unv_dma_land #(
      .NUM_RTAGS(NUM_RTAGS),
      .SLOT_W   (SLOT_W)
  ) u_land (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .clear_next(clear_next),
      .desc_we   (desc_we),
      .desc_tag  (desc_tag),
      .desc_pi   (desc_pi),
      .desc_chunk(desc_chunk),
      .desc_boff (desc_boff),
      .desc_hlane(desc_hlane),
      .desc_len  (desc_len),
      .desc_slot (desc_slot),
      .in_valid  (head_valid),
      .in_ready  (land_take),
      .in_tag    (head_piece),
      .in_data   (head_data),
      .in_err    (head_err),
      .land_valid(land_valid),
      .land_ready(land_ready),
      .land_done (land_done),
      .land_pi   (land_pi),
      .land_addr (land_addr),
      .land_data (land_data),
      .land_be   (land_be),
      .done_valid(done_valid),
      .done_tag  (done_tag),
      .done_slot (done_slot),
      .done_err  (done_err),
      .busy      (land_busy)
  );

  // LANDING FIFO
  // The R ready is a flop of its own, low in the clear's cycles
  localparam int unsigned LandCountW = $clog2(LandDepth + 1);

  logic [LandCountW-1:0] land_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      beat_ready <= 1'b0;
    end else begin
      beat_ready <= (land_count + LandCountW'(beat_valid) - LandCountW'(land_fifo_pop)) !=
          LandCountW'(LandDepth);
    end
  end

  assign land_in = '{tag: beat_tag, data: beat_data, err: beat_err};
  assign land_fifo_valid = !land_fifo_empty;
  assign land_head_tag = land_head.tag;
  assign land_head_data = land_head.data;
  assign land_head_err = land_head.err;

  unv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(LandDepth)
  ) u_land_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(beat_valid),
      .push_data(land_in),
      .pop(land_fifo_pop),
      .head(land_head),
      .empty(land_fifo_empty),
      .full(unused_land_full),
      .count(land_count),
      .entries(),
      .entry_valid()
  );

  assign busy = !land_fifo_empty || head_valid || land_busy;

endmodule
