// Queue, read and restart rules of every SGL descriptor walker.
module unv_xlat_desc_chk
  import unv_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned CountW  = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    start,
    input logic                    hold,
    input logic       [CountW-1:0] count,
    input logic       [       2:0] push_count,
    input logic                    head_valid,
    input unv_xdesc_e              head_kind,
    input logic                    pop,
    input logic                    wb,
    input logic                    skip,
    input logic                    skip_busy,
    input logic                    skip_pop,
    input logic                    outstanding,
    input logic                    s1_valid,
    input logic                    list_req,
    input logic                    list_grant,
    input logic                    list_rsp_valid,
    input logic                    marked,
    input logic                    stopped
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // QUEUE
  a_queue_range :
  assert property (int'(count) <= int'(ENTRIES))
  else $error("descriptor queue holds %0d entries", count);

  a_queue_room :
  assert property (int'(count) + int'(push_count) <= int'(ENTRIES) + int'(pop || skip_pop))
  else $error("descriptor queue pushed past its room");

  a_pop_head :
  assert property ((pop || wb || skip_pop) |-> head_valid)
  else $error("descriptor queue popped or written back while empty");

  a_pop_not_mark :
  assert property ((pop || skip_pop) |-> head_kind != XD_MARK)
  else $error("a failing or ending mark was taken as bytes");

  a_one_user :
  assert property (!(pop && wb) && !((pop || wb) && skip_busy))
  else $error("the generator and the skip used the queue together");

  a_mark_stops :
  assert property (marked |-> stopped)
  else $error("a walk with a mark queued may still read");

  // READS
  a_grant_asked :
  assert property (list_grant |-> list_req)
  else $error("segment read granted without a request");

  a_one_read :
  assert property (list_req |-> !outstanding && !s1_valid && !hold)
  else $error("segment read asked for while one is under way");

  a_beat_expected :
  assert property (list_rsp_valid |-> outstanding)
  else $error("segment read beat with no read in flight");

  // A restart inside a request must not meet the beats of a read it did not issue. A new
  // command restarts under hold, and the unit drops the old read's beats.
  a_start_quiet :
  assert property (start && !hold |-> !outstanding && !s1_valid)
  else $error("descriptor walk restarted with a segment read in flight");

  a_skip_once :
  assert property (skip |-> !skip_busy)
  else $error("skip asked for while one runs");

endmodule

bind unv_xlat_desc unv_xlat_desc_chk #(
    .ENTRIES(ENTRIES),
    .CountW ($clog2(ENTRIES) + 1)
) desc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .start         (start),
    .hold          (hold),
    .count         (count),
    .push_count    ({1'b0, push_count}),
    .head_valid    (head_valid),
    .head_kind     (head_kind),
    .pop           (pop),
    .wb            (wb),
    .skip          (skip),
    .skip_busy     (skip_busy),
    .skip_pop      (skip_pop),
    .outstanding   (outstanding),
    .s1_valid      (s1_valid),
    .list_req      (list_req),
    .list_grant    (list_grant),
    .list_rsp_valid(list_rsp_valid),
    .marked        (marked),
    .stopped       (stopped)
);
