// Reads of the buffer's requesters find their words landed in the RAM.
module unv_landed_chk
  import unv_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 7,
    parameter  int unsigned NUM_TARGETS = 5,
    parameter  int unsigned ROW_W       = 10,
    parameter  int unsigned NUM_SLOTS   = 32,
    localparam int unsigned SlotW       = $clog2(NUM_SLOTS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   src_valid,
    input logic                   src_ready,
    input logic                   src_pi,
    input logic [BUF_WADDR_W-1:0] src_addr,
    input logic                   egr_valid,
    input logic                   egr_ready,
    input logic                   egr_pi,
    input logic [BUF_WADDR_W-1:0] egr_addr,
    input logic                   egr_pi_valid,
    input logic                   egr_pi_ready,
    input logic [BUF_WADDR_W-1:0] egr_pi_addr,
    input logic [  NUM_SLOTS-1:0] slot_write,
    input logic [  NUM_SLOTS-1:0] slot_older  [  NUM_SLOTS],
    input logic [      SlotW-1:0] push_slot   [  NUM_PORTS],
    input logic [            3:0] merge_valid [NUM_TARGETS],    // stages 0 to 2, held word
    input logic [      ROW_W-1:0] merge_row   [NUM_TARGETS][4]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned PortSrc = 0;
  localparam int unsigned PortEgr = 1;
  localparam int unsigned PortEgrPi = 2;

  // READS OF LANDED WORDS
  // The host write side, FTL egress and its PI reads ask only for words whose landing was
  // reported, so such a read never finds an older write to its word still queued or merging in
  // its bank
  localparam int unsigned PiTarget = NUM_TARGETS - 1;

  function automatic logic [2:0] word_target(logic pi, logic [1:0] bank);
    return pi ? 3'(PiTarget) : {1'b0, bank};
  endfunction

  function automatic logic [ROW_W-1:0] word_row(logic pi, logic [BUF_WADDR_W-1:0] addr);
    return pi ? ROW_W'(addr[PI_WADDR_W-1:0]) : ROW_W'(addr[BUF_WADDR_W-1:2]);
  endfunction

  function automatic logic merging(logic pi, logic [BUF_WADDR_W-1:0] addr);
    logic hit;
    logic [2:0] target;
    hit = 1'b0;
    target = word_target(pi, addr[1:0]);
    for (int stage = 0; stage < 4; stage++) begin
      if (merge_valid[target][stage] && (merge_row[target][stage] == word_row(pi, addr))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic behind_write(logic [SlotW-1:0] slot);
    return (slot_older[slot] & slot_write) != '0;
  endfunction

  // PI words are written whole, with the tuples of the earlier blocks that share them, so a
  // read of a tuple that is in the RAM can be ordered behind the next block's write of its
  // word. The queued-write check therefore covers data words only.
  logic [      2:0] read_taken;
  logic [SlotW-1:0] read_slot  [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_taken <= '0;
    end else begin
      read_taken <= {1'b0, egr_valid && egr_ready && !egr_pi, src_valid && src_ready && !src_pi};
    end
    read_slot[PortSrc]   <= push_slot[PortSrc];
    read_slot[PortEgr]   <= push_slot[PortEgr];
    read_slot[PortEgrPi] <= push_slot[PortEgrPi];
  end

  a_src_read_landed :
  assert property ((src_valid && src_ready |-> !merging(
      src_pi, src_addr
  )) and(read_taken[PortSrc] |-> !behind_write(
      read_slot[PortSrc]
  )))
  else $error("source read of a word before its write is in the RAM");

  a_egr_read_landed :
  assert property ((egr_valid && egr_ready |-> !merging(
      egr_pi, egr_addr
  )) and(read_taken[PortEgr] |-> !behind_write(
      read_slot[PortEgr]
  )))
  else $error("egress read of a word before its write is in the RAM");

  a_egr_pi_read_landed :
  assert property ((egr_pi_valid && egr_pi_ready |-> !merging(
      1'b1, egr_pi_addr
  )) and(read_taken[PortEgrPi] |-> !behind_write(
      read_slot[PortEgrPi]
  )))
  else $error("egress PI read of a word before its write is in the RAM");

endmodule
