// List and segment reads of the walkers, shared on one read port and sorted by generation.
module unv_xlat_list
  import unv_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 4,  // PRP walkers, one tag each
    parameter int unsigned NUM_ALL = 8,  // PRP and SGL walkers, each SGL walker with two tags
    parameter int unsigned NUM_REQ = 12,
    parameter int unsigned ENGINE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,
    input logic quiesce,

    // DISPATCH
    input logic                disp_valid,
    input logic [ENGINE_W-1:0] disp_target,
    input logic [ NUM_REQ-1:0] tag_restart,  // the tag's walker starts a new command

    // WALKER READS
    input  logic [NUM_REQ-1:0] list_req,
    output logic [NUM_REQ-1:0] list_grant,
    input  logic [HADDR_W-1:0] list_addr   [NUM_REQ],
    input  logic [ XLEN_W-1:0] list_len    [NUM_REQ],
    output logic [NUM_REQ-1:0] rsp_hit,                // a beat of the tag's current read
    output logic [NUM_ALL-1:0] engine_stale,           // a walker's tag waits on an old read
    output logic               list_wait,              // a granted read is not yet on AR

    unv_rd_if.client rd
);

  localparam int unsigned ReqW = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;

  // READ PORT
  logic rd_slot;
  logic rd_free;
  logic [ReqW-1:0] rd_pointer;

  // No list or segment read starts during a reset drain, which waits for the reads it has
  // taken but does not issue new ones.
  assign rd_slot = !rd.req_valid || rd.req_ready;
  assign rd_free = rd_slot && !quiesce;

  // LIST READ GENERATIONS
  // A walk restarted for a new command does not wait for the reads of the old one. Each tag
  // keeps the generation of the walk that owns it and of its read in flight, and beats of a
  // read from an older generation are dropped here. A tag takes its next read only after the
  // last beat of the one in flight, because a list ARID is never reused while outstanding.
  logic [NUM_REQ-1:0] tag_gen;
  logic [NUM_REQ-1:0] fly;
  logic [NUM_REQ-1:0] fly_gen;
  logic [NUM_REQ-1:0] rsp_fresh;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      rsp_fresh[r] = fly[r] && (fly_gen[r] == tag_gen[r]);
      rsp_hit[r]   = rd.rsp_valid && (rd.rsp_tag == LTAG_W'(r)) && rsp_fresh[r];
    end
    for (int e = 0; e < NUM_ALL; e++) begin
      if (e < NUM_ENGINES) begin
        engine_stale[e] = fly[e] && !rsp_fresh[e];
      end else begin
        engine_stale[e] = (fly[2*e-NUM_ENGINES] && !rsp_fresh[2*e-NUM_ENGINES]) ||
            (fly[2*e-NUM_ENGINES+1] && !rsp_fresh[2*e-NUM_ENGINES+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_gen <= '0;
      fly <= '0;
      fly_gen <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if (tag_restart[r]) begin
          tag_gen[r] <= !tag_gen[r];
        end
        if (rd.rsp_valid && rd.rsp_last && rd.rsp_tag == LTAG_W'(r)) begin
          fly[r] <= 1'b0;
        end
        if (list_grant[r]) begin
          fly[r] <= 1'b1;
          fly_gen[r] <= tag_gen[r];
        end
      end
    end
  end

  // An engine sees its start a cycle after the choice, so a read it has made ready in that
  // cycle belongs to its previous request. Such a read is not granted, and the start clears it.
  logic [NUM_REQ-1:0] list_open;

  always_comb begin
    list_open = list_req & ~fly;
    for (int e = 0; e < NUM_ALL; e++) begin
      if (disp_valid && disp_target == ENGINE_W'(e)) begin
        if (e < NUM_ENGINES) begin
          list_open[e] = 1'b0;
        end else begin
          list_open[2*e-NUM_ENGINES]   = 1'b0;
          list_open[2*e-NUM_ENGINES+1] = 1'b0;
        end
      end
    end
  end

  // Round robin: the lowest request at or above the pointer, else the lowest of all
  always_comb begin
    logic [NUM_REQ-1:0] upper;
    for (int k = 0; k < NUM_REQ; k++) begin
      upper[k] = list_open[k] && (ReqW'(k) >= rd_pointer);
    end
    list_grant = '0;
    for (int k = NUM_REQ - 1; k >= 0; k--) begin
      if ((|upper) ? upper[k] : list_open[k]) begin
        list_grant = '0;
        list_grant[k] = 1'b1;
      end
    end
    if (!rd_free || clear || clear_next) begin
      list_grant = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      rd.req_valid <= 1'b0;
      rd_pointer   <= '0;
    end else if (rd_slot) begin
      rd.req_valid <= |list_grant;
      for (int r = 0; r < NUM_REQ; r++) begin
        if (list_grant[r]) begin
          rd_pointer <= (r + 1 == NUM_REQ) ? '0 : ReqW'(r + 1);
        end
      end
    end
  end

  // READS NOT YET ON AR
  // unv_dma's ready stays low while it holds a read that it has taken and not yet placed on
  // AR, so every read granted before is on AR once the port is idle and ready. The flag is
  // made a cycle ahead from this cycle's grant.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_wait <= 1'b0;
    end else begin
      list_wait <= (|list_grant) || rd.req_valid || !rd.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REQ; r++) begin
      if (rd_free && list_grant[r]) begin
        rd.req_addr <= list_addr[r];
        rd.req_len  <= list_len[r];
        rd.req_tag  <= LTAG_W'(r);
      end
    end
  end

endmodule
