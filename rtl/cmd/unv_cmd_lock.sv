// LBA lock table of fused pairs and the write epochs they wait on.
module unv_cmd_lock
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Range of the command entering the issue stage
    input  logic              query_load,
    input  logic [NSID_W-1:0] query_nsid,
    input  logic [ LBA_W-1:0] query_slba,
    input  logic [ LBA_W-1:0] query_elba,
    output logic              overlap,     // the issue-stage command overlaps a held entry
    output logic              entry_free,

    // Pair at the issue stage
    input  logic              take,
    input  logic [NSID_W-1:0] take_nsid,
    input  logic [ LBA_W-1:0] take_slba,
    input  logic [ LBA_W-1:0] take_elba,
    input  logic              cancel,      // drop the entry taken last
    input  logic              bind_valid,  // the pair's Write reached its hold
    input  logic [ CTX_W-1:0] bind_ctx,
    output logic              drained,     // writes issued before the last take have completed

    // Commands issued to the FTL and FTL completions
    input logic             issue_valid,
    input logic [CTX_W-1:0] issue_ctx,
    input logic             issue_counted,  // Write or Write Zeroes
    input logic             done_valid,
    input logic [CTX_W-1:0] done_ctx,

    // Completion requests released by the gate
    input logic             release_valid,
    input logic [CTX_W-1:0] release_ctx
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CountW = $clog2(NUM_CTX + 1);
  localparam int unsigned IndexW = $clog2(LOCK_ENTRIES);

  typedef struct packed {
    logic              bound;  // write_ctx is known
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
  logic [IndexW-1:0] last_index;
  logic [IndexW-1:0] free_index;
  logic [LOCK_ENTRIES-1:0] hits;
  logic [LOCK_ENTRIES-1:0] releases;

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
      releases[e] = release_valid && entries[e].bound && (entries[e].write_ctx == release_ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      seen <= '0;
      last_index <= '0;
    end else begin
      valid <= valid & ~releases;
      if (query_load) begin
        seen <= valid;
      end
      if (cancel) begin
        valid[last_index] <= 1'b0;
      end
      if (take) begin
        valid[free_index] <= 1'b1;
        seen[free_index] <= 1'b0;
        last_index <= free_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entries[free_index].bound <= 1'b0;
      entries[free_index].nsid <= take_nsid;
      entries[free_index].slba <= take_slba;
      entries[free_index].elba <= take_elba;
    end
    if (bind_valid) begin
      entries[last_index].bound <= 1'b1;
      entries[last_index].write_ctx <= bind_ctx;
    end
  end

  // WRITE EPOCHS
  // Each counted write records its epoch by context, read back when the FTL completes it. The
  // issue is counted a cycle late to keep the FTL ready signal off the counters, so a counted
  // issue still in that register holds drained low.
  logic epoch;
  logic issue_q;
  logic [CTX_W-1:0] issued_ctx;
  logic issue_counted_q;
  logic issue_epoch_q;
  logic [1:0][CountW-1:0] in_flight;
  logic done_q;
  logic [1:0] done_rdata;
  logic [1:0] dec;
  logic [1:0] inc;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(2)
  ) u_epoch_ram (
      .clk  (clk),
      .re   (done_valid),
      .raddr(CtxAddrW'(done_ctx)),
      .rdata(done_rdata),
      .we   (issue_q),
      .waddr(CtxAddrW'(issued_ctx)),
      .wdata({issue_counted_q, issue_epoch_q})
  );

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      inc[e] = issue_q && issue_counted_q && (issue_epoch_q == 1'(e));
      dec[e] = done_q && done_rdata[1] && (done_rdata[0] == 1'(e));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      epoch <= 1'b0;
      in_flight <= '0;
      done_q <= 1'b0;
      issue_q <= 1'b0;
    end else begin
      done_q <= done_valid;
      issue_q <= issue_valid;
      if (take) begin
        epoch <= !epoch;
      end
      for (int e = 0; e < 2; e++) begin
        in_flight[e] <= in_flight[e] + CountW'(inc[e]) - CountW'(dec[e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issued_ctx <= issue_ctx;
      issue_counted_q <= issue_counted;
      issue_epoch_q <= epoch;
    end
  end

  assign drained = (in_flight[!epoch] == '0) && !(issue_q && issue_counted_q);

endmodule
