// Assertions on a PRP walker's position and the skip of a new walk.
module unv_xlat_walk_chk #(
    parameter int unsigned PAGE_W = 21
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              waiting,     // the request waits for its entries
    input logic              sized,       // the command's page counts are known
    input logic              need_list,
    input logic [PAGE_W-1:0] head_page,
    input logic [PAGE_W-1:0] list_first,
    input logic [PAGE_W-1:0] fetch_page,
    input logic [       8:0] fetch_qoff,
    input logic              skip_busy,
    input logic              list_grant,
    input logic [       9:0] read_size
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // A request that starts before the walk's position would wait for ever, so it must come as a
  // new walk
  a_walk_not_behind :
  assert property (waiting && sized && need_list |-> head_page <= list_first)
  else $error("request starts at page %0d, behind its walker at page %0d", list_first, head_page);

  a_skip_waiting :
  assert property (skip_busy |-> waiting && !list_grant)
  else $error("walker skips outside a waiting request or with a read granted");

  // Before its request's page a walk reads only the chain entry of each list page
  a_skip_chain_only :
  assert property (waiting && list_grant && (list_first > fetch_page) |->
      fetch_qoff == 9'h1FF && read_size == 10'd1)
  else
    $error(
        "list read of %0d entries at page %0d before the request's page %0d",
        read_size,
        fetch_page,
        list_first
    );

endmodule
