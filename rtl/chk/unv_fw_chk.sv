// Assertions on the firmware unit's handshakes and queues.
module unv_fw_chk
  import unv_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_fw_bvalid,
    input logic                 s_fw_bready,
    input logic                 s_fw_rvalid,
    input logic                 s_fw_rready,
    input logic [FW_DATA_W-1:0] s_fw_rdata,
    input logic                 fwcpl_valid,
    input logic                 fwcpl_ready,
    input logic [    CTX_W-1:0] fwcpl_ctx,
    input logic                 fwxfer_valid,
    input logic                 fwxfer_ready,
    input logic [    CTX_W-1:0] fwxfer_ctx,
    input logic                 qcfg_valid,
    input logic                 qcfg_ready,
    input logic [    QID_W-1:0] qcfg_qid,
    input logic [          2:0] qcfg_op,
    input logic                 win_valid,
    input logic                 win_ready,
    input logic                 win_we,
    input logic                 mbox_valid,
    input logic                 mbox_ready,
    input logic [         15:0] mbox_count,
    input logic [         15:0] evt_count,
    input logic [          4:0] errlog_count,
    input logic [          2:0] aen_pending,
    input logic [         31:0] aen_dw0,
    input logic                 admin_load_done,
    input logic                 unit_clear,       // the unit's own clear
    input logic                 clear_next,
    input logic                 write_clear,
    input logic                 write_dropped,
    input logic                 stale_valid,
    input logic                 cpl_post,
    input logic [          2:0] cpl_result,
    input logic                 xfer_start,
    input logic                 xfer_busy,
    input logic                 xfer_done,
    input logic                 xfer_rejected,
    input logic [ STATUS_W-1:0] xfer_status
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SLAVE SIDE: responses hold until taken
  assert property (s_fw_bvalid && !s_fw_bready |=> s_fw_bvalid);
  assert property (s_fw_rvalid && !s_fw_rready |=> s_fw_rvalid && $stable(s_fw_rdata));

  // MASTER SIDE: requests hold with their payload until taken
  assert property (fwcpl_valid && !fwcpl_ready |=> fwcpl_valid && $stable(fwcpl_ctx));
  assert property (fwxfer_valid && !fwxfer_ready |=> fwxfer_valid && $stable(fwxfer_ctx));
  assert property (qcfg_valid && !qcfg_ready |=> qcfg_valid && $stable(
      qcfg_qid
  ) && $stable(
      qcfg_op
  ));
  assert property (win_valid && !win_ready |=> win_valid && $stable(win_we));

  // QUEUES
  assert property (mbox_count <= 16'd64);
  assert property (evt_count <= 16'd16);
  assert property (errlog_count <= 5'd16);

  // The asynchronous event DW0 names a pending source, and only then
  assert property ((aen_pending == '0) == (aen_dw0 == '0));
  assert property (mbox_valid && mbox_ready |-> mbox_count < 16'd64);

  // CLEAR
  // Nothing is offered to or taken from the other units while this one is cleared, and a post
  // made then is rejected as stale and keeps that result through the rest of the clear
  logic clear_begin;
  logic post_dropped;

  assign clear_begin  = clear_next && !unit_clear;
  assign post_dropped = clear_begin || write_dropped;

  assert property (unit_clear |-> !fwcpl_valid && !fwxfer_valid && !qcfg_valid && !mbox_ready);
  assert property (cpl_post && unit_clear && !fwcpl_valid && !write_dropped |=>
                   cpl_result == 3'b010);
  assert property (unit_clear && !cpl_post |=> $stable(cpl_result));
  assert property (xfer_start && unit_clear && !xfer_busy && !write_dropped |=>
                   xfer_rejected && !xfer_busy);
  assert property (unit_clear && !xfer_start |=> $stable(xfer_rejected));

  // A post made in the clear is rejected when it lands after it, too
  assert property (cpl_post && write_clear && !post_dropped && !fwcpl_valid |=>
                   cpl_result == 3'b010);
  assert property (xfer_start && write_clear && !post_dropped && !xfer_busy |=> xfer_rejected);

  // Both results are at reset after the first cycle of the announcement, whatever else it held
  assert property (clear_begin |=> cpl_result == '0 && !xfer_done && !xfer_rejected &&
                   xfer_status == STATUS_OK);

  // A post made before the clear but written from its first cycle on is dropped, with no
  // request, no stale rejection and the results left at reset
  assert property ((cpl_post || xfer_start) && post_dropped |-> !stale_valid);
  assert property (cpl_post && post_dropped |=> !fwcpl_valid && cpl_result == '0);
  assert property (xfer_start && post_dropped |=> !fwxfer_valid && !xfer_busy && !xfer_done &&
                   !xfer_rejected && xfer_status == STATUS_OK);

  // The admin load ends with exactly one done pulse
  assert property (admin_load_done |=> !admin_load_done);

endmodule
