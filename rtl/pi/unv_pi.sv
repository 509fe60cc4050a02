// FTL write and read streams with the protection information checks.
module unv_pi
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024,
    parameter bit PI_EN = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           unv_ctrl_if.pi                        ctrl,
           unv_egr_if.pi                         egr,
           unv_ing_if.pi                         ing,
           unv_blkchk_if.pi                      blkchk,
           unv_bufrd_if.src                      egr_rd,
           unv_bufrd_if.src                      egr_pi_rd,
           unv_bufwr_if.src                      ing_wr,
           unv_bufwr_if.src                      ing_pi_wr,
           unv_chunk_if.client                   chunk,
    output logic                                 ftl_wr_tvalid,
    input  logic                                 ftl_wr_tready,
    output logic               [    HDATA_W-1:0] ftl_wr_tdata,
    output logic               [      CTX_W-1:0] ftl_wr_tid,
    output logic               [FTL_TUSER_W-1:0] ftl_wr_tuser,
    output logic                                 ftl_wr_tlast,
    input  logic                                 ftl_rd_tvalid,
    output logic                                 ftl_rd_tready,
    input  logic               [    HDATA_W-1:0] ftl_rd_tdata,
    input  logic               [      CTX_W-1:0] ftl_rd_tid,
    input  logic               [FTL_TUSER_W-1:0] ftl_rd_tuser,
    input  logic                                 ftl_rd_tlast
);

  // OWN CLEAR
  logic unit_clear;
  logic unit_clear_start_unused;
  logic unit_clear_func_unused;

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (unit_clear),
      .clear_start     (unit_clear_start_unused),
      .clear_func      (unit_clear_func_unused)
  );

  // EGRESS
  unv_pi_egr #(
      .PI_EN(PI_EN)
  ) u_egr (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (unit_clear),
      .clear_next   (ctrl.clear_next),
      .quiesce      (ctrl.quiesce),
      .pi_busy      (ctrl.pi_busy),
      .egr          (egr),
      .egr_rd       (egr_rd),
      .egr_pi_rd    (egr_pi_rd),
      .ftl_wr_tvalid(ftl_wr_tvalid),
      .ftl_wr_tready(ftl_wr_tready),
      .ftl_wr_tdata (ftl_wr_tdata),
      .ftl_wr_tid   (ftl_wr_tid),
      .ftl_wr_tuser (ftl_wr_tuser),
      .ftl_wr_tlast (ftl_wr_tlast)
  );

  // INGRESS
  unv_pi_ing #(
      .NUM_CTX(NUM_CTX),
      .PI_EN  (PI_EN)
  ) u_ing (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (unit_clear),
      .clear_next   (ctrl.clear_next),
      .discard_next (ctrl.ftl_discard),
      .ing          (ing),
      .blkchk       (blkchk),
      .ing_wr       (ing_wr),
      .ing_pi_wr    (ing_pi_wr),
      .chunk        (chunk),
      .ftl_rd_tvalid(ftl_rd_tvalid),
      .ftl_rd_tready(ftl_rd_tready),
      .ftl_rd_tdata (ftl_rd_tdata),
      .ftl_rd_tid   (ftl_rd_tid),
      .ftl_rd_tuser (ftl_rd_tuser),
      .ftl_rd_tlast (ftl_rd_tlast)
  );

endmodule
