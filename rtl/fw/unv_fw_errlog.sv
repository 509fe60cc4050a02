// Error log of hardware-completed errors, popped by firmware into its registers.
module unv_fw_errlog
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
           unv_errlog_if.fw              errlog,
    input  logic                         pop,             // latch the next entry
    input  logic                         overflow_clear,
    output logic            [       4:0] count,
    output logic                         overflow,
    output logic            [      31:0] total,
    output logic                         head_valid,
    output logic            [ QID_W-1:0] head_sqid,
    output logic            [      15:0] head_cid,
    output unv_status_t                  head_status,
    output logic            [      15:0] head_location,
    output logic            [NSID_W-1:0] head_nsid,
    output logic            [ LBA_W-1:0] head_slba
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [QID_W-1:0]  sqid;
    logic [15:0]       cid;
    unv_status_t       status;
    logic [15:0]       location;
    logic [NSID_W-1:0] nsid;
    logic [LBA_W-1:0]  slba;
  } entry_t;

  entry_t in_entry;
  entry_t fifo_head;
  logic empty;
  logic full;
  logic [CountW-1:0] fill;
  entry_t entries_unused[DEPTH];
  logic [DEPTH-1:0] valid_unused;

  assign in_entry = '{
          sqid: errlog.sqid,
          cid: errlog.cid,
          status: errlog.status,
          location: errlog.location,
          nsid: errlog.nsid,
          slba: errlog.slba
      };

  unv_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .push       (errlog.valid && !full),
      .push_data  (in_entry),
      .pop        (pop && !empty),
      .head       (fifo_head),
      .empty      (empty),
      .full       (full),
      .count      (fill),
      .entries    (entries_unused),
      .entry_valid(valid_unused)
  );

  assign count = 5'(fill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      total <= '0;
      head_valid <= 1'b0;
      head_sqid <= '0;
      head_cid <= '0;
      head_status <= STATUS_OK;
      head_location <= '0;
      head_nsid <= '0;
      head_slba <= '0;
    end else begin
      if (errlog.valid) begin
        total <= total + 32'd1;
      end
      if (errlog.valid && full) begin
        overflow <= 1'b1;
      end else if (overflow_clear) begin
        overflow <= 1'b0;
      end
      if (pop) begin
        head_valid <= !empty;
      end
      if (pop && !empty) begin
        head_sqid <= fifo_head.sqid;
        head_cid <= fifo_head.cid;
        head_status <= fifo_head.status;
        head_location <= fifo_head.location;
        head_nsid <= fifo_head.nsid;
        head_slba <= fifo_head.slba;
      end
    end
  end

endmodule
