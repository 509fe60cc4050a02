// Handshake, pointer and resource checks of the fetch unit.
module unv_fetch_chk
  import unv_pkg::*;
#(
    parameter int unsigned QW = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               commit,          // a burst is granted this cycle
    input logic [     QW-1:0] commit_qid,
    input logic [  QSZ_W-1:0] commit_fhead,
    input logic [  QSZ_W-1:0] commit_size,
    input logic [        6:0] commit_count,
    input logic [  QSZ_W-1:0] commit_tail,     // the SQ tail as the doorbell shows it now
    input logic [        6:0] commit_granted,  // SQEs the arbiter took for the grant
    input logic               rd_valid,
    input logic               rd_ready,
    input logic [HADDR_W-1:0] rd_addr,
    input logic [ XLEN_W-1:0] rd_len,
    input logic [ FTAG_W-1:0] rd_tag,
    input logic               sqe_valid,
    input logic               sqe_ready,
    input logic [  QID_W-1:0] sqe_sqid,
    input logic [  SQE_W-1:0] sqe_entry,
    input logic               evt_valid,
    input logic               evt_ready,
    input logic [        7:0] evt_kind,
    input logic               base_valid,
    input logic               base_ready,
    input logic [  QID_W-1:0] base_qid,
    input logic               grant_accept,
    input logic               done_valid,
    input logic               qgrant_valid,    // grant pulse to the queue state
    input logic [  QSZ_W-1:0] qgrant_count,
    input logic               grant_leave,     // a grant leaves the pipeline, as a burst or empty
    input logic               drop,            // a burst is dropped at the landing head
    input logic [        6:0] drop_count,
    input logic               sqe_pending
);

  logic active;
  assign active = rst_n && !clear;

  // HANDSHAKES
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!active)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ) && $stable(
      rd_len
  ) && $stable(
      rd_tag
  ))
  else $error("SQE read request dropped or changed before it was taken");

  a_sqe_hold :
  assert property (@(posedge clk) disable iff (!active)
      sqe_valid && !sqe_ready |=> sqe_valid && $stable(
      sqe_sqid
  ) && $stable(
      sqe_entry
  ))
  else $error("SQE dropped or changed before it was taken");

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!active)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_kind
  ))
  else $error("fetch event dropped or changed before it was taken");

  a_base_hold :
  assert property (@(posedge clk) disable iff (!active)
      base_valid && !base_ready |=> base_valid && $stable(
      base_qid
  ))
  else $error("SQ base request dropped or changed before it was taken");

  // READ SHAPE
  a_rd_in_page :
  assert property (@(posedge clk) disable iff (!active)
      rd_valid |-> (rd_len != '0) && ({1'b0, rd_addr[11:0]} + 13'(rd_len) <= 13'd4096)
          && (rd_addr[5:0] == 6'h0))
  else $error("SQE read of %0d bytes at %h crosses 4 KiB", rd_len, rd_addr);

  // TAIL
  // A burst never reaches past the tail the host has written.
  logic [QSZ_W:0] written;
  assign written = (commit_tail >= commit_fhead) ? {1'b0, commit_tail - commit_fhead}
      : {1'b0, commit_tail} + {1'b0, commit_size} + 1'b1 - {1'b0, commit_fhead};

  a_not_past_tail :
  assert property (@(posedge clk) disable iff (!active)
      commit |-> (commit_count != '0) && ((QSZ_W + 1)'(commit_count) <= written))
  else $error("SQ %0d burst of %0d passes the written tail", commit_qid, commit_count);

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!active)
      commit |-> {1'b0, commit_fhead} + (QSZ_W + 1)'(commit_count) <= {1'b0, commit_size} + 1'b1)
  else $error("SQ %0d burst crosses the queue wrap", commit_qid);

  // RESOURCES
  // A burst takes no more than the arbiter set aside for its grant.
  a_within_grant :
  assert property (@(posedge clk) disable iff (!active) commit |-> commit_count <= commit_granted)
  else
    $error("SQ %0d burst of %0d over its grant of %0d", commit_qid, commit_count, commit_granted);

  // ONE DONE A GRANT
  int unsigned grants;
  int unsigned dones;

  always_ff @(posedge clk) begin
    if (!active) begin
      grants <= 0;
      dones  <= 0;
    end else begin
      grants <= grants + (grant_accept ? 1 : 0);
      dones  <= dones + (done_valid ? 1 : 0);
    end
  end

  a_grant_pulse_count :
  assert property (@(posedge clk) disable iff (!active) qgrant_valid |-> qgrant_count != '0)
  else $error("queue state grant pulse without SQEs");

  // SQES STILL TO COME
  // A grant counts from its acceptance until it leaves the pipeline, and its burst's SQEs from
  // the commit until each is delivered or the burst is dropped.
  int unsigned grants_open;
  int unsigned sqes_open;

  always_ff @(posedge clk) begin
    if (!active) begin
      grants_open <= 0;
      sqes_open   <= 0;
    end else begin
      grants_open <= grants_open + (grant_accept ? 1 : 0) - (grant_leave ? 1 : 0);
      sqes_open <= sqes_open + (commit ? int'(commit_count) : 0)
          - ((sqe_valid && sqe_ready) ? 1 : 0) - (drop ? int'(drop_count) : 0);
    end
  end

  a_pending_covers :
  assert property (@(posedge clk) disable iff (!active)
      (grants_open != 0 || sqes_open != 0) |-> sqe_pending)
  else
    $error("%0d grants and %0d SQEs still to come, not shown as pending", grants_open, sqes_open);

  a_done_after_grant :
  assert property (@(posedge clk) disable iff (!active) done_valid |-> dones < grants)
  else $error("done without a grant to answer");

endmodule
