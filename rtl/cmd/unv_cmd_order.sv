// Write unit egress order: each command's units in turn, the oldest landed unit first.
module unv_cmd_order
  import unv_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 2,
    localparam int unsigned NumChunks = 1 << CHUNK_W,
    localparam int unsigned SlotW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Unit taken by a generator slot
    input logic               push,
    input logic [CHUNK_W-1:0] push_chunk,
    input logic [  SlotW-1:0] push_slot,
    input logic               push_first,  // first unit of its command

    // Chunk table
    input logic [NumChunks-1:0] landed,

    // Units done: handed on by unv_pi, or dropped at the egress head
    input logic               sent_done,
    input logic [CHUNK_W-1:0] sent_chunk,
    input logic               drop_done,
    input logic [CHUNK_W-1:0] drop_chunk,

    // Oldest landed unit whose command has nothing older in flight
    output logic                 pick_valid,
    output logic [NumChunks-1:0] pick_hot,
    output logic [  CHUNK_W-1:0] pick_chunk,
    input  logic                 pick_take
);

  // CHAIN STATE
  logic [NumChunks-1:0] queued;  // taken, not yet picked
  logic [NumChunks-1:0] behind;  // the command's previous unit is not done
  logic [NumChunks-1:0] has_next;
  logic [CHUNK_W-1:0] next_chunk[NumChunks];
  logic [NumChunks-1:0] older[NumChunks];  // older[j][i]: unit j was taken before unit i
  logic [NUM_SLOTS-1:0] last_open;  // the slot's last unit is not done
  logic [CHUNK_W-1:0] last_chunk[NUM_SLOTS];

  logic link;
  logic [NumChunks-1:0] done_hot;
  logic [NumChunks-1:0] wake;
  logic [NumChunks-1:0] push_hot;
  logic [NumChunks-1:0] take_hot;

  function automatic logic [NumChunks-1:0] chunk_hot(input logic enable,
                                                     input logic [CHUNK_W-1:0] chunk);
    logic [NumChunks-1:0] bits;
    bits = '0;
    if (enable) begin
      bits[chunk] = 1'b1;
    end
    return bits;
  endfunction

  assign done_hot = chunk_hot(sent_done, sent_chunk) | chunk_hot(drop_done, drop_chunk);
  assign push_hot = chunk_hot(push, push_chunk);
  assign take_hot = pick_take ? pick_hot : '0;

  // A unit taken in the cycle its predecessor is done needs no link
  assign link = push && !push_first && last_open[push_slot] && !done_hot[last_chunk[push_slot]];

  always_comb begin
    wake = '0;
    for (int c = 0; c < NumChunks; c++) begin
      if (done_hot[c] && has_next[c]) begin
        wake[next_chunk[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queued <= '0;
      behind <= '0;
      has_next <= '0;
      last_open <= '0;
    end else begin
      queued   <= (queued & ~take_hot) | push_hot;
      behind   <= (behind & ~wake & ~push_hot) | (link ? push_hot : '0);
      has_next <= (has_next & ~done_hot) | (link ? chunk_hot(1'b1, last_chunk[push_slot]) : '0);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (push && push_slot == SlotW'(s)) begin
          last_open[s] <= 1'b1;
        end else if (done_hot[last_chunk[s]]) begin
          last_open[s] <= 1'b0;
        end
      end
    end
  end

  // Links and ages are only read for chunks set up by a push since the last clear
  always_ff @(posedge clk) begin
    if (link) begin
      next_chunk[last_chunk[push_slot]] <= push_chunk;
    end
    if (push) begin
      last_chunk[push_slot] <= push_chunk;
    end
    for (int c = 0; c < NumChunks; c++) begin
      if (push_hot[c]) begin
        older[c] <= '0;
      end else begin
        older[c] <= older[c] | push_hot;
      end
    end
  end

  // PICK
  // A unit waits while its command's previous unit is inside unv_pi, so one unit of a command
  // at a time goes there
  logic [NumChunks-1:0] ready;

  assign ready = queued & ~behind & landed;

  always_comb begin
    pick_hot = '0;
    for (int i = 0; i < NumChunks; i++) begin
      logic older_ready;
      older_ready = 1'b0;
      for (int j = 0; j < NumChunks; j++) begin
        if (ready[j] && older[j][i]) begin
          older_ready = 1'b1;
        end
      end
      pick_hot[i] = ready[i] && !older_ready;
    end
  end

  always_comb begin
    pick_chunk = '0;
    for (int c = 0; c < NumChunks; c++) begin
      if (pick_hot[c]) begin
        pick_chunk = pick_chunk | CHUNK_W'(c);
      end
    end
  end

  assign pick_valid = |ready;

endmodule
