// Handshake, list tag and segment rules of the PRP walker.
module unv_xlat_chk
  import unv_pkg::*;
#(
    parameter int unsigned TAG_W = LTAG_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               xreq_valid,
    input logic               xreq_ready,
    input logic               seg_valid,
    input logic               seg_ready,
    input logic [  CTX_W-1:0] seg_ctx,
    input logic [HADDR_W-1:0] seg_haddr,
    input logic [ XLEN_W-1:0] seg_len,
    input logic [       11:0] seg_boff,
    input logic               seg_last,
    input logic               seg_err,
    input logic               rd_req_valid,
    input logic               rd_req_ready,
    input logic [HADDR_W-1:0] rd_req_addr,
    input logic [ XLEN_W-1:0] rd_req_len,
    input logic [  TAG_W-1:0] rd_req_tag,
    input logic               rd_rsp_valid,
    input logic [  TAG_W-1:0] rd_rsp_tag,
    input logic               rd_rsp_last
);

  logic active;
  assign active = rst_n && !clear;

  // HANDSHAKES
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      {seg_ctx, seg_haddr, seg_len, seg_boff, seg_last, seg_err}
  ))
  else $error("segment changed before it was taken");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_addr, rd_req_len, rd_req_tag}
  ))
  else $error("list read changed before it was taken");

  a_xreq_hold :
  assert property (@(posedge clk) disable iff (!active) xreq_valid && !xreq_ready |=> xreq_valid)
  else $error("request withdrawn before it was taken");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !xreq_ready)
  else $error("request accepted during clear");

  // LIST READS
  a_list_shape :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid |-> rd_req_len != '0 && rd_req_addr[2:0] == '0 &&
      (13'(rd_req_addr[11:0]) + 13'(rd_req_len)) <= 13'd4096)
  else $error("list read %h of %0d bytes is malformed", rd_req_addr, rd_req_len);

  logic [(1<<TAG_W)-1:0] tag_open;

  always_ff @(posedge clk) begin
    if (!active) begin
      tag_open <= '0;
    end else begin
      if (rd_rsp_valid && rd_rsp_last) begin
        tag_open[rd_rsp_tag] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        tag_open[rd_req_tag] <= 1'b1;
      end
    end
  end

  a_tag_free :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid && rd_req_ready |-> !tag_open[rd_req_tag])
  else $error("list tag %0d issued while outstanding", rd_req_tag);

  a_rsp_open :
  assert property (@(posedge clk) disable iff (!active) rd_rsp_valid |-> tag_open[rd_rsp_tag])
  else $error("list response for idle tag %0d", rd_rsp_tag);

  // SEGMENTS
  a_seg_page :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && !seg_err |-> seg_len != '0 &&
      (13'(seg_haddr[11:0]) + 13'(seg_len)) <= 13'd4096)
  else $error("segment %h of %0d bytes is empty or crosses a host page", seg_haddr, seg_len);

  a_err_last :
  assert property (@(posedge clk) disable iff (!active) seg_valid && seg_err |-> seg_last)
  else $error("failed request gave more than one segment");

  // Segments of one request are contiguous on the port
  logic in_request;
  logic [CTX_W-1:0] request_ctx;

  always_ff @(posedge clk) begin
    if (!active) begin
      in_request <= 1'b0;
    end else if (seg_valid && seg_ready) begin
      in_request  <= !seg_last;
      request_ctx <= seg_ctx;
    end
  end

  a_seg_contiguous :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && in_request |-> seg_ctx == request_ctx)
  else $error("segments of two requests interleaved");

endmodule
