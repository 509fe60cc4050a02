// Event FIFO for firmware, fed round robin by the event sources.
module unv_fw_evtq
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
           unv_event_if.fw             db_evt,
           unv_event_if.fw             fetch_evt,
           unv_event_if.fw             dma_evt,
    input  logic                       local_valid,     // events raised inside unv_fw, taken first
    input  unv_evt_e                   local_kind,
    input  logic           [QID_W-1:0] local_qid,
    input  logic           [     31:0] local_data,
    output logic                       local_ready,
    input  logic                       pop,
    input  logic                       overflow_clear,
    output logic           [     15:0] count,
    output logic                       overflow,
    output logic           [     14:0] dropped,         // events lost since overflow was cleared
    output logic                       head_valid,
    output unv_evt_e                   head_kind,
    output logic           [QID_W-1:0] head_qid,
    output logic           [     31:0] head_data
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef struct packed {
    unv_evt_e         kind;
    logic [QID_W-1:0] qid;
    logic [31:0]      data;
  } event_t;

  logic full;
  logic empty;
  logic [CountW-1:0] fill;
  event_t fifo_head;
  event_t fifo_entries_unused[DEPTH];
  logic [DEPTH-1:0] fifo_valid_unused;
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_take;
  logic [SOURCES-1:0] src_grant;
  logic [$clog2(SOURCES)-1:0] rr_last;
  event_t src_event[SOURCES];
  logic [SOURCES-1:0] hold_valid;
  event_t hold_event[SOURCES];
  event_t in_event;
  logic in_valid;
  event_t in_event_q;
  logic in_valid_q;
  logic take;

  // SOURCE REGISTERS
  // Each source hands its event to a register of its own, and its ready is that register
  // being empty, so no source's ready depends on another's valid. A source can therefore
  // pass an event every other cycle.
  assign src_valid = {dma_evt.valid, fetch_evt.valid, db_evt.valid};
  assign src_event[0] = '{kind: db_evt.kind, qid: db_evt.qid, data: db_evt.data};
  assign src_event[1] = '{kind: fetch_evt.kind, qid: fetch_evt.qid, data: fetch_evt.data};
  assign src_event[2] = '{kind: dma_evt.kind, qid: dma_evt.qid, data: dma_evt.data};
  logic [SOURCES-1:0] hold_valid_next;
  logic [SOURCES-1:0] src_ready;  // flops, the inverse of hold_valid

  assign src_take = src_valid & src_ready;
  assign hold_valid_next = (hold_valid & ~src_grant) | src_take;

  assign db_evt.ready = src_ready[0];
  assign fetch_evt.ready = src_ready[1];
  assign dma_evt.ready = src_ready[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
      src_ready  <= '1;
    end else begin
      hold_valid <= hold_valid_next;
      src_ready  <= ~hold_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < SOURCES; index++) begin
      if (src_take[index]) begin
        hold_event[index] <= src_event[index];
      end
    end
  end

  // Round robin from the source after the last one taken
  logic [2*SOURCES-1:0] src_twice;
  logic [2*SOURCES-1:0] src_rotated;
  logic [  SOURCES-1:0] src_pick;

  assign src_twice   = {hold_valid, hold_valid};
  assign src_rotated = src_twice >> (rr_last + 1'b1);

  always_comb begin
    src_pick = '0;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      if (src_rotated[step]) begin
        src_pick = '0;
        src_pick[step] = 1'b1;
      end
    end
  end

  always_comb begin
    src_grant = '0;
    for (int step = 0; step < SOURCES; step++) begin
      if (src_pick[step] && !local_valid) begin
        src_grant[(int'(rr_last) + 1 + step >= SOURCES) ? (int'(rr_last) + 1 + step - SOURCES) :
                  (int'(rr_last) + 1 + step)] = 1'b1;
      end
    end
  end

  always_comb begin
    in_valid = local_valid || (src_grant != '0);
    in_event = '{kind: local_kind, qid: local_qid, data: local_data};
    for (int index = 0; index < SOURCES; index++) begin
      if (src_grant[index]) begin
        in_event = hold_event[index];
      end
    end
  end

  // A full FIFO still takes the event, drops it and sets the overflow bit
  assign local_ready = 1'b1;

  // The chosen event is registered again before the FIFO, to keep the round robin off the
  // FIFO's write enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_event_q <= in_event;
  end

  assign take = in_valid_q && !full;

  unv_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .push       (take),
      .push_data  (in_event_q),
      .pop        (pop && !empty),
      .head       (fifo_head),
      .empty      (empty),
      .full       (full),
      .count      (fill),
      .entries    (fifo_entries_unused),
      .entry_valid(fifo_valid_unused)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      dropped <= '0;
      rr_last <= '0;
      head_valid <= 1'b0;
      head_kind <= EVT_NONE;
      head_qid <= '0;
      head_data <= '0;
    end else begin
      for (int index = 0; index < SOURCES; index++) begin
        if (src_grant[index]) begin
          rr_last <= ($clog2(SOURCES))'(index);
        end
      end
      if (overflow_clear) begin
        overflow <= 1'b0;
        dropped  <= '0;
      end else if (in_valid_q && full) begin
        overflow <= 1'b1;
        if (dropped != '1) dropped <= dropped + 1'b1;
      end
      if (pop) begin
        head_valid <= !empty;
        head_kind  <= fifo_head.kind;
        head_qid   <= fifo_head.qid;
        head_data  <= fifo_head.data;
      end
    end
  end

  assign count = 16'(fill);

endmodule
