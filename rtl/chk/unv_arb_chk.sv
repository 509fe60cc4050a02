// Grant handshake and masking checks of the arbiter.
module unv_arb_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned LAND_SQES = 128,
    parameter int unsigned TagCntW = 6,
    parameter int unsigned LandCntW = 8,
    parameter int unsigned CtxCntW = 11
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic run,
    input logic quiesce,
    input logic shutdown,
    input logic grant_valid,
    input logic grant_ready,
    input logic [QID_W-1:0] grant_qid,
    input logic grant_reserve,
    input logic done_valid,
    input logic [QID_W-1:0] done_qid,
    input logic load_grant,
    input logic [QID_W-1:0] win_qid,
    input logic sq0_wins,
    input logic weighted,  // a grant loaded outside the admin and urgent classes
    input logic [6:0] win_size,
    input logic [6:0] grant_count,
    input logic [TagCntW-1:0] tags_free,
    input logic [LandCntW-1:0] land_free,
    input logic [CtxCntW-1:0] ctx_free
);

  localparam int unsigned MaxBurst = 64;
  localparam int unsigned LandReserve = (LAND_SQES >= 2 * MaxBurst) ? MaxBurst : LAND_SQES / 2;
  localparam int unsigned TagReserve = (NUM_TAGS >= 8) ? 2 : 1;
  localparam int unsigned CtxReserveAdmin = (NUM_CTX >= 128) ? NUM_CTX / 64 : 1;
  localparam int unsigned CtxReserveAll = CtxReserveAdmin + ((NUM_CTX >= 32) ? NUM_CTX / 16 : 1);

  logic active;
  assign active = rst_n && !clear;

  // Grants accepted and not yet answered by done
  logic [NQ-1:0] open_grant;

  always_ff @(posedge clk) begin
    if (!active) begin
      open_grant <= '0;
    end else begin
      if (done_valid && int'(done_qid) < NQ) begin
        open_grant[done_qid] <= 1'b0;
      end
      if (grant_valid && grant_ready && int'(grant_qid) < NQ) begin
        open_grant[grant_qid] <= 1'b1;
      end
    end
  end

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!active)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant_qid
  ) && $stable(
      grant_reserve
  ))
  else $error("grant dropped or changed before it was taken");

  a_grant_range :
  assert property (@(posedge clk) disable iff (!active) grant_valid |-> int'(grant_qid) < NQ)
  else $error("grant names SQ %0d, past the last queue", grant_qid);

  // The room check takes the SQ 0 flag of the winner stage instead of the winner itself
  a_sq0_flag :
  assert property (@(posedge clk) disable iff (!active) load_grant |-> sq0_wins == (win_qid == '0))
  else $error("SQ 0 flag %0b for winner SQ %0d", sq0_wins, win_qid);

  a_no_second_grant :
  assert property (@(posedge clk) disable iff (!active)
      grant_valid && grant_ready |-> !open_grant[grant_qid])
  else $error("SQ %0d granted again before its fetch head was visible", grant_qid);

  a_done_for_grant :
  assert property (@(posedge clk) disable iff (!active) done_valid |-> open_grant[done_qid])
  else $error("done for SQ %0d without an open grant", done_qid);

  // A grant is loaded only while the controller runs without a drain or shutdown, and
  // every grant is a new rise of valid
  a_grant_only_running :
  assert property (@(posedge clk) disable iff (!active) $rose(
      grant_valid
  ) |-> $past(
      run && !quiesce && !shutdown
  ))
  else $error("grant raised while arbitration was stopped");

  // FETCH RESOURCES
  // A grant is debited in the cycle it is loaded, from counts that returns never push past
  // the pools.
  a_pools :
  assert property (@(posedge clk) disable iff (!active)
      int'(tags_free) <= NUM_TAGS && int'(land_free) <= LAND_SQES && int'(ctx_free) <= NUM_CTX)
  else
    $error(
        "free counts %0d tags, %0d SQEs, %0d contexts exceed the pools",
        tags_free,
        land_free,
        ctx_free
    );

  a_grant_fits :
  assert property (@(posedge clk) disable iff (!active)
      load_grant |-> win_size != '0 && int'(win_size) <= MaxBurst && tags_free != '0 &&
          int'(win_size) <= int'(land_free) && int'(win_size) <= int'(ctx_free))
  else
    $error(
        "grant of %0d SQEs with %0d tags, %0d SQEs, %0d contexts free",
        win_size,
        tags_free,
        land_free,
        ctx_free
    );

  a_weighted_reserve :
  assert property (@(posedge clk) disable iff (!active)
      weighted |-> int'(tags_free) > TagReserve
          && int'(land_free) >= LandReserve + int'(win_size)
          && int'(ctx_free) >= CtxReserveAll + int'(win_size))
  else
    $error(
        "weighted grant of %0d SQEs takes from the reserve (%0d tags, %0d SQEs, %0d contexts free)",
        win_size,
        tags_free,
        land_free,
        ctx_free
    );

  a_count_held :
  assert property (@(posedge clk) disable iff (!active) grant_valid && !grant_ready |=> $stable(
      grant_count
  ))
  else $error("grant size changed before the grant was taken");

  a_grant_after_gap :
  assert property (@(posedge clk) disable iff (!active) grant_valid && grant_ready |=> !grant_valid)
  else $error("a new grant was loaded in the cycle the previous one was taken");

endmodule
