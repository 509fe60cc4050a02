// Assertions on the write unit egress order.
module unv_cmd_order_chk
  import unv_pkg::*;
#(
    localparam int unsigned NumChunks = 1 << CHUNK_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 push,
    input logic [  CHUNK_W-1:0] push_chunk,
    input logic                 link,
    input logic [  CHUNK_W-1:0] link_chunk,
    input logic [NumChunks-1:0] queued,
    input logic [NumChunks-1:0] behind,
    input logic [NumChunks-1:0] has_next,
    input logic [NumChunks-1:0] older     [NumChunks],
    input logic [NumChunks-1:0] landed,
    input logic                 pick_valid,
    input logic [NumChunks-1:0] pick_hot,
    input logic [  CHUNK_W-1:0] pick_chunk,
    input logic                 pick_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // CHAINS
  a_push_new :
  assert property (push |-> !queued[push_chunk] && !has_next[push_chunk] && !behind[push_chunk])
  else $error("write unit taken on chunk %0d, which is still in the egress order", push_chunk);

  a_one_successor :
  assert property (link |-> !has_next[link_chunk] && link_chunk != push_chunk)
  else $error("write unit on chunk %0d linked behind a second successor", link_chunk);

  // PICK
  a_pick_one :
  assert property (pick_valid |-> $onehot(pick_hot) && pick_hot[pick_chunk])
  else $error("egress pick of %b is not one unit", pick_hot);

  a_pick_ready :
  assert property (pick_take |-> queued[pick_chunk] && !behind[pick_chunk] && landed[pick_chunk])
  else
    $error(
        "egress picked chunk %0d, which is not a landed unit at its command's front", pick_chunk
    );

  // A landed unit passes an older one whose host data has not landed
  logic passes_waiting;

  always_comb begin
    passes_waiting = 1'b0;
    for (int j = 0; j < NumChunks; j++) begin
      if (queued[j] && !landed[j] && older[j][pick_chunk]) begin
        passes_waiting = 1'b1;
      end
    end
  end

  c_pass_waiting :
  cover property (pick_take && passes_waiting);

endmodule
