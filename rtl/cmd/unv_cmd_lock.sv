// LBA lock table of fused pairs and the write epochs they wait on.
module unv_cmd_lock
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned BUCKETS = LOCK_BUCKETS,
    parameter int unsigned BUCKET_SHIFT = LOCK_REGION_SHIFT  // a region is 2**BUCKET_SHIFT blocks
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Range of the command entering the issue stage
    input  logic                    query_load,
    input  logic [      NSID_W-1:0] query_nsid,
    input  logic [       LBA_W-1:0] query_slba,
    input  logic [       LBA_W-1:0] query_elba,
    input  logic [       NLB_W-1:0] query_nlb,
    output logic [LOCK_ENTRIES-1:0] hits,        // held entries the issue-stage command overlaps
    output logic                    overlap,
    output logic [     BUCKETS-1:0] query_mask,  // buckets of the issue-stage command
    output logic                    entry_free,

    // A pair takes an entry, from the issue stage or the wait list
    input  logic                    take,
    input  logic [      NSID_W-1:0] take_nsid,
    input  logic [       LBA_W-1:0] take_slba,
    input  logic [       LBA_W-1:0] take_elba,
    input  logic [     BUCKETS-1:0] take_mask,
    input  logic [       CTX_W-1:0] take_write_ctx,  // the pair's Write releases the entry
    output logic [LOCK_ENTRIES-1:0] take_onehot,     // the entry a take gets this cycle
    output logic [     BUCKETS-1:0] ready,           // the epoch a flip would reuse is empty
    output logic                    drained,         // ready in every bucket of the query
    output logic [LOCK_ENTRIES-1:0] releases,

    // Commands issued to the FTL and FTL completions
    input logic               issue_valid,
    input logic [  CTX_W-1:0] issue_ctx,
    input logic               issue_counted,  // Write or Write Zeroes
    input logic [BUCKETS-1:0] issue_mask,
    input logic               done_valid,
    input logic [  CTX_W-1:0] done_ctx,

    // Completion requests released by the gate
    input logic             release_valid,
    input logic [CTX_W-1:0] release_ctx
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CountW = $clog2(NUM_CTX + 1);
  localparam int unsigned IndexW = $clog2(LOCK_ENTRIES);

  typedef struct packed {
    logic [NSID_W-1:0] nsid;
    logic [LBA_W-1:0]  slba;
    logic [LBA_W-1:0]  elba;
    logic [CTX_W-1:0]  write_ctx;
  } entry_t;

  // Partial compares of one entry against the query, first stage
  typedef struct packed {
    logic nsid_eq;
    logic query_hi_lt;  // query end high word below entry start high word
    logic query_hi_eq;
    logic query_lo_lt;
    logic entry_hi_lt;  // entry end high word below query start high word
    logic entry_hi_eq;
    logic entry_lo_lt;
  } partial_t;

  entry_t [LOCK_ENTRIES-1:0] entries;
  logic [LOCK_ENTRIES-1:0] valid;
  logic [LOCK_ENTRIES-1:0] seen;  // held when the query was loaded
  partial_t [LOCK_ENTRIES-1:0] partial;
  logic [IndexW-1:0] free_index;

  // FREE ENTRY
  always_comb begin
    free_index = '0;
    for (int e = LOCK_ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        free_index = IndexW'(e);
      end
    end
  end

  assign entry_free = !(&valid);

  always_comb begin
    take_onehot = '0;
    take_onehot[free_index] = take;
  end

  // OVERLAP, TWO STAGES
  always_ff @(posedge clk) begin
    if (query_load) begin
      for (int e = 0; e < LOCK_ENTRIES; e++) begin
        partial[e].nsid_eq <= (query_nsid == entries[e].nsid);
        partial[e].query_hi_lt <= (query_elba[63:32] < entries[e].slba[63:32]);
        partial[e].query_hi_eq <= (query_elba[63:32] == entries[e].slba[63:32]);
        partial[e].query_lo_lt <= (query_elba[31:0] < entries[e].slba[31:0]);
        partial[e].entry_hi_lt <= (entries[e].elba[63:32] < query_slba[63:32]);
        partial[e].entry_hi_eq <= (entries[e].elba[63:32] == query_slba[63:32]);
        partial[e].entry_lo_lt <= (entries[e].elba[31:0] < query_slba[31:0]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < LOCK_ENTRIES; e++) begin
      hits[e] = valid[e] && seen[e] && partial[e].nsid_eq
          && !(partial[e].query_hi_lt || (partial[e].query_hi_eq && partial[e].query_lo_lt))
          && !(partial[e].entry_hi_lt || (partial[e].entry_hi_eq && partial[e].entry_lo_lt));
    end
  end

  assign overlap = |hits;

  // ENTRIES
  always_comb begin
    for (int e = 0; e < LOCK_ENTRIES; e++) begin
      releases[e] = release_valid && valid[e] && (entries[e].write_ctx == release_ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      seen  <= '0;
    end else begin
      valid <= valid & ~releases;
      if (query_load) begin
        seen <= valid;
      end
      if (take) begin
        valid[free_index] <= 1'b1;
        seen[free_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entries[free_index].nsid <= take_nsid;
      entries[free_index].slba <= take_slba;
      entries[free_index].elba <= take_elba;
      entries[free_index].write_ctx <= take_write_ctx;
    end
  end

  // BUCKETS
  // A range counts in every bucket its regions fall in, taken modulo BUCKETS, so ranges that
  // overlap always share a bucket. The mask of the issue-stage command is built at its load
  // from the start offset in its region and the block count.
  localparam int unsigned BucketW = $clog2(BUCKETS);
  localparam int unsigned ReachW = NLB_W + 1;

  logic [ReachW-1:0] query_reach;
  logic [ReachW-1:0] query_extra;  // regions past the first
  logic [BucketW-1:0] query_first;
  logic [BUCKETS-1:0][BucketW-1:0] query_offset;
  logic [BUCKETS-1:0] query_mask_next;

  assign query_reach = ReachW'(query_slba[BUCKET_SHIFT-1:0]) + ReachW'(query_nlb);
  assign query_extra = query_reach >> BUCKET_SHIFT;
  assign query_first = query_slba[BUCKET_SHIFT+:BucketW];

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      query_offset[b] = BucketW'(b) - query_first;
      query_mask_next[b] = (query_extra >= ReachW'(BUCKETS - 1))
          || (ReachW'(query_offset[b]) <= query_extra);
    end
  end

  always_ff @(posedge clk) begin
    if (query_load) begin
      query_mask <= query_mask_next;
    end
  end

  // WRITE EPOCHS
  // Each bucket has two epochs with an in-flight counter each. A counted write records its
  // buckets and their epochs by context, read back when the FTL completes it. A take flips
  // the epochs of the pair's buckets, and the pair then waits, in the wait list, for the old
  // epochs to drain. The issue is counted a cycle late to keep the FTL ready signal off the
  // counters, so a counted issue still in that register holds ready low in its buckets.
  //
  // A bucket may flip only when its other epoch has drained, or writes from before the
  // previous flip would land in the new epoch and escape the wait. Every take waits for
  // ready in its buckets, so a pair draining in a bucket that another pair flips since has
  // already seen its own old epoch empty at that flip.
  logic [BUCKETS-1:0] epoch;
  logic issue_q;
  logic [CTX_W-1:0] issued_ctx;
  logic [BUCKETS-1:0] issue_mask_q;  // zero for a command that is not counted
  logic [BUCKETS-1:0] issue_epoch_q;
  logic [BUCKETS-1:0][1:0][CountW-1:0] in_flight;
  logic done_q;
  logic [BUCKETS-1:0] done_mask;
  logic [BUCKETS-1:0] done_epoch;
  logic [BUCKETS-1:0][1:0] dec;
  logic [BUCKETS-1:0][1:0] inc;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(2 * BUCKETS)
  ) u_epoch_ram (
      .clk  (clk),
      .re   (done_valid),
      .raddr(CtxAddrW'(done_ctx)),
      .rdata({done_mask, done_epoch}),
      .we   (issue_q),
      .waddr(CtxAddrW'(issued_ctx)),
      .wdata({issue_mask_q, issue_epoch_q})
  );

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      for (int e = 0; e < 2; e++) begin
        inc[b][e] = issue_q && issue_mask_q[b] && (issue_epoch_q[b] == 1'(e));
        dec[b][e] = done_q && done_mask[b] && (done_epoch[b] == 1'(e));
      end
      ready[b] = (in_flight[b][!epoch[b]] == '0) && !(issue_q && issue_mask_q[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      epoch <= '0;
      in_flight <= '0;
      done_q <= 1'b0;
      issue_q <= 1'b0;
    end else begin
      done_q  <= done_valid;
      issue_q <= issue_valid;
      if (take) begin
        epoch <= epoch ^ take_mask;
      end
      for (int b = 0; b < BUCKETS; b++) begin
        for (int e = 0; e < 2; e++) begin
          in_flight[b][e] <= in_flight[b][e] + CountW'(inc[b][e]) - CountW'(dec[b][e]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issued_ctx <= issue_ctx;
      issue_mask_q <= issue_counted ? issue_mask : '0;
      issue_epoch_q <= epoch;
    end
  end

  assign drained = &(ready | ~query_mask);

endmodule
