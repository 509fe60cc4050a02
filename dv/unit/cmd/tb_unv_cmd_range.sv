// Random and boundary SLBAs through the range stages, against the sum and the namespace size.
module tb_unv_cmd_range;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic s1_take;
  unv_cmd_dec_t s1;
  logic s2_valid;
  logic s2_move;
  unv_cand_t s2_cand;
  logic s3_valid;
  unv_cmd_dec_t s3;
  unv_status_t s3_status;
  logic [LBA_W-1:0] s3_elba;
  unv_cand_t s3_cand;

  unv_cmd_range dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .s1_take     (s1_take),
      .s1          (s1),
      .s1_cand     ('0),
      .s2_valid    (s2_valid),
      .s2_move     (s2_move),
      .s2_cand     (s2_cand),
      .slot_mark   ('0),
      .slot_finish ('0),
      .slot_sqid   ('0),
      .s3_valid    (s3_valid),
      .s3          (s3),
      .s3_status   (s3_status),
      .s3_elba     (s3_elba),
      .s3_cand     (s3_cand),
      .issue_accept(1'b1),
      .grant_s3    (1'b1)
  );

  int errors;
  int checks;
  unv_cmd_dec_t sent[$];

  // High words that stress every carry out of the low word and of the 16-bit halves
  function automatic logic [63:0] pick_slba();
    logic [31:0] high;
    logic [31:0] low;
    unique case ($urandom_range(0, 5))
      0: high = 32'hFFFF_FFFF;
      1: high = {16'($urandom), 16'hFFFF};
      2: high = {16'hFFFF, 16'($urandom)};
      3: high = 32'h0000_FFFF;
      4: high = 32'($urandom_range(0, 3));
      default: high = $urandom;
    endcase
    low = ($urandom_range(0, 1) == 0) ? (32'hFFFF_FFFF - 32'($urandom_range(0, 300))) : $urandom;
    return {high, low};
  endfunction

  always @(posedge clk) begin
    if (rst_n && s3_valid) begin
      logic [64:0] sum;
      logic expect_range;
      unv_cmd_dec_t record;
      record = sent.pop_front();
      sum = {1'b0, record.slba} + 65'(record.nlb);
      expect_range = sum[64] || (sum[63:0] >= {1'b0, record.nsze});
      checks++;
      if (s3_elba != sum[63:0] || (s3_status == mk_status(SCT_GENERIC, SC_LBA_RANGE)) != expect_range) begin
        errors++;
        $error("SLBA %h NLB %0d NSZE %h: elba %h, range error %b", record.slba, record.nlb,
               record.nsze, s3_elba, s3_status != STATUS_OK);
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    s1_take = 1'b0;
    s1 = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 20000; i++) begin
      @(negedge clk);
      s1_take = 1'b0;
      if (!s2_valid || s2_move) begin
        s1 = '0;
        s1.slba = pick_slba();
        s1.nlb = NLB_W'($urandom_range(0, 255));
        s1.range_check = 1'b1;
        s1.nsze = ($urandom_range(0, 1) == 0) ? (s1.slba + 64'($urandom_range(0, 300)))
                                               : {$urandom, $urandom};
        s1_take = 1'b1;
        sent.push_back(s1);
      end
    end
    @(negedge clk);
    s1_take = 1'b0;
    repeat (5) @(posedge clk);
    $display("range: %0d checks", checks);
    if (errors == 0 && checks > 10000) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
