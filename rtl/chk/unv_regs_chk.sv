// Assertions on the BAR0 slave, its unit transfers and the reset sequencer.
module unv_regs_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   wlast,
    input logic                   w_last,
    input logic                   bvalid,
    input logic                   bready,
    input logic [  BAR0_ID_W-1:0] bid,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   rlast,
    input logic [  BAR0_ID_W-1:0] rid,
    input logic [BAR0_DATA_W-1:0] rdata,
    input logic                   db_valid,
    input logic                   db_ready,
    input logic [      QID_W-1:0] db_qid,
    input logic                   db_is_cq,
    input logic [      QSZ_W-1:0] db_value,
    input logic                   mx_valid,
    input logic                   mx_ready,
    input logic                   mx_write,
    input logic [           11:0] mx_offset,
    input logic [BAR0_DATA_W-1:0] mx_wdata,
    input logic                   mx_rsp_valid,
    input logic                   run,
    input logic                   quiesce,
    input logic                   clear,           // the announcement, a cycle ahead of the units
    input logic                   unit_clear,      // this unit's own clear
    input logic                   clear_start,
    input logic                   clear_func,
    input logic                   clear_flr,
    input logic                   clear_nssr,
    input logic [      GEN_W-1:0] gen,
    input logic                   admin_load,
    input logic [           31:0] csts,
    input logic                   dma_busy,
    input logic                   pi_busy,
    input logic                   ftl_discard,
    input logic                   ftl_abort_req,
    input logic                   ftl_abort_ack,
    input logic                   ep_flr_done,
    input logic                   ep_subsys_reset
);

  localparam int unsigned ClearCycles = NUM_CTX + 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BAR0 RESPONSES
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable(bid))
  else $error("BAR0 B response dropped before it was taken");

  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rlast}))
  else $error("BAR0 R beat changed before it was taken");

  // The top gates the readies with rst_n, so a cycle of rst_n takes no burst
  a_one_write_burst :
  assert property (awvalid && awready && rst_n |=> !awready)
  else $error("second write burst accepted before the first ended");

  a_one_read_burst :
  assert property (arvalid && arready && rst_n |=> !arready)
  else $error("second read burst accepted before the first ended");

  a_wlast_agrees :
  assert property (wvalid && wready |-> (wlast == w_last))
  else $error("BAR0 WLAST disagrees with AWLEN");

  a_no_doorbell_from_clear :
  assert property ($rose(db_valid) |-> !$past(clear))
  else $error("doorbell written during clear was passed on");

  a_no_doorbell_in_clear :
  assert property (unit_clear |-> !db_valid)
  else $error("doorbell offered while the units are cleared");

  // UNIT TRANSFERS
  a_db_hold :
  assert property (db_valid && !db_ready |=> db_valid && $stable({db_qid, db_is_cq, db_value}))
  else $error("doorbell transfer changed before it was taken");

  a_mx_hold :
  assert property (mx_valid && !mx_ready |=> mx_valid && $stable({mx_write, mx_offset, mx_wdata}))
  else $error("MSI-X request changed before it was taken");

  a_mx_aligned :
  assert property (mx_valid |-> mx_offset[2:0] == 3'b000)
  else $error("MSI-X request not 8-byte aligned");

  // One MSI-X read is outstanding at most, so a response needs an accepted read
  logic mx_read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mx_read_open <= 1'b0;
    end else if (mx_valid && mx_ready && !mx_write) begin
      mx_read_open <= 1'b1;
    end else if (mx_rsp_valid) begin
      mx_read_open <= 1'b0;
    end
  end

  a_mx_rsp_expected :
  assert property (mx_rsp_valid |-> mx_read_open)
  else $error("MSI-X response without a read");

  a_mx_one_read :
  assert property (mx_valid && !mx_write |-> !mx_read_open)
  else $error("second MSI-X read issued before the first was answered");

  // SEQUENCER
  // A change made by rst_n itself is seen in the first cycle after a one-cycle rst_n, so the
  // checks of what a clear may change skip that cycle.
  a_run_ready :
  assert property (run |-> csts[CSTS_RDY] && !quiesce && !clear)
  else $error("run without RDY, or during a drain");

  a_clear_length :
  assert property ($rose(clear) |-> clear [* ClearCycles])
  else $error("clear shorter than NUM_CTX + 64 cycles");

  a_clear_after_abort :
  assert property ($rose(clear) && $past(rst_n) |-> $past(ftl_abort_req && ftl_abort_ack))
  else $error("clear started before the FTL abort was acknowledged");

  a_abort_after_idle :
  assert property ($rose(ftl_abort_req) && $past(rst_n) |-> $past(!dma_busy && !pi_busy && quiesce))
  else $error("FTL abort requested before the host side was idle");

  a_abort_hold :
  assert property (ftl_abort_req && !ftl_abort_ack |=> ftl_abort_req)
  else $error("FTL abort request dropped before its acknowledge");

  a_discard_with_abort :
  assert property (ftl_discard == ftl_abort_req)
  else $error("ftl_discard does not follow the abort request");

  a_clear_quiesced :
  assert property (clear |-> quiesce && !run)
  else $error("clear without quiesce");

  a_func_in_clear :
  assert property (clear_func |-> clear)
  else $error("clear_func outside clear");

  a_cause_in_func_clear :
  assert property (clear_flr || clear_nssr |-> clear_func)
  else $error("reset cause outside a function clear");

  a_rdy_falls_after_clear :
  assert property ($fell(csts[CSTS_RDY]) && $past(rst_n) |-> $past(clear, 2) && !$past(clear))
  else $error("RDY fell outside the first cycle after a clear");

  a_gen_steps_on_announcement :
  assert property (!$stable(gen) && $past(rst_n) |-> clear_start)
  else $error("reset generation changed outside the announcement of a clear");

  a_gen_steps_each_clear :
  assert property (clear_start && $past(rst_n) |-> !$stable(gen))
  else $error("a clear was announced without a new reset generation");

  a_flr_done_after_clear :
  assert property (ep_flr_done |-> $past(clear, 2) && !$past(clear))
  else $error("FLR done outside the first cycle after a clear");

  a_pulses :
  assert property ((ep_flr_done |=> !ep_flr_done) and (admin_load |=> !admin_load) and
                   (ep_subsys_reset |=> !ep_subsys_reset))
  else $error("a pulse output stayed high");

  a_shst_valid :
  assert property (csts[CSTS_SHST_LSB+:2] != 2'b11)
  else $error("reserved SHST value");

endmodule
