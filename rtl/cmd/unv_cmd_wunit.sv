// Write units: a chunk and a segment request for each 4 KiB of a write after its FTL issue.
module unv_cmd_wunit
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned WQ_DEPTH = 2,
    parameter int unsigned NUM_SLOTS = 2,
    localparam int unsigned SlotW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // Write commands after FTL issue
    input  logic                                   wq_push,
    input  unv_cmd_wcmd_t                          wq_cmd,
    output logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,

    // Write chunks firmware gives the write direction
    input logic [CHUNK_W:0] wr_quota,

    // Has a slot's command failed
    output logic [NUM_SLOTS-1:0][CTX_W-1:0] look_ctx,
    input  logic [NUM_SLOTS-1:0]            look_failed,

    // Write chunks
    output logic                        chunk_alloc_valid,
    input  logic                        chunk_alloc_ready,
    input  logic          [CHUNK_W-1:0] chunk_alloc_chunk,
    output logic                        grant,
    output logic                        grant_drop,         // the command has failed, free it
    output logic          [CHUNK_W-1:0] grant_chunk,
    output unv_cmd_unit_t               grant_unit,
    output logic                        order_push,
    output logic          [  SlotW-1:0] order_slot,
    output logic                        order_first,

    // A unit of this context left the egress head
    input logic             leave_valid,
    input logic [CTX_W-1:0] leave_ctx,

    // Segment request
    output logic      req_valid,
    output unv_xreq_t req,
    input  logic      req_taken,

    // Generator gave up a failed command
    output logic             term_valid,
    input  logic             term_ready,
    output logic [CTX_W-1:0] term_ctx,

    // Query: is a write of this context still waiting here
    input  logic [CTX_W-1:0] query_ctx,
    output logic             query_busy
);

  localparam int unsigned WqCountW = $clog2(WQ_DEPTH + 1);
  localparam logic [XLEN_W-1:0] UnitBytes = XLEN_W'(CHUNK_BYTES);

  // WRITE COMMAND QUEUE
  unv_cmd_wcmd_t wq_head;
  logic wq_empty;
  logic wq_full_unused;
  logic [WqCountW-1:0] wq_count;
  unv_cmd_wcmd_t wq_entries[WQ_DEPTH];
  logic [WQ_DEPTH-1:0] wq_entry_valid;
  logic gen_load;

  unv_fifo #(
      .WIDTH($bits(unv_cmd_wcmd_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (wq_push),
      .push_data  (wq_cmd),
      .pop        (gen_load),
      .head       (wq_head),
      .empty      (wq_empty),
      .full       (wq_full_unused),
      .count      (wq_count),
      .entries    (wq_entries),
      .entry_valid(wq_entry_valid)
  );

  assign wq_free = WqCountW'(WQ_DEPTH) - wq_count;

  // GENERATOR SLOTS
  // Each slot walks one command's units. A slot takes a chunk only while its command has
  // fewer than half the write quota (at least one) in units that have not left the egress
  // head, so a command whose host data is late leaves the rest of the quota to the others.
  logic [NUM_SLOTS-1:0] slot_active;
  unv_cmd_wcmd_t slot_cmd[NUM_SLOTS];
  logic [NLB_W-1:0] slot_unit[NUM_SLOTS];
  logic [31:0] slot_left[NUM_SLOTS];  // bytes not yet given a unit
  logic [31:0] slot_reftag[NUM_SLOTS];
  logic [CHUNK_W:0] slot_held[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_older[NUM_SLOTS];  // slot_older[j][i]: j was loaded before i
  logic [CHUNK_W:0] cap;
  logic [CHUNK_W:0] half_quota;

  assign half_quota = wr_quota >> 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap <= (CHUNK_W + 1)'(1);
    end else begin
      cap <= (half_quota == '0) ? (CHUNK_W + 1)'(1) : half_quota;
    end
  end

  // Lowest free slot takes the next command
  logic [SlotW-1:0] load_slot;
  logic any_free;

  always_comb begin
    load_slot = '0;
    any_free  = 1'b0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_active[s]) begin
        load_slot = SlotW'(s);
        any_free  = 1'b1;
      end
    end
  end

  assign gen_load = any_free && !wq_empty;

  // Oldest slot that may take a chunk
  logic [NUM_SLOTS-1:0] want;
  logic [SlotW-1:0] want_slot;
  logic [SlotW-1:0] sel;  // slot of the raised chunk request

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      want[s] = slot_active[s] && !look_failed[s] && (slot_held[s] < cap);
    end
    want_slot = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      logic older_wants;
      older_wants = 1'b0;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (want[j] && slot_older[j][i]) begin
          older_wants = 1'b1;
        end
      end
      if (want[i] && !older_wants) begin
        want_slot = SlotW'(i);
      end
    end
  end

  // A failed slot gives up its command once no chunk request is raised for it. It is freed
  // as the command moves to the term register, so the gate's look at the term event no
  // longer counts the slot as busy. The gate takes term events after FTL completions, so
  // the term event may be the last event of the command.
  logic [NUM_SLOTS-1:0] give_up;
  logic [SlotW-1:0] term_slot;
  logic retire;

  always_comb begin
    term_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      give_up[s] = slot_active[s] && look_failed[s] && !(chunk_alloc_valid && sel == SlotW'(s));
      if (give_up[s]) begin
        term_slot = SlotW'(s);
      end
    end
  end

  assign retire = (|give_up) && (!term_valid || term_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      term_valid <= 1'b0;
    end else if (retire) begin
      term_valid <= 1'b1;
    end else if (term_ready) begin
      term_valid <= 1'b0;
    end
  end

  // Taken from look_ctx, so no read address of the slot table depends on its own read data
  always_ff @(posedge clk) begin
    if (retire) begin
      term_ctx <= look_ctx[term_slot];
    end
  end

  // UNIT OF THE SELECTED SLOT
  unv_cmd_wcmd_t gen_cmd;
  logic [NLB_W-1:0] gen_unit;
  logic [31:0] gen_left;
  logic [31:0] gen_reftag;
  logic gen_failed;
  logic gen_last;
  logic gen_take;  // granted chunk becomes a unit

  assign gen_cmd     = slot_cmd[sel];
  assign gen_unit    = slot_unit[sel];
  assign gen_left    = slot_left[sel];
  assign gen_reftag  = slot_reftag[sel];
  assign gen_failed  = look_failed[sel];
  assign gen_last    = (gen_left <= 32'(CHUNK_BYTES));
  assign grant       = chunk_alloc_valid && chunk_alloc_ready;
  assign grant_chunk = chunk_alloc_chunk;
  assign gen_take    = grant && !gen_failed;
  assign grant_drop  = grant && gen_failed;
  assign order_push  = gen_take;
  assign order_slot  = sel;
  assign order_first = (gen_unit == '0);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      look_ctx[s] = slot_cmd[s].ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_active <= '0;
      sel <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_held[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (gen_load && load_slot == SlotW'(s)) begin
          slot_active[s] <= 1'b1;
        end else if ((gen_take && gen_last && sel == SlotW'(s))
            || (retire && term_slot == SlotW'(s))) begin
          slot_active[s] <= 1'b0;
        end

        if (gen_load && load_slot == SlotW'(s)) begin
          slot_held[s] <= '0;
        end else begin
          slot_held[s] <= slot_held[s] + (CHUNK_W + 1)'(gen_take && sel == SlotW'(s))
              - (CHUNK_W + 1)'(leave_valid && slot_active[s] && leave_ctx == slot_cmd[s].ctx);
        end
      end

      if (!chunk_alloc_valid) begin
        sel <= want_slot;
      end
    end
  end

  // Once raised, the request stays up until a chunk is granted
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      chunk_alloc_valid <= 1'b0;
    end else if (chunk_alloc_valid) begin
      chunk_alloc_valid <= !chunk_alloc_ready;
    end else begin
      chunk_alloc_valid <= (|want) && !req_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (gen_load && load_slot == SlotW'(s)) begin
        slot_cmd[s] <= wq_head;
        slot_unit[s] <= '0;
        slot_left[s] <= wq_head.data.total_bytes;
        slot_reftag[s] <= wq_head.picfg.reftag;
        slot_older[s] <= '0;
      end else begin
        if (gen_load) begin
          slot_older[s][load_slot] <= 1'b1;
        end
        if (gen_take && sel == SlotW'(s)) begin
          slot_unit[s] <= slot_unit[s] + NLB_W'(1);
          slot_left[s] <= slot_left[s] - 32'(CHUNK_BYTES);
          // Type 3 inserts the same tag on every block
          if (slot_cmd[s].picfg.pit != 2'd3) begin
            slot_reftag[s] <= slot_reftag[s] + (slot_cmd[s].data.layout.lba4k ? 32'd1 : 32'd8);
          end
        end
      end
    end
  end

  // Fields of the unit for the chunk table
  always_comb begin
    grant_unit.ctx = gen_cmd.ctx;
    grant_unit.nblk = gen_cmd.data.layout.lba4k ? (BLK_IN_UNIT_W + 1)'(1)
        : (gen_last ? gen_left[12:9] : (BLK_IN_UNIT_W + 1)'(8));
    grant_unit.lba4k = gen_cmd.data.layout.lba4k;
    grant_unit.pi_en = gen_cmd.pi_en;
    grant_unit.picfg = gen_cmd.picfg;
    grant_unit.picfg.reftag = gen_reftag;
    grant_unit.first_blk = gen_cmd.data.layout.lba4k ? gen_unit : (gen_unit << 3);
  end

  // SEGMENT REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      req_valid <= 1'b0;
    end else if (gen_take) begin
      req_valid <= 1'b1;
    end else if (req_taken) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take) begin
      req.ctx <= gen_cmd.ctx;
      req.dir <= DIR_H2C;
      req.first <= (gen_unit == '0);
      req.chunk <= chunk_alloc_chunk;
      req.byte_off <= 32'(gen_unit) << 12;
      req.nbytes <= gen_last ? gen_left[XLEN_W-1:0] : UnitBytes;
      req.total_bytes <= gen_cmd.data.total_bytes;
      req.prp1 <= gen_cmd.data.prp1;
      req.prp2 <= gen_cmd.data.prp2;
      req.layout <= gen_cmd.data.layout;
    end
  end

  // QUERY
  always_comb begin
    query_busy = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_active[s] && slot_cmd[s].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq_entry_valid[i] && wq_entries[i].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
  end

endmodule
