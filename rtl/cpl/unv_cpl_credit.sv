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

    // Fetch grants, CQ slots taken and CQE writes issued
    input logic             grant_valid,
    input logic [QID_W-1:0] grant_sqid,
    input logic [  CqW-1:0] grant_cq,
    input logic [QSZ_W-1:0] grant_count,
    input logic             take_valid,
    input logic [  CqW-1:0] take_cq,
    input logic             cqe_valid,
    input logic [QID_W-1:0] cqe_sqid,

    // CQ pointers
    input logic [NQ-1:0][QSZ_W-1:0] cq_head,
    input logic [NQ-1:0][QSZ_W-1:0] cq_size,
    input logic [NQ-1:0][QSZ_W-1:0] cq_tail,

    output logic [NQ-1:0][QSZ_W-1:0] credit,  // free slots not promised to a fetched command
    output logic [NQ-1:0]            sq_busy
);

  typedef logic [QSZ_W-1:0] ptr_t;

  // A slot taken lowers the pending count one cycle late, so it meets the free count
  // computed from the advanced tail in the same cycle and the credit never jumps up.
  ptr_t [ NQ-1:0] pending;
  ptr_t [ NQ-1:0] free_q;

  // The free count takes each CQ head a cycle late, with its size already added, so that either
  // case is a single subtract from the tail. A late head only holds back slots the host has just
  // freed, and a CQ's size changes only while no SQ uses it.
  ptr_t [ NQ-1:0] head_q;
  ptr_t [ NQ-1:0] head_size_q;
  ptr_t [ NQ-1:0] busy;
  logic           take_q;
  logic [CqW-1:0] take_cq_q;

  // The busy counts take grants and CQE writes one cycle late, from registered one-hot SQ
  // selects, because the fan-out to every SQ counter leaves no room for the add. Queue
  // deletion waits far longer than that for a grant to show.
  logic [ NQ-1:0] busy_grant_q;
  logic [ NQ-1:0] busy_done_q;
  ptr_t           busy_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_q <= 1'b0;
      take_cq_q <= '0;
      busy_grant_q <= '0;
      busy_done_q <= '0;
    end else begin
      take_q <= take_valid;
      take_cq_q <= take_cq;
      for (int s = 0; s < NQ; s++) begin
        busy_grant_q[s] <= grant_valid && (int'(grant_sqid) == s);
        busy_done_q[s]  <= cqe_valid && (int'(cqe_sqid) == s);
      end
    end
  end

  always_ff @(posedge clk) begin
    busy_count_q <= grant_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_q <= '0;
      head_size_q <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        head_q[c] <= cq_head[c];
        head_size_q[c] <= cq_head[c] + cq_size[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending <= '0;
      free_q  <= '0;
      credit  <= '0;
      busy    <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        ptr_t add;
        ptr_t sub;
        add = (grant_valid && (int'(grant_cq) == c)) ? grant_count : '0;
        sub = (take_q && (int'(take_cq_q) == c)) ? ptr_t'(1) : '0;
        pending[c] <= pending[c] + add - sub;

        if (head_q[c] > cq_tail[c]) begin
          free_q[c] <= head_q[c] + ~cq_tail[c];
        end else begin
          free_q[c] <= head_size_q[c] - cq_tail[c];
        end

        credit[c] <= (free_q[c] > pending[c]) ? free_q[c] - pending[c] : '0;
      end

      for (int s = 0; s < NQ; s++) begin
        ptr_t add;
        ptr_t sub;
        add = busy_grant_q[s] ? busy_count_q : '0;
        sub = busy_done_q[s] ? ptr_t'(1) : '0;
        busy[s] <= busy[s] + add - sub;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      sq_busy[s] = (busy[s] != '0);
    end
  end

endmodule
