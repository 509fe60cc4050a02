// Write units: a chunk and a segment request for each 4 KiB of a write after its FTL issue.
module unv_cmd_wunit
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned WQ_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Write commands after FTL issue
    input  logic                                   wq_push,
    input  unv_cmd_wcmd_t                          wq_cmd,
    output logic          [$clog2(WQ_DEPTH+1)-1:0] wq_free,

    // Has the command failed
    output logic [CTX_W-1:0] look_ctx,
    input  logic             look_failed,

    // Write chunks
    output logic                        chunk_alloc_valid,
    input  logic                        chunk_alloc_ready,
    input  logic          [CHUNK_W-1:0] chunk_alloc_chunk,
    output logic                        grant,
    output logic                        grant_drop,         // the command has failed, free it
    output logic          [CHUNK_W-1:0] grant_chunk,
    output unv_cmd_unit_t               grant_unit,
    output logic                        order_push,

    // Segment request
    output logic          req_valid,
    output unv_cmd_xreq_t req,
    input  logic          req_taken,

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

  // UNIT GENERATOR
  logic gen_active;
  unv_cmd_wcmd_t gen_cmd;
  logic [NLB_W-1:0] gen_unit;
  logic [31:0] gen_left;  // bytes not yet given a unit
  logic [31:0] gen_reftag;
  logic gen_failed;
  logic gen_last;
  logic gen_take;  // granted chunk becomes a unit

  assign look_ctx    = gen_cmd.ctx;
  assign gen_failed  = look_failed;
  assign gen_last    = (gen_left <= 32'(CHUNK_BYTES));
  assign grant       = chunk_alloc_valid && chunk_alloc_ready;
  assign grant_chunk = chunk_alloc_chunk;
  assign gen_take    = grant && !gen_failed;
  assign grant_drop  = grant && gen_failed;
  assign order_push  = gen_take;
  assign gen_load    = !gen_active && !wq_empty && !clear;
  assign term_valid  = gen_active && gen_failed && !chunk_alloc_valid;
  assign term_ctx    = gen_cmd.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      gen_active <= 1'b0;
      chunk_alloc_valid <= 1'b0;
    end else begin
      if (gen_load) begin
        gen_active <= 1'b1;
      end else if ((gen_take && gen_last) || (term_valid && term_ready)) begin
        gen_active <= 1'b0;
      end

      // Once raised, the request stays up until a chunk is granted
      if (chunk_alloc_valid) begin
        chunk_alloc_valid <= !chunk_alloc_ready;
      end else begin
        chunk_alloc_valid <= gen_active && !gen_failed && !req_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      gen_cmd <= wq_head;
      gen_unit <= '0;
      gen_left <= wq_head.data.total_bytes;
      gen_reftag <= wq_head.picfg.reftag;
    end else if (gen_take) begin
      gen_unit <= gen_unit + NLB_W'(1);
      gen_left <= gen_left - 32'(CHUNK_BYTES);
      // Type 3 inserts the same tag on every block
      if (gen_cmd.picfg.pit != 2'd3) begin
        gen_reftag <= gen_reftag + (gen_cmd.data.layout.lba4k ? 32'd1 : 32'd8);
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
    query_busy = gen_active && gen_cmd.ctx == query_ctx;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq_entry_valid[i] && wq_entries[i].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
  end

endmodule
