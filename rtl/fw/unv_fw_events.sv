// Firmware events: the local ones, the event FIFO and the asynchronous event bits.
module unv_fw_events
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         run,
    input  logic                         shutdown,
    input  logic           [       31:0] csts,
    input  logic                         reset_start,       // first cycle of an FLR or NSSR clear
    input  logic                         reset_nssr,
    input  logic                         stale_valid,       // a stale handle was rejected
    input  logic           [       31:0] stale_handle,
           unv_event_if.fw               db_evt,
           unv_event_if.fw               fetch_evt,
           unv_event_if.fw               dma_evt,
    input  logic                         pop,
    input  logic                         overflow_clear,
    input  logic           [        2:0] aen_clear,
    output logic           [       15:0] count,
    output logic                         overflow,
    output logic           [       14:0] dropped,
    output logic                         head_valid,
    output unv_evt_e                     head_kind,
    output logic           [  QID_W-1:0] head_qid,
    output logic           [       31:0] head_data,
    output logic           [        2:0] aen_pending,
    output logic           [       31:0] aen_dw0,
    output logic           [       15:0] stale_count,
    output logic           [       15:0] hwrite_err_count,
    output logic           [HADDR_W-1:0] err_addr
);

  logic stale_pending;
  logic [31:0] stale_data;
  logic enable_pending;
  logic disable_pending;
  logic shutdown_pending;
  logic reset_pending;
  logic reset_was_nssr;
  logic run_q;
  logic shutdown_q;
  logic cfs_q;
  logic local_valid;
  unv_evt_e local_kind;
  logic [31:0] local_data;
  logic local_ready;
  logic hwrite_err;
  logic err_seen;
  logic [HADDR_W-1:0] err_addr_q;

  assign hwrite_err = dma_evt.valid && dma_evt.ready && (dma_evt.kind == EVT_HWRITE_ERR);

  // ASYNCHRONOUS EVENTS
  // Each pending bit stays until firmware clears it, so a source does not repeat meanwhile.
  logic db_taken;

  assign db_taken = db_evt.valid && db_evt.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aen_pending <= '0;
      cfs_q <= 1'b0;
    end else begin
      cfs_q <= csts[CSTS_CFS];
      aen_pending <= aen_pending & ~aen_clear;
      if (db_taken && (db_evt.kind == EVT_DB_NO_QUEUE)) begin
        aen_pending[0] <= 1'b1;
      end
      if (db_taken && (db_evt.kind == EVT_DB_SQ_TAIL || db_evt.kind == EVT_DB_CQ_HEAD)) begin
        aen_pending[1] <= 1'b1;
      end
      if (csts[CSTS_CFS] && !cfs_q) begin
        aen_pending[2] <= 1'b1;
      end
    end
  end

  // Error type, information, and the Error Information log page
  always_comb begin
    aen_dw0 = '0;
    if (aen_pending[0]) begin
      aen_dw0 = 32'h0001_0000;
    end else if (aen_pending[1]) begin
      aen_dw0 = 32'h0001_0100;
    end else if (aen_pending[2]) begin
      aen_dw0 = 32'h0001_0300;
    end
  end

  // LOCAL EVENTS
  // Raised inside the firmware unit, and taken ahead of the other sources. A rejected handle
  // is taken a cycle after the register write that named it, from registers, to keep the
  // register decode off the count's carry chain.
  logic        stale_q;
  logic [31:0] stale_handle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= stale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stale_valid) begin
      stale_handle_q <= stale_handle;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_pending <= 1'b0;
      stale_data <= '0;
      enable_pending <= 1'b0;
      disable_pending <= 1'b0;
      shutdown_pending <= 1'b0;
      reset_pending <= 1'b0;
      reset_was_nssr <= 1'b0;
      run_q <= 1'b0;
      shutdown_q <= 1'b0;
      stale_count <= '0;
      hwrite_err_count <= '0;
      err_seen <= 1'b0;
    end else begin
      run_q <= run;
      shutdown_q <= shutdown;
      if (run && !run_q) begin
        enable_pending <= 1'b1;
      end
      if (!run && run_q) begin
        disable_pending <= 1'b1;
      end
      if (shutdown && !shutdown_q) begin
        shutdown_pending <= 1'b1;
      end
      if (reset_start) begin
        reset_pending  <= 1'b1;
        reset_was_nssr <= reset_nssr;
      end
      if (stale_q) begin
        stale_pending <= 1'b1;
        stale_data <= stale_handle_q;
        stale_count <= stale_count + 1'b1;
      end

      if (local_valid && local_ready) begin
        case (local_kind)
          EVT_STALE: stale_pending <= 1'b0;
          EVT_CC_ENABLE: enable_pending <= 1'b0;
          EVT_CC_DISABLE: disable_pending <= 1'b0;
          EVT_SHUTDOWN: shutdown_pending <= 1'b0;
          default: reset_pending <= 1'b0;
        endcase
      end

      if (hwrite_err) begin
        hwrite_err_count <= hwrite_err_count + 1'b1;
        err_seen <= 1'b1;
      end
    end
  end

  // The address register has no reset, which keeps rst_n off its load path; it reads as zero
  // until the first error.
  always_ff @(posedge clk) begin
    if (hwrite_err) begin
      err_addr_q <= {dma_evt.data_hi, dma_evt.data};
    end
  end

  assign err_addr = err_seen ? err_addr_q : '0;

  always_comb begin
    local_valid = 1'b1;
    local_kind  = EVT_NONE;
    local_data  = '0;
    if (stale_pending) begin
      local_kind = EVT_STALE;
      local_data = stale_data;
    end else if (enable_pending) begin
      local_kind = EVT_CC_ENABLE;
    end else if (disable_pending) begin
      local_kind = EVT_CC_DISABLE;
    end else if (shutdown_pending) begin
      local_kind = EVT_SHUTDOWN;
    end else if (reset_pending) begin
      local_kind = reset_was_nssr ? EVT_NSSR : EVT_FLR;
    end else begin
      local_valid = 1'b0;
    end
  end

  unv_fw_evtq #(
      .DEPTH(DEPTH)
  ) u_evtq (
      .clk           (clk),
      .rst_n         (rst_n),
      .db_evt        (db_evt),
      .fetch_evt     (fetch_evt),
      .dma_evt       (dma_evt),
      .local_valid   (local_valid),
      .local_kind    (local_kind),
      .local_qid     ('0),
      .local_data    (local_data),
      .local_ready   (local_ready),
      .pop           (pop),
      .overflow_clear(overflow_clear),
      .count         (count),
      .overflow      (overflow),
      .dropped       (dropped),
      .head_valid    (head_valid),
      .head_kind     (head_kind),
      .head_qid      (head_qid),
      .head_data     (head_data)
  );

endmodule
