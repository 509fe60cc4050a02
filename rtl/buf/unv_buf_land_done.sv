// Write reports of the landing port, handed back in the order the words were taken.
module unv_buf_land_done
  import unv_pkg::*;
#(
    parameter int unsigned NUM_TARGETS = 5,
    parameter int unsigned DEPTH = 32  // landing words taken and not yet reported
) (
    input logic clk,
    input logic rst_n,

    // WORDS TAKEN
    input logic       push,
    input logic [2:0] push_target,

    // WORDS POPPED FOR THEIR TARGETS, AND THEIR MERGED WRITES
    input logic [NUM_TARGETS-1:0] pop,
    input logic [NUM_TARGETS-1:0] partial,
    input logic [NUM_TARGETS-1:0] merge_done, // a partial word reaches the RAM

    output logic                  room_next,  // a word can be taken in the next cycle
    output logic [BUF_DONE_W-1:0] done
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // Landing words leave their target queues out of order, so each target counts its own
  // writes and a queue of targets in landing order hands those counts back one word a cycle
  logic [CountW-1:0] land_target_done         [NUM_TARGETS];
  logic [CountW-1:0] land_credit              [NUM_TARGETS];
  logic [CountW-1:0] land_credit_now          [NUM_TARGETS];
  logic              order_pop;
  logic              order_empty;
  logic              order_full_unused;
  logic [       2:0] order_entries_unused     [      DEPTH];
  logic [ DEPTH-1:0] order_entry_valid_unused;
  logic [       2:0] order_head;
  logic [CountW-1:0] order_count;
  logic              land_done_q;

  // MERGES OF EACH TARGET
  // A partial word is counted when its merged word reaches the RAM, which its bank may put
  // off, and the full words popped behind it are counted with it, both a cycle after the RAM
  // write. A full word with no merge ahead of it is counted in the cycle after its pop.
  localparam int unsigned MergeDepth = 8;  // stages 0 to 2, the held word and the one written
  localparam int unsigned MergePtrW = $clog2(MergeDepth);

  for (genvar target = 0; target < NUM_TARGETS; target++) begin : g_land_done
    logic [CountW-1:0] behind[MergeDepth];  // full words popped after each merge
    logic [MergePtrW-1:0] merge_head;
    logic [MergePtrW-1:0] merge_tail;
    logic [MergePtrW:0] merges;
    logic [CountW-1:0] merge_count;  // registered, a cycle after the RAM write
    logic last_done;
    logic full_alone;
    logic [CountW-1:0] full_count;

    assign last_done  = merge_done[target] && (merges == (MergePtrW + 1)'(1));
    assign full_alone = pop[target] && !partial[target] && ((merges == '0) || last_done);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        merge_head  <= '0;
        merge_tail  <= '0;
        merges      <= '0;
        merge_count <= '0;
        full_count  <= '0;
      end else begin
        merge_count <= merge_done[target] ? CountW'(1) + behind[merge_head] : '0;
        if (merge_done[target]) merge_head <= merge_head + MergePtrW'(1);
        if (pop[target] && partial[target]) merge_tail <= merge_tail + MergePtrW'(1);
        merges <= merges + (MergePtrW + 1)'(pop[target] && partial[target]) -
            (MergePtrW + 1)'(merge_done[target]);
        full_count <= CountW'(full_alone);
      end
    end

    always_ff @(posedge clk) begin
      if (pop[target] && partial[target]) begin
        behind[merge_tail] <= '0;
      end else if (pop[target] && !full_alone) begin
        behind[merge_tail-MergePtrW'(1)] <= behind[merge_tail-MergePtrW'(1)] + CountW'(1);
      end
    end

    assign land_target_done[target] = merge_count + full_count;
    assign land_credit_now[target]  = land_credit[target] + land_target_done[target];
  end

  unv_fifo #(
      .WIDTH(3),
      .DEPTH(DEPTH)
  ) u_land_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .push       (push),
      .push_data  (push_target),
      .pop        (order_pop),
      .head       (order_head),
      .empty      (order_empty),
      .full       (order_full_unused),
      .count      (order_count),
      .entries    (order_entries_unused),
      .entry_valid(order_entry_valid_unused)
  );

  always_comb begin
    order_pop = 1'b0;
    for (int target = 0; target < NUM_TARGETS; target++) begin
      if ((order_head == 3'(target)) && (land_credit_now[target] != '0)) order_pop = !order_empty;
    end
  end

  assign room_next = (order_count + CountW'(push) - CountW'(order_pop)) < CountW'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int target = 0; target < NUM_TARGETS; target++) land_credit[target] <= '0;
      land_done_q <= 1'b0;
    end else begin
      for (int target = 0; target < NUM_TARGETS; target++) begin
        land_credit[target] <= land_credit_now[target] -
            CountW'(order_pop && (order_head == 3'(target)));
      end
      land_done_q <= order_pop;
    end
  end

  assign done = BUF_DONE_W'(land_done_q);

endmodule
