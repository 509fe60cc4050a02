// Write responses: the count of writes awaiting B, and error responses logged for firmware.
module unv_dma_bresp
  import unv_pkg::*;
#(
    parameter int unsigned WRITES_MAX = 64,  // a power of two
    localparam int unsigned WritesW = $clog2(WRITES_MAX) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear_next,

    input  logic                          aw_take,
    input  logic            [HADDR_W-1:0] aw_addr,
    input  logic            [        1:0] bresp,
    input  logic                          bvalid,
    output logic                          bready,
    output logic            [WritesW-1:0] writes_out,
           unv_event_if.src               evt
);

  // One write ID, so every B answers the oldest write
  logic b_take;
  logic [HADDR_W-1:0] b_addr;
  logic unused_b_empty;
  logic unused_b_full;
  logic unused_bresp;
  logic evt_empty;
  logic unused_evt_full;
  logic [HADDR_W-1:0] evt_head;

  // B waits while four error events are unread, so no error response is lost. The ready is a
  // flop and is low in the clear's cycles. The event FIFO takes one within a few cycles
  // whether or not it has room.
  logic [2:0] evt_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      bready <= 1'b0;
    end else begin
      bready <= (evt_count + 3'(b_take && bresp[1]) - 3'(evt.valid && evt.ready)) != 3'd4;
    end
  end

  assign b_take = bvalid && bready;
  assign unused_bresp = bresp[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_out <= '0;
    end else begin
      writes_out <= writes_out + WritesW'(aw_take) - WritesW'(b_take);
    end
  end

  unv_fifo #(
      .WIDTH(HADDR_W),
      .DEPTH(WRITES_MAX)
  ) u_b_addr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(aw_take),
      .push_data(aw_addr),
      .pop(b_take),
      .head(b_addr),
      .empty(unused_b_empty),
      .full(unused_b_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // ERROR EVENTS
  // Kept through a clear, so an error answered during the drain still reaches firmware
  unv_fifo #(
      .WIDTH(HADDR_W),
      .DEPTH(4),
      .HEAD_REG(1'b1)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(b_take && bresp[1]),
      .push_data(b_addr),
      .pop(evt.valid && evt.ready),
      .head(evt_head),
      .empty(evt_empty),
      .full(unused_evt_full),
      .count(evt_count),
      .entries(),
      .entry_valid()
  );

  assign evt.valid = !evt_empty;
  assign evt.kind = EVT_HWRITE_ERR;
  assign evt.qid = '0;
  assign evt.data = evt_head[31:0];
  assign evt.data_hi = evt_head[HADDR_W-1:32];

endmodule
