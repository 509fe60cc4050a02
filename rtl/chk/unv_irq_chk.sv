// Assertions on interrupt intake, message output and MSI-X table access.
module unv_irq_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned OUT_DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       ev_valid,
    input logic                       ev_ready,
    input logic [          QID_W-1:0] ev_cqid,
    input logic [          VEC_W-1:0] ev_vector,
    input logic                       ev_ien,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic [        HADDR_W-1:0] wr_addr,
    input logic [              127:0] wr_data,
    input logic [                4:0] wr_len,
    input logic                       wr_beat_done,
    input logic                       mx_valid,
    input logic                       mx_ready,
    input logic                       mx_write,
    input logic                       mx_rsp_valid,
    input logic [             NQ-1:0] mask,
    input logic [$clog2(OUT_DEPTH):0] out_count,
    input logic                       s1_valid,
    input logic                       ep_msix_en,
    input logic                       ep_msix_fmask,
    input logic                       ep_msi_en,
    input logic                       ep_intx
);

  localparam int unsigned VindexWidth = (NQ > 1) ? $clog2(NQ) : 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  // The clear drops an event still offered
  a_ev_hold :
  assert property (disable iff (!rst_n || clear) ev_valid && !ev_ready |=> ev_valid && $stable(
      {ev_cqid, ev_vector, ev_ien}
  ))
  else $error("interrupt event changed before it was taken");

  a_wr_hold :
  assert property (disable iff (!rst_n || clear) wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_addr, wr_data}
  ))
  else $error("interrupt write changed before it was taken");

  a_wr_len :
  assert property (wr_valid |-> wr_len == 5'd4 && wr_data[127:32] == '0)
  else $error("interrupt write is not one dword");

  a_nothing_in_clear :
  assert property (clear |-> !ev_ready && !mx_ready && !wr_valid)
  else $error("interrupt unit accepted or issued during clear");

  // The output queue is empty after a clear
  a_ready_after_clear :
  assert property ($fell(clear) |-> ev_ready)
  else $error("interrupt events not taken in the first cycle after a clear");

  // Every beat that leaves belongs to a write the dma accepted
  logic [7:0] beats_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + 8'(wr_valid && wr_ready) - 8'(wr_beat_done);
    end
  end

  a_beat_owed :
  assert property (disable iff (!rst_n || clear) wr_beat_done |-> beats_owed != '0)
  else $error("interrupt write beat without an accepted write");

  // OUTPUT QUEUE
  a_out_bound :
  assert property (int'(out_count) + int'(s1_valid) <= OUT_DEPTH)
  else $error("interrupt output queue overflow");

  // TABLE ACCESS
  logic read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
    end else if (mx_valid && mx_ready && !mx_write) begin
      read_open <= 1'b1;
    end else if (mx_rsp_valid) begin
      read_open <= 1'b0;
    end
  end

  a_rsp_expected :
  assert property (mx_rsp_valid |-> read_open)
  else $error("MSI-X read response without a read");

  // LATENCY: an admin CQE on an unmasked vector with the queue empty is sent two cycles later,
  // unless a clear starting in one of those cycles drops it
  logic fast_case;

  assign fast_case = rst_n && ev_valid && ev_ready && ev_ien && ev_cqid == '0 &&
      int'(ev_vector) < NQ && ep_msix_en && !ep_msix_fmask && !mask[VindexWidth'(ev_vector)] &&
      out_count == '0 && !s1_valid;

  a_fast_message :
  assert property (fast_case |-> ##2 (wr_valid || clear || $past(clear)))
  else $error("MSI-X message not issued two cycles after its event");

  // INTX only without MSI-X and MSI
  a_intx_mode :
  assert property (ep_intx |-> $past(!ep_msix_en && !ep_msi_en))
  else $error("INTx asserted with MSI or MSI-X enabled");

endmodule
