// CQ credits for the fetch unit and the busy flag of each SQ.
module unv_cpl_credit
  import unv_pkg::*;
#(
    parameter  int unsigned NQ  = 129,
    localparam int unsigned CqW = (NQ > 1) ? $clog2(NQ) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Fetch grants and CQE writes issued
    input logic             grant_valid,
    input logic [QID_W-1:0] grant_sqid,
    input logic [  CqW-1:0] grant_cq,
    input logic [QSZ_W-1:0] grant_count,
    input logic             cqe_valid,
    input logic [QID_W-1:0] cqe_sqid,

    // CQ pointers
    input logic [NQ-1:0]            created,  // CQ valid from this cycle, head and size given
    input logic [NQ-1:0][QSZ_W-1:0] cq_head,
    input logic [NQ-1:0][QSZ_W-1:0] cq_size,

    output logic [NQ-1:0][QSZ_W-1:0] credit,  // free slots not promised to a fetched command
    output logic [NQ-1:0]            sq_busy
);

  localparam int unsigned Group = 16;
  localparam int unsigned Groups = (NQ + Group - 1) / Group;

  typedef logic [QSZ_W-1:0] ptr_t;
  typedef logic [QSZ_W:0] count_t;  // signed, for a grant beyond the free slots

  // The credit of a CQ is its free slots less the slots promised to fetched commands. A slot
  // taken lowers both, so only a grant and a head doorbell change it, and each updates the one
  // CQ it names through a shared read, add and write. The balance is held with a sign, and
  // the credit reads zero while it is negative, as a grant past the free slots would leave it.
  count_t [NQ-1:0] balance;
  ptr_t   [NQ-1:0] busy;

  function automatic ptr_t pick_word(input ptr_t [NQ-1:0] words, input logic [NQ-1:0] hot);
    ptr_t word;
    word = '0;
    for (int c = 0; c < NQ; c++) begin
      word = word | (words[c] & {QSZ_W{hot[c]}});
    end
    return word;
  endfunction

  function automatic count_t pick_count(input count_t [NQ-1:0] words, input logic [NQ-1:0] hot);
    count_t word;
    word = '0;
    for (int c = 0; c < NQ; c++) begin
      word = word | (words[c] & {(QSZ_W + 1) {hot[c]}});
    end
    return word;
  endfunction

  // GRANTS AND CQE WRITES
  // Both are registered with one-hot selects before they update a queue, which keeps the
  // fan-out to the per-queue flops off the input paths.
  logic             grant_q;
  logic   [ NQ-1:0] grant_cq_hot_q;
  logic   [CqW-1:0] grant_cq_q;
  logic   [ NQ-1:0] grant_sq_hot_q;
  ptr_t             grant_count_q;
  count_t           grant_negated_q;
  logic             cqe_q;
  logic   [ NQ-1:0] cqe_sq_hot_q;
  logic             same_sq_q;  // the grant and the CQE name one SQ

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      grant_q        <= 1'b0;
      grant_cq_hot_q <= '0;
      grant_sq_hot_q <= '0;
      cqe_q          <= 1'b0;
      cqe_sq_hot_q   <= '0;
      same_sq_q      <= 1'b0;
    end else begin
      grant_q   <= grant_valid;
      cqe_q     <= cqe_valid;
      same_sq_q <= grant_valid && cqe_valid && (grant_sqid == cqe_sqid);
      for (int q = 0; q < NQ; q++) begin
        grant_cq_hot_q[q] <= grant_valid && (int'(grant_cq) == q);
        grant_sq_hot_q[q] <= grant_valid && (int'(grant_sqid) == q);
        cqe_sq_hot_q[q]   <= cqe_valid && (int'(cqe_sqid) == q);
      end
    end
  end

  // The count is negated here, so that each update below is a single add
  always_ff @(posedge clk) begin
    grant_cq_q      <= grant_cq;
    grant_count_q   <= grant_count;
    grant_negated_q <= -count_t'(grant_count);
  end

  // HEAD DOORBELLS
  // A head that differs from the one last counted marks its CQ, and the lowest marked CQ is
  // registered. In the next cycle its old and new heads and its size are read and its head
  // taken as counted, in the one after the slots freed are worked out, and in the last they
  // are added. The four steps move together and wait together while a grant to the same CQ
  // holds the last one. A created CQ starts from its given head.
  ptr_t [    NQ-1:0] seen_head;
  logic [    NQ-1:0] moved;
  logic [Groups-1:0] group_any;
  logic [Groups-1:0] lower_any;
  logic [    NQ-1:0] first_hot;
  logic [   CqW-1:0] first_cq;
  logic              read_q;
  logic [    NQ-1:0] read_hot_q;
  logic [   CqW-1:0] read_cq_q;
  logic              pick_q;
  logic [   CqW-1:0] pick_cq_q;
  ptr_t              pick_head_q;
  ptr_t              pick_seen_q;
  ptr_t              pick_size_q;
  logic [    NQ-1:0] pick_hot_q;
  logic              step_q;
  logic [    NQ-1:0] step_hot_q;
  logic [   CqW-1:0] step_cq_q;
  ptr_t              step_value_q;
  logic              step_hold;  // a grant to the same CQ takes the update this cycle

  // The CQ being read has its head counted at the end of this cycle
  always_comb begin
    for (int c = 0; c < NQ; c++) begin
      moved[c] = (cq_head[c] != seen_head[c]) && !created[c] && !read_hot_q[c];
    end
  end

  // Lowest marked CQ, by groups. Every "any lower" term is its own OR tree, not a chain, as
  // the pick shares its cycle with the compare of the late head input.
  localparam int unsigned SlotW = $clog2(Group);

  logic [Groups-1:0][Group-1:0] group_moved;
  logic [Groups-1:0][Group-1:0] group_first;
  logic [Groups-1:0][SlotW-1:0] group_slot;
  logic [Groups-1:0]            group_hot;

  always_comb begin
    group_moved = '0;
    for (int c = 0; c < NQ; c++) begin
      group_moved[c/Group][c%Group] = moved[c];
    end
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |group_moved[g];
    end
    for (int g = 0; g < Groups; g++) begin
      lower_any[g] = (g == 0) ? 1'b0 : |(group_any & ((Groups)'(1) << g) - (Groups)'(1));
      group_hot[g] = group_any[g] && !lower_any[g];
      for (int k = 0; k < Group; k++) begin
        group_first[g][k] = group_moved[g][k] && !(|(group_moved[g] & ((Group)'(1) << k) - (Group)'(1)));
      end
      group_slot[g] = '0;
      for (int k = 0; k < Group; k++) begin
        group_slot[g] = group_slot[g] | (SlotW'(k) & {SlotW{group_first[g][k]}});
      end
    end
    first_hot = '0;
    for (int c = 0; c < NQ; c++) begin
      first_hot[c] = group_first[c/Group][c%Group] && group_hot[c/Group];
    end
    first_cq = '0;
    for (int g = 0; g < Groups; g++) begin
      first_cq = first_cq | (CqW'(g * Group + int'(group_slot[g])) & {CqW{group_hot[g]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_head  <= '0;
      read_q     <= 1'b0;
      read_hot_q <= '0;
      pick_q     <= 1'b0;
      pick_hot_q <= '0;
      step_q     <= 1'b0;
      step_hot_q <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        if (created[c] || (read_hot_q[c] && !step_hold)) begin
          seen_head[c] <= cq_head[c];
        end
      end
      if (!step_hold) begin
        read_q     <= |moved;
        read_hot_q <= first_hot;
        pick_q     <= read_q;
        pick_hot_q <= read_hot_q;
        step_q     <= pick_q;
        step_hot_q <= pick_hot_q;
      end
    end
  end

  // Slots freed, modulo the CQ size. The wrapped case adds the size plus one less the old
  // head through two carry-save rows, so that both cases take one adder.
  localparam ptr_t Two = ptr_t'(2);

  ptr_t step_direct;
  ptr_t step_wrapped;
  logic step_wraps;
  ptr_t save_sum;
  ptr_t save_carry;
  ptr_t save_sum2;
  ptr_t save_carry2;

  assign {step_wraps, step_direct} = {1'b0, pick_head_q} - {1'b0, pick_seen_q};
  assign save_sum = pick_head_q ^ ~pick_seen_q ^ pick_size_q;
  assign save_carry = {
    (pick_head_q[QSZ_W-2:0] & ~pick_seen_q[QSZ_W-2:0]) |
                       (pick_head_q[QSZ_W-2:0] & pick_size_q[QSZ_W-2:0]) |
                       (~pick_seen_q[QSZ_W-2:0] & pick_size_q[QSZ_W-2:0]),
    1'b0
  };
  assign save_sum2 = save_sum ^ save_carry ^ Two;
  assign save_carry2 = {
    (save_sum[QSZ_W-2:0] & save_carry[QSZ_W-2:0]) |
                        (save_sum[QSZ_W-2:0] & Two[QSZ_W-2:0]) |
                        (save_carry[QSZ_W-2:0] & Two[QSZ_W-2:0]),
    1'b0
  };
  assign step_wrapped = save_sum2 + save_carry2;

  always_ff @(posedge clk) begin
    if (!step_hold) begin
      read_cq_q    <= first_cq;
      pick_cq_q    <= read_cq_q;
      pick_head_q  <= pick_word(cq_head, read_hot_q);
      pick_seen_q  <= pick_word(seen_head, read_hot_q);
      pick_size_q  <= pick_word(cq_size, read_hot_q);
      step_cq_q    <= pick_cq_q;
      step_value_q <= step_wraps ? step_wrapped : step_direct;
    end
  end

  // CREDIT UPDATE
  // Each add is split in two halves, the upper one worked out for both carries, to keep the
  // add between the read of the credit and its write short.
  function automatic count_t add_split(input count_t a, input count_t b);
    localparam int unsigned Low = (QSZ_W + 1) / 2;
    logic [Low:0] low;
    logic [QSZ_W-Low:0] high;
    logic [QSZ_W-Low:0] high_carry;
    low = {1'b0, a[Low-1:0]} + {1'b0, b[Low-1:0]};
    high = a[QSZ_W:Low] + b[QSZ_W:Low];
    high_carry = a[QSZ_W:Low] + b[QSZ_W:Low] + 1'b1;
    return {low[Low] ? high_carry : high, low[Low-1:0]};
  endfunction

  count_t grant_balance;
  count_t step_balance;

  assign step_hold = step_q && grant_q && (step_cq_q == grant_cq_q);
  assign grant_balance = add_split(pick_count(balance, grant_cq_hot_q), grant_negated_q);
  assign step_balance = add_split(pick_count(balance, step_hot_q), count_t'(step_value_q));

  // The credit port has flops of its own, written with the clamped balance
  function automatic ptr_t clamp(input count_t value);
    return value[QSZ_W] ? '0 : value[QSZ_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      balance <= '0;
      credit  <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        if (created[c]) begin
          balance[c] <= count_t'(cq_size[c]);
          credit[c]  <= cq_size[c];
        end else if (grant_q && grant_cq_hot_q[c]) begin
          balance[c] <= grant_balance;
          credit[c]  <= clamp(grant_balance);
        end else if (step_q && step_hot_q[c]) begin
          balance[c] <= step_balance;
          credit[c]  <= clamp(step_balance);
        end
      end
    end
  end

  // BUSY COUNTS
  ptr_t grant_busy;
  ptr_t cqe_busy;

  assign grant_busy = pick_word(busy, grant_sq_hot_q) + grant_count_q - ptr_t'(same_sq_q);
  assign cqe_busy   = pick_word(busy, cqe_sq_hot_q) - ptr_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy    <= '0;
      sq_busy <= '0;
    end else begin
      for (int s = 0; s < NQ; s++) begin
        if (grant_q && grant_sq_hot_q[s]) begin
          busy[s]    <= grant_busy;
          sq_busy[s] <= (grant_busy != '0);
        end else if (cqe_q && cqe_sq_hot_q[s]) begin
          busy[s]    <= cqe_busy;
          sq_busy[s] <= (cqe_busy != '0);
        end
      end
    end
  end

endmodule
