// First halves of fused pairs waiting for the next SQE of their SQ.
module unv_cmd_pair
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input logic          clk,
    input logic          rst_n,
    input logic          clear,
    input logic [NQ-1:0] sq_valid,
    input logic          shutdown,
    input logic          fetch_cfs, // an SQE read failed, its burst is never delivered

    // SQEs granted and not yet taken from the intake, which a shutdown still delivers
    input logic                  fetch_pending,
    input logic [1:0]            queued_valid,
    input logic [1:0][QID_W-1:0] queued_sqid,

    // Lookup by the SQ of the intake head
    input  logic     [      QID_W-1:0] lookup_sqid,
    output logic                       hit,
    output logic     [      CTX_W-1:0] hit_ctx,
    output unv_sqe_t                   hit_sqe,
    output logic     [ABORT_SLOTS-1:0] hit_cand,
    output logic     [      QID_W-1:0] hit_sqid,
    input  logic                       take,         // free the selected entry
    output logic                       full,

    // A first half that can no longer pair: its SQ was deleted, or fetch stopped for shutdown
    output logic drop,
    output logic drop_deleted,

    // New first half
    input logic                       park,
    input logic     [      QID_W-1:0] park_sqid,
    input logic     [      CTX_W-1:0] park_ctx,
    input unv_sqe_t                   park_sqe,
    input logic     [ABORT_SLOTS-1:0] park_cand,

    // Abort slots
    input  logic [ABORT_SLOTS-1:0]            mark,
    input  logic [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,
    input  logic [ABORT_SLOTS-1:0]            finish,
    output logic [ABORT_SLOTS-1:0]            cand_live,

    output logic busy
);

  localparam int unsigned IndexW = $clog2(PAIR_ENTRIES);
  localparam int unsigned SettleCycles = 64;  // least wait from the shutdown to a drop

  logic [PAIR_ENTRIES-1:0] valid;
  logic [PAIR_ENTRIES-1:0][QID_W-1:0] sqid;
  logic [PAIR_ENTRIES-1:0][CTX_W-1:0] ctx;
  unv_sqe_t [PAIR_ENTRIES-1:0] sqe;
  logic [PAIR_ENTRIES-1:0][ABORT_SLOTS-1:0] cand;
  logic [IndexW-1:0] hit_index;
  logic [IndexW-1:0] free_index;
  logic [IndexW-1:0] drop_index;
  logic [IndexW-1:0] sel_index;
  logic [(1<<QID_W)-1:0] valid_pad;
  logic [PAIR_ENTRIES-1:0] fresh;  // parked last cycle, its flags not yet computed
  logic [PAIR_ENTRIES-1:0] deleted;
  logic [PAIR_ENTRIES-1:0] queued;
  logic [PAIR_ENTRIES-1:0] drop_ready;

  assign valid_pad = (1 << QID_W)'(sq_valid);

  // DROP FLAGS
  // Registered, which keeps the queue lookup by each entry's SQ ID off the injection choice.
  // The SQ deletion is a firmware command, and a cycle late changes nothing.
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [SettleW-1:0] settle;
  logic shutdown_settled;
  logic fetch_failed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      settle <= '0;
      fetch_failed <= 1'b0;
    end else begin
      if (!shutdown) begin
        settle <= '0;
      end else if (!shutdown_settled) begin
        settle <= settle + SettleW'(1);
      end
      fetch_failed <= fetch_cfs;
    end
  end

  assign shutdown_settled = (settle == SettleW'(SettleCycles));

  // A first half still waits at shutdown while any SQE granted before it is undelivered, in
  // any SQ, because its second half may be in any burst still being read. After an SQE read
  // error the first half is dropped once the shutdown has settled, without waiting for the
  // other bursts. The controller needs a reset anyway.
  always_comb begin
    for (int e = 0; e < PAIR_ENTRIES; e++) begin
      queued[e] = (queued_valid[0] && queued_sqid[0] == sqid[e])
          || (queued_valid[1] && queued_sqid[1] == sqid[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      deleted <= '0;
      drop_ready <= '0;
    end else begin
      for (int e = 0; e < PAIR_ENTRIES; e++) begin
        deleted[e] <= !valid_pad[sqid[e]];
        drop_ready[e] <= !valid_pad[sqid[e]]
            || (shutdown_settled && !queued[e] && (fetch_failed || !fetch_pending));
      end
    end
  end

  // LOOKUP
  // An SQ has at most one waiting first half, so at most one entry hits.
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    free_index = '0;
    drop = 1'b0;
    drop_index = '0;
    for (int e = PAIR_ENTRIES - 1; e >= 0; e--) begin
      if (valid[e] && !fresh[e] && drop_ready[e]) begin
        drop = 1'b1;
        drop_index = IndexW'(e);
      end
      if (valid[e] && (sqid[e] == lookup_sqid)) begin
        hit = 1'b1;
        hit_index = IndexW'(e);
      end
      if (!valid[e]) begin
        free_index = IndexW'(e);
      end
    end
  end

  assign full = &valid;
  assign busy = |valid;
  // The intake head's own first half goes first; a dropped one is taken when there is none
  assign sel_index = hit ? hit_index : drop_index;
  assign drop_deleted = deleted[drop_index];
  assign hit_ctx = ctx[sel_index];
  assign hit_sqe = sqe[sel_index];
  assign hit_sqid = sqid[sel_index];
  assign hit_cand = cand[sel_index];

  // ENTRIES
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      fresh <= '0;
    end else begin
      fresh <= '0;
      if (park) begin
        fresh[free_index] <= 1'b1;
      end
      if (take) begin
        valid[sel_index] <= 1'b0;
      end
      if (park) begin
        valid[free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      sqid[free_index] <= park_sqid;
      ctx[free_index]  <= park_ctx;
      sqe[free_index]  <= park_sqe;
    end
  end

  // Candidate bits of the abort slots
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cand <= '0;
    end else begin
      for (int e = 0; e < PAIR_ENTRIES; e++) begin
        for (int k = 0; k < ABORT_SLOTS; k++) begin
          if (park && (free_index == IndexW'(e))) begin
            cand[e][k] <= park_cand[k] && !finish[k];
          end else if (finish[k]) begin
            cand[e][k] <= 1'b0;
          end else if (mark[k] && (sqid[e] == slot_sqid[k])) begin
            cand[e][k] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    cand_live = '0;
    for (int e = 0; e < PAIR_ENTRIES; e++) begin
      cand_live |= valid[e] ? cand[e] : '0;
    end
  end

endmodule
