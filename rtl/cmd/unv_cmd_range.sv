// Second and third decode stages: SLBA plus NLB against the namespace size.
module unv_cmd_range
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // First stage
    input  logic         s1_take,
    input  unv_cmd_dec_t s1,
    input  unv_cand_t    s1_cand,
    output logic         s2_valid,
    output logic         s2_move,
    output unv_cand_t    s2_cand,

    // Abort slots
    input unv_cand_t                              slot_mark,
    input unv_cand_t                              slot_finish,
    input logic      [ABORT_SLOTS-1:0][QID_W-1:0] slot_sqid,

    // Issue stage
    output logic                     s3_valid,
    output unv_cmd_dec_t             s3,
    output unv_status_t              s3_status,
    output logic         [LBA_W-1:0] s3_elba,
    output unv_cand_t                s3_cand,
    input  logic                     issue_accept,
    input  logic                     grant_s3
);

  unv_cmd_dec_t s2;
  logic [32:0] s2_sum_lo;
  logic [16:0] s2_inc_low;  // SLBA bits 47:32 plus one
  logic [16:0] s2_inc_high;  // SLBA bits 63:48 plus one
  logic [32:0] s3_sum_hi;
  logic [31:0] s3_sum_lo;
  logic s3_lo_ge;
  logic s3_out_of_range;
  logic s3_fail;
  logic s3_move;
  logic first_failed;  // the last Compare of a pair failed in decode

  // RANGE AND FUSED OUTCOME
  assign s3_out_of_range = s3.range_check && (s3_sum_hi[32]
      || (s3_sum_hi[31:0] > s3.nsze[63:32])
      || ((s3_sum_hi[31:0] == s3.nsze[63:32]) && s3_lo_ge));

  always_comb begin
    s3_status = s3.status;
    if (s3.status == STATUS_OK && s3_out_of_range) begin
      s3_status = mk_status(SCT_GENERIC, SC_LBA_RANGE);
    end
    if (s3_status == STATUS_OK && s3.fuse == FUSE_SECOND && first_failed) begin
      s3_status = mk_status(SCT_GENERIC, SC_FUSED_FAILED);
    end
  end

  assign s3_fail = (s3_status != STATUS_OK);
  assign s3_move = s3_valid && (s3_fail ? grant_s3 : issue_accept);
  assign s2_move = s2_valid && (!s3_valid || s3_move);
  assign s3_elba = {s3_sum_hi[31:0], s3_sum_lo};

  // STAGE CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s2_cand <= '0;
      s3_cand <= '0;
      first_failed <= 1'b0;
    end else begin
      if (s1_take) begin
        s2_valid <= 1'b1;
      end else if (s2_move) begin
        s2_valid <= 1'b0;
      end
      if (s2_move) begin
        s3_valid <= 1'b1;
      end else if (s3_move) begin
        s3_valid <= 1'b0;
      end
      s2_cand <= s1_take ? cand_update(
          s1_cand, s1.sqid, slot_mark, slot_finish, slot_sqid
      ) : cand_update(
          s2_cand, s2.sqid, slot_mark, slot_finish, slot_sqid
      );
      s3_cand <= s2_move ? cand_update(
          s2_cand, s2.sqid, slot_mark, slot_finish, slot_sqid
      ) : cand_update(
          s3_cand, s3.sqid, slot_mark, slot_finish, slot_sqid
      );
      if (s3_move && s3.fuse == FUSE_FIRST) begin
        first_failed <= s3_fail;
      end
    end
  end

  // STAGE RECORDS AND SUMS
  always_ff @(posedge clk) begin
    if (s1_take) begin
      s2 <= s1;
      s2_sum_lo <= {1'b0, s1.slba[31:0]} + 33'(s1.nlb);
      s2_inc_low <= {1'b0, s1.slba[47:32]} + 17'd1;
      s2_inc_high <= {1'b0, s1.slba[63:48]} + 17'd1;
    end
    if (s2_move) begin
      s3 <= s2;
      // The high word's carry comes from halves incremented a stage early, which keeps a
      // 32-bit carry chain out of this stage
      if (!s2_sum_lo[32]) begin
        s3_sum_hi <= {1'b0, s2.slba[63:32]};
      end else if (!s2_inc_low[16]) begin
        s3_sum_hi <= {1'b0, s2.slba[63:48], s2_inc_low[15:0]};
      end else begin
        s3_sum_hi <= {s2_inc_high, 16'h0000};
      end
      s3_sum_lo <= s2_sum_lo[31:0];
      s3_lo_ge  <= (s2_sum_lo[31:0] >= s2.nsze[31:0]);
    end
  end

endmodule
