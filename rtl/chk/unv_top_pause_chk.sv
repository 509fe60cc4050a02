// FTL read pause messages and the packets the FTL starts after them.
module unv_top_pause_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ftl_abort_req,
    input logic             ftl_abort_ack,
    input logic             pause_valid,
    input logic             pause_ready,
    input logic [CTX_W-1:0] pause_tag,
    input logic             pause_on,
    input logic             rd_tvalid,
    input logic             rd_tready,
    input logic [CTX_W-1:0] rd_tid,
    input logic             rd_tlast
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // HANDSHAKE
  // A message stays offered and unchanged until it is taken, unless an abort withdraws it
  a_pause_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pause_valid && !pause_ready && !ftl_abort_req |=> pause_valid)
  else $error("read pause message withdrawn before it was taken");

  a_pause_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pause_valid && !pause_ready && !ftl_abort_req |=> $stable(
      {pause_tag, pause_on}
  ))
  else $error("read pause message changed before it was taken");

  a_pause_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) pause_valid |-> int'(pause_tag) < NUM_CTX)
  else $error("read pause for tag %0d, past the last context", pause_tag);

  a_pause_quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) ftl_abort_req && $past(
      ftl_abort_req
  ) |-> !pause_valid)
  else $error("read pause message offered during the FTL abort");

  // From the cycle after the acknowledge to the last cycle of the clear that follows it
  localparam int unsigned ClearCycles = NUM_CTX + 64;

  a_pause_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ftl_abort_req && ftl_abort_ack |=>
                   !pause_valid [* ClearCycles + 1])
  else $error("read pause message offered between the abort's acknowledge and the clear's end");

  // PAUSED TAGS AS THE FTL HAS TAKEN THEM
  // A pause taken during an abort is dropped, and the acknowledge ends every pause. A first
  // beat offered before the pause was taken may still be waiting for its chunk, so only a
  // first beat not already offered in the cycle before starts a packet.
  logic [NUM_CTX-1:0] paused;
  logic               in_packet;
  logic               beat_waits;
  logic               packet_start;

  always_ff @(posedge clk) begin
    if (!rst_n || ftl_abort_ack) begin
      paused <= '0;
    end else if (pause_valid && pause_ready && !ftl_abort_req) begin
      paused[CtxAddrW'(pause_tag)] <= pause_on;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beat_waits <= 1'b0;
    end else begin
      beat_waits <= rd_tvalid && !rd_tready;
      if (rd_tvalid && rd_tready) in_packet <= !rd_tlast;
    end
  end

  assign packet_start = rd_tvalid && !in_packet && !beat_waits;

  a_no_packet_while_paused :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_start && !ftl_abort_req |-> !paused[CtxAddrW'(rd_tid)])
  else $error("FTL read packet of tag %0d started after the FTL took its pause", rd_tid);

endmodule
