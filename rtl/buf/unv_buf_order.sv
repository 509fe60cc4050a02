// Acceptance order between queued buffer requests that touch the same word.
module unv_buf_order #(
    parameter  int unsigned NUM_SLOTS   = 32,
    parameter  int unsigned NUM_SOURCES = 7,
    parameter  int unsigned KEY_W       = 13,
    localparam int unsigned SlotW       = $clog2(NUM_SLOTS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // queued requests
    input  logic [  NUM_SLOTS-1:0] slot_valid,
    input  logic [  NUM_SLOTS-1:0] slot_write,
    input  logic [      KEY_W-1:0] slot_key  [  NUM_SLOTS],
    // requests taken this cycle, sources in write order
    input  logic [NUM_SOURCES-1:0] push,
    input  logic [NUM_SOURCES-1:0] push_write,
    input  logic [      KEY_W-1:0] push_key  [NUM_SOURCES],
    input  logic [      SlotW-1:0] push_slot [NUM_SOURCES],
    // the older requests to its word that each slot waits for
    output logic [  NUM_SLOTS-1:0] older     [  NUM_SLOTS],
    output logic [  NUM_SLOTS-1:0] blocked
);

  // Each slot keeps one bit for every other slot that holds an older request it conflicts
  // with (same word, at least one of the two a write). The bits are set when the request is
  // taken, so the arbiter sees a flop OR. A bit is cleared in the cycle after its slot pops,
  // when the slot reads empty, which keeps the pop out of these flops' inputs at the cost of
  // one cycle for a request that waited.
  logic [NUM_SLOTS-1:0] older_new[NUM_SOURCES];

  // Of two requests taken in one cycle, a read goes first, then writes in source order
  function automatic logic first_of_pair(logic write_a, int unsigned source_a, logic write_b,
                                         int unsigned source_b);
    if (!write_a) return 1'b1;
    if (!write_b) return 1'b0;
    return source_a < source_b;
  endfunction

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        older_new[source][slot] = slot_valid[slot] && (slot_key[slot] == push_key[source]) &&
            (slot_write[slot] || push_write[source]);
      end
      for (int other = 0; other < NUM_SOURCES; other++) begin
        if ((other != source) && push[other] && (push_key[other] == push_key[source]) &&
            (push_write[other] || push_write[source]) &&
            first_of_pair(
                push_write[other], other, push_write[source], source
            )) begin
          older_new[source][push_slot[other]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) older[slot] <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        older[slot] <= older[slot] & slot_valid;
        for (int source = 0; source < NUM_SOURCES; source++) begin
          if (push[source] && (push_slot[source] == SlotW'(slot))) older[slot] <= older_new[source];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) blocked[slot] = |older[slot];
  end

endmodule
