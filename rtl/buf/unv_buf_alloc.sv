// Chunk allocator with a quota for each direction.
module unv_buf_alloc
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CHUNKS = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         clear_next,  // the clear of the next cycle
    input logic             [CHUNK_W:0] wr_quota,
    input logic             [CHUNK_W:0] rd_quota,
          unv_chunk_if.buf_             cmd_chunk,
          unv_chunk_if.buf_             pi_chunk
);

  localparam logic [NUM_CHUNKS-1:0] AllFree = ~(NUM_CHUNKS'(1) << FW_CHUNK);

  // Each direction has one chunk on offer at most. An offered chunk already counts against
  // its quota, so a quota lowered at run time is met once enough chunks are freed.
  logic                  wr_offer;
  logic                  rd_offer;
  logic [   CHUNK_W-1:0] wr_offer_chunk;
  logic [   CHUNK_W-1:0] rd_offer_chunk;
  logic [     CHUNK_W:0] wr_held;
  logic [     CHUNK_W:0] rd_held;
  logic                  rd_first;  // tie break when one chunk is left
  logic [NUM_CHUNKS-1:0] free_map;

  // FREE CHUNK SEARCH
  logic                  any_free;
  logic [   CHUNK_W-1:0] lowest_free;
  logic [   CHUNK_W-1:0] highest_free;

  always_comb begin
    any_free     = |free_map;
    lowest_free  = '0;
    highest_free = '0;
    for (int index = NUM_CHUNKS - 1; index >= 0; index--) begin
      if (free_map[index]) lowest_free = CHUNK_W'(index);
    end
    for (int index = 0; index < NUM_CHUNKS; index++) begin
      if (free_map[index]) highest_free = CHUNK_W'(index);
    end
  end

  // OFFER REFILL
  logic wr_want;
  logic rd_want;
  logic wr_fill;
  logic rd_fill;
  logic wr_taken;
  logic rd_taken;

  assign wr_taken = cmd_chunk.alloc_valid && wr_offer;
  assign rd_taken = pi_chunk.alloc_valid && rd_offer;
  assign wr_want  = !wr_offer && (wr_held < wr_quota) && any_free;
  assign rd_want  = !rd_offer && (rd_held < rd_quota) && any_free;

  always_comb begin
    wr_fill = wr_want;
    rd_fill = rd_want;
    if (wr_want && rd_want && (lowest_free == highest_free)) begin
      wr_fill = !rd_first;
      rd_fill = rd_first;
    end
  end

  // RELEASE
  logic                  wr_free;
  logic                  rd_free;
  logic [NUM_CHUNKS-1:0] freed;
  logic [NUM_CHUNKS-1:0] filled;

  assign wr_free = cmd_chunk.free_valid && (cmd_chunk.free_dir == DIR_H2C);
  assign rd_free = cmd_chunk.free_valid && (cmd_chunk.free_dir == DIR_C2H);

  always_comb begin
    freed  = '0;
    filled = '0;
    if (cmd_chunk.free_valid && (int'(cmd_chunk.free_chunk) < NUM_CHUNKS)) begin
      freed[cmd_chunk.free_chunk] = 1'b1;
    end
    if (wr_fill) filled[lowest_free] = 1'b1;
    if (rd_fill) filled[highest_free] = 1'b1;
  end

  // OFFER FLAGS
  // The readies are copies of the offer flags, low from the announcement for the whole clear
  logic wr_offer_next;
  logic rd_offer_next;

  always_comb begin
    wr_offer_next = wr_offer;
    rd_offer_next = rd_offer;
    if (wr_fill) wr_offer_next = 1'b1;
    else if (wr_taken) wr_offer_next = 1'b0;
    if (rd_fill) rd_offer_next = 1'b1;
    else if (rd_taken) rd_offer_next = 1'b0;
    if (clear) begin
      wr_offer_next = 1'b0;
      rd_offer_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_offer              <= 1'b0;
      rd_offer              <= 1'b0;
      cmd_chunk.alloc_ready <= 1'b0;
      pi_chunk.alloc_ready  <= 1'b0;
    end else begin
      wr_offer              <= wr_offer_next;
      rd_offer              <= rd_offer_next;
      cmd_chunk.alloc_ready <= wr_offer_next && !clear_next;
      pi_chunk.alloc_ready  <= rd_offer_next && !clear_next;
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_map <= AllFree;
      wr_held  <= '0;
      rd_held  <= '0;
      rd_first <= 1'b0;
    end else begin
      free_map <= (free_map & ~filled) | freed;
      wr_held  <= wr_held + (CHUNK_W + 1)'(wr_fill) - (CHUNK_W + 1)'(wr_free);
      rd_held  <= rd_held + (CHUNK_W + 1)'(rd_fill) - (CHUNK_W + 1)'(rd_free);
      if (wr_want && rd_want && (lowest_free == highest_free)) rd_first <= !rd_first;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fill) wr_offer_chunk <= lowest_free;
    if (rd_fill) rd_offer_chunk <= highest_free;
  end

  // OUTPUTS
  assign cmd_chunk.alloc_chunk = wr_offer_chunk;
  assign pi_chunk.alloc_chunk  = rd_offer_chunk;

endmodule
