// Pieces and blocks of the FTL read stream held until the buffer has reported them in the RAM.
module unv_pi_land
  import unv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   clear_next,
    // buffer writes taken and reported, each port in its own order
    input  logic                   data_take,
    input  logic [ BUF_DONE_W-1:0] data_done,
    input  logic                   pi_take,
    input  logic [ BUF_DONE_W-1:0] pi_done,
    // a piece end or block end whose writes are taken, this cycle's included
    input  logic                   push,
    input  logic [    CHUNK_W-1:0] push_chunk,
    input  logic [BLK_IN_UNIT_W:0] push_count,
    input  logic                   push_piece,
    input  logic                   push_block,
    output logic                   full,
    // landing strobe, and block reports that may leave
    output logic                   land_valid,
    output logic [    CHUNK_W-1:0] land_chunk,
    output logic [BLK_IN_UNIT_W:0] land_count,
    input  logic                   report_taken,
    output logic                   blocks_landed_next
);

  // Each port reports its writes in the order it took them, so the number of writes taken
  // when a piece leaves stage 1 is the report count that lands it
  localparam int unsigned SeqW = 6;  // far above the writes the buffer holds for one port
  localparam int unsigned Depth = 8;
  localparam int unsigned BlocksW = $clog2(Depth + 8);

  typedef struct packed {
    logic [CHUNK_W-1:0]     chunk;
    logic [BLK_IN_UNIT_W:0] count;
    logic                   piece;
    logic                   block;
    logic [SeqW-1:0]        data_seq;
    logic [SeqW-1:0]        pi_seq;
  } track_t;

  function automatic logic seq_reached(logic [SeqW-1:0] reported, logic [SeqW-1:0] seq);
    logic [SeqW-1:0] ahead;
    ahead = reported - seq;
    return !ahead[SeqW-1];
  endfunction

  // WRITE COUNTS
  logic [SeqW-1:0] data_taken;
  logic [SeqW-1:0] data_taken_next;
  logic [SeqW-1:0] data_reported;
  logic [SeqW-1:0] data_reported_now;
  logic [SeqW-1:0] pi_taken;
  logic [SeqW-1:0] pi_taken_next;
  logic [SeqW-1:0] pi_reported;
  logic [SeqW-1:0] pi_reported_now;

  assign data_taken_next   = data_taken + SeqW'(data_take);
  assign pi_taken_next     = pi_taken + SeqW'(pi_take);
  assign data_reported_now = data_reported + SeqW'(data_done);
  assign pi_reported_now   = pi_reported + SeqW'(pi_done);

  // The buffer still finishes the writes it took before a clear and reports them during it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      data_taken    <= '0;
      data_reported <= '0;
      pi_taken      <= '0;
      pi_reported   <= '0;
    end else begin
      data_taken    <= data_taken_next;
      data_reported <= data_reported_now;
      pi_taken      <= pi_taken_next;
      pi_reported   <= pi_reported_now;
    end
  end

  // WAITING ENDS
  track_t track_new;
  track_t track_head;
  logic   track_pop;
  logic   track_empty;

  always_comb begin
    track_new.chunk    = push_chunk;
    track_new.count    = push_count;
    track_new.piece    = push_piece;
    track_new.block    = push_block;
    track_new.data_seq = data_taken_next;
    track_new.pi_seq   = pi_taken_next;
  end

  logic [$clog2(Depth + 1)-1:0] track_count_unused;
  track_t track_entries_unused[Depth];
  logic [Depth-1:0] track_entry_valid_unused;

  unv_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(Depth)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (push),
      .push_data  (track_new),
      .pop        (track_pop),
      .head       (track_head),
      .empty      (track_empty),
      .full       (full),
      .count      (track_count_unused),
      .entries    (track_entries_unused),
      .entry_valid(track_entry_valid_unused)
  );

  // The reports of this cycle count, so a write reported in cycle t lands its piece in t + 1
  assign track_pop = !track_empty && seq_reached(
      data_reported_now, track_head.data_seq
  ) && seq_reached(
      pi_reported_now, track_head.pi_seq
  );

  // LANDED
  // A block's report may leave once its block has landed. Reports and landings both come in
  // block order, so a count of landed blocks not yet reported is enough.
  logic [BlocksW-1:0] landed_blocks;
  logic [BlocksW-1:0] landed_blocks_next;

  assign landed_blocks_next = clear ? '0 : landed_blocks +
      BlocksW'(track_pop && track_head.block) - BlocksW'(report_taken);
  assign blocks_landed_next = (landed_blocks_next != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid    <= 1'b0;
      landed_blocks <= '0;
    end else begin
      land_valid    <= !clear_next && !clear && track_pop && track_head.piece;
      landed_blocks <= landed_blocks_next;
    end
  end

  always_ff @(posedge clk) begin
    if (track_pop && track_head.piece) begin
      land_chunk <= track_head.chunk;
      land_count <= track_head.count;
    end
  end


endmodule
