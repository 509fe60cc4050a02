// Read units: a segment request for each read packet, made when the packet takes its chunk.
module unv_cmd_runit
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Context allocation, one-hot
    input logic [NUM_CTX-1:0] alloc_bits,

    // Packets opened by the read stream
    input logic               open_valid,
    input logic [  CTX_W-1:0] open_ctx,
    input logic [CHUNK_W-1:0] open_chunk,

    // Context table read, answered the next cycle
    input  logic                      table_busy,
    output logic                      table_read,
    output logic          [CTX_W-1:0] table_ctx,
    input  unv_cmd_data_t             table_data,

    // Has the command failed
    output logic [CTX_W-1:0] look_ctx,
    input  logic             look_failed,

    // Unit decided: its request is made, or it is drained for a failed command
    output logic               unit_valid,
    output logic [CHUNK_W-1:0] unit_chunk,
    output logic               unit_request,

    // Segment request
    output logic      req_valid,
    output unv_xreq_t req,
    input  logic      req_taken,

    // Query: is a packet of this context still waiting here
    input  logic [CTX_W-1:0] query_ctx,
    output logic             query_busy
);

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam logic [XLEN_W-1:0] UnitBytes = XLEN_W'(CHUNK_BYTES);

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [CHUNK_W-1:0] chunk;
  } open_t;

  // OPEN QUEUE
  // Every entry holds a chunk, so the queue never overflows.
  open_t open_in;
  open_t open_head;
  logic open_empty;
  logic open_full_unused;
  logic [CHUNK_W:0] open_count_unused;
  open_t open_entries[NumChunks];
  logic [NumChunks-1:0] open_entry_valid;
  logic open_pop;
  logic pop;

  assign open_in = '{ctx: open_ctx, chunk: open_chunk};

  unv_fifo #(
      .WIDTH($bits(open_t)),
      .DEPTH(NumChunks)
  ) u_open (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (open_valid),
      .push_data  (open_in),
      .pop        (open_pop),
      .head       (open_head),
      .empty      (open_empty),
      .full       (open_full_unused),
      .count      (open_count_unused),
      .entries    (open_entries),
      .entry_valid(open_entry_valid)
  );

  // UNITS OPENED BY EACH READ
  // Valid once the command's first unit has written it.
  logic [NUM_CTX-1:0] seen_q;
  logic count_we;
  logic [NLB_W-1:0] count_wdata;
  logic [NLB_W-1:0] count_rdata;

  // STAGES
  // H holds the queue's head, so the table addresses come from flops. Q holds the packet while
  // the tables are read and S uses the data. A packet enters Q only when S is free next cycle,
  // so the RAM outputs are captured once.
  logic h_valid;
  open_t h_open;
  logic q_valid;
  open_t q_open;
  logic q_fwd;
  logic [NLB_W-1:0] q_fwd_units;
  logic s_valid;
  open_t s_open;
  logic s_fwd;
  logic [NLB_W-1:0] s_fwd_units;
  logic [NLB_W-1:0] s_units_ram;
  logic s_seen;
  unv_cmd_data_t s_data;
  logic s_move;
  logic s_drop;
  logic [NLB_W-1:0] s_units;
  logic [NLB_W-1:0] s_last_unit;
  logic s_final;
  unv_xreq_t s_req;
  logic pend_valid;
  unv_xreq_t pend;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(NLB_W)
  ) u_count (
      .clk  (clk),
      .re   (pop),
      .raddr(CtxAddrW'(h_open.ctx)),
      .rdata(count_rdata),
      .we   (count_we),
      .waddr(CtxAddrW'(s_open.ctx)),
      .wdata(count_wdata)
  );

  assign open_pop = !open_empty && (!h_valid || pop);
  assign pop = h_valid && !q_valid && (!s_valid || s_move) && !table_busy;
  assign table_read = pop;
  assign table_ctx = h_open.ctx;
  assign look_ctx = s_open.ctx;

  assign s_units = s_fwd ? s_fwd_units : (s_seen ? s_units_ram : '0);
  assign s_last_unit = s_data.layout.lba4k ? s_data.nlb : (s_data.nlb >> 3);
  assign s_final = (s_units == s_last_unit);
  assign s_drop = look_failed;
  assign s_move = s_valid && (s_drop || !pend_valid || req_taken);

  assign count_we = s_move;
  assign count_wdata = s_units + NLB_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h_valid <= 1'b0;
    end else if (open_pop) begin
      h_valid <= 1'b1;
    end else if (pop) begin
      h_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (open_pop) begin
      h_open <= open_head;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      q_valid <= 1'b0;
      s_valid <= 1'b0;
      pend_valid <= 1'b0;
    end else begin
      q_valid <= pop;
      if (q_valid) begin
        s_valid <= 1'b1;
      end else if (s_move) begin
        s_valid <= 1'b0;
      end
      // S offers its request at once and parks it only if the port is busy
      if (s_move && !s_drop && !(!pend_valid && req_taken)) begin
        pend_valid <= 1'b1;
      end else if (req_taken) begin
        pend_valid <= 1'b0;
      end
    end
  end

  // A count written by S is forwarded to the packet whose read happens in the same cycle
  always_ff @(posedge clk) begin
    if (pop) begin
      q_open <= h_open;
      q_fwd <= count_we && (h_open.ctx == s_open.ctx);
      q_fwd_units <= count_wdata;
    end
    if (q_valid) begin
      s_open <= q_open;
      s_fwd <= q_fwd;
      s_fwd_units <= q_fwd_units;
      s_units_ram <= count_rdata;
      s_seen <= seen_q[CtxAddrW'(q_open.ctx)];
      s_data <= table_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (alloc_bits[c]) begin
          seen_q[c] <= 1'b0;
        end else if (count_we && CtxAddrW'(s_open.ctx) == CtxAddrW'(c)) begin
          seen_q[c] <= 1'b1;
        end
      end
    end
  end

  // Unit k covers data bytes 4096k on; only the last unit can be short
  always_comb begin
    s_req.ctx = s_open.ctx;
    s_req.dir = DIR_C2H;
    s_req.first = (s_units == '0);
    s_req.chunk = s_open.chunk;
    s_req.byte_off = 32'(s_units) << 12;
    s_req.nbytes = UnitBytes;
    if (s_final && !s_data.layout.lba4k) begin
      s_req.nbytes = XLEN_W'({s_data.nlb[2:0], 9'd0}) + XLEN_W'(512);
    end
    s_req.total_bytes = s_data.total_bytes;
    s_req.prp1 = s_data.prp1;
    s_req.prp2 = s_data.prp2;
    s_req.layout = s_data.layout;
  end

  always_ff @(posedge clk) begin
    if (s_move && !s_drop) begin
      pend <= s_req;
    end
  end

  assign req_valid = pend_valid || (s_valid && !s_drop);
  assign req = pend_valid ? pend : s_req;

  assign unit_valid = s_move;
  assign unit_chunk = s_open.chunk;
  assign unit_request = !s_drop;

  // QUERY
  always_comb begin
    query_busy = (h_valid && h_open.ctx == query_ctx) || (q_valid && q_open.ctx == query_ctx) ||
        (s_valid && s_open.ctx == query_ctx);
    for (int i = 0; i < NumChunks; i++) begin
      if (open_entry_valid[i] && open_entries[i].ctx == query_ctx) begin
        query_busy = 1'b1;
      end
    end
  end

endmodule
