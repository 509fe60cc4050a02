// Directed cases of the pairing entries at shutdown and on SQ deletion.
module tb_unv_cmd_pair;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  localparam int unsigned NumQ = 9;
  localparam int unsigned Settle = 64;  // cycles after shutdown before a first half may drop

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic clear;
  logic [NumQ-1:0] sq_valid;
  logic shutdown;
  logic fetch_cfs;
  logic fetch_pending;
  logic [1:0] queued_valid;
  logic [1:0][QID_W-1:0] queued_sqid;
  logic [QID_W-1:0] lookup_sqid;
  logic hit;
  logic [CTX_W-1:0] hit_ctx;
  unv_sqe_t hit_sqe;
  logic [ABORT_SLOTS-1:0] hit_cand;
  logic [QID_W-1:0] hit_sqid;
  logic take;
  logic full;
  logic drop;
  logic drop_deleted;
  logic park;
  logic [QID_W-1:0] park_sqid;
  logic [CTX_W-1:0] park_ctx;
  logic [ABORT_SLOTS-1:0] cand_live;
  logic busy;

  unv_cmd_pair #(
      .NQ(NumQ)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .sq_valid    (sq_valid),
      .shutdown    (shutdown),
      .fetch_cfs   (fetch_cfs),
      .fetch_pending(fetch_pending),
      .queued_valid(queued_valid),
      .queued_sqid (queued_sqid),
      .lookup_sqid (lookup_sqid),
      .hit         (hit),
      .hit_ctx     (hit_ctx),
      .hit_sqe     (hit_sqe),
      .hit_cand    (hit_cand),
      .hit_sqid    (hit_sqid),
      .take        (take),
      .full        (full),
      .drop        (drop),
      .drop_deleted(drop_deleted),
      .park        (park),
      .park_sqid   (park_sqid),
      .park_ctx    (park_ctx),
      .park_sqe    ('0),
      .park_cand   ('0),
      .mark        ('0),
      .slot_sqid   ('0),
      .finish      ('0),
      .cand_live   (cand_live),
      .busy        (busy)
  );

  int cycle;
  bit last_deleted;
  int errors;
  int checks;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  task automatic park_first(input int q, input int ctx);
    @(negedge clk);
    park = 1'b1;
    park_sqid = QID_W'(q);
    park_ctx = CTX_W'(ctx);
    @(negedge clk);
    park = 1'b0;
  endtask

  // Cycles until the entry of SQ q is offered as a drop, taking it then; -1 within the limit
  task automatic drop_after(input int q, input int limit, output int waited);
    waited = -1;
    for (int c = 0; c < limit; c++) begin
      #1;
      if (drop) begin
        check(hit_sqid == QID_W'(q), $sformatf("dropped SQ %0d, expected %0d", hit_sqid, q));
        waited = c;
        last_deleted = drop_deleted;
        take = 1'b1;
        @(negedge clk);
        take = 1'b0;
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic restart();
    @(negedge clk);
    clear = 1'b1;
    shutdown = 1'b0;
    fetch_cfs = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    sq_valid = '1;
    fetch_pending = 1'b0;
    queued_valid = '0;
  endtask

  initial begin
    int waited;
    rst_n = 1'b0;
    cycle = 0;
    {clear, shutdown, fetch_cfs, take, park} = '0;
    {park_sqid, park_ctx, lookup_sqid, queued_sqid} = '0;
    sq_valid = '1;
    fetch_pending = 1'b0;
    queued_valid = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Nothing left to deliver: the first half drops once the shutdown has settled
    restart();
    park_first(2, 5);
    repeat (20) @(negedge clk);
    check(!drop, "a first half dropped without a shutdown");
    shutdown = 1'b1;
    drop_after(2, 200, waited);
    check(waited >= Settle && waited <= Settle + 6,
          $sformatf("first half dropped %0d cycles into the shutdown", waited));

    // Its second half still being fetched: the first half waits for it and pairs. The flag
    // falls in the cycle the SQE reaches the intake, a cycle earlier than the fetch unit's.
    restart();
    park_first(3, 6);
    fetch_pending = 1'b1;
    shutdown = 1'b1;
    repeat (300) begin
      #1 check(!drop, "first half dropped while an SQE was still being fetched");
      @(negedge clk);
    end
    fetch_pending = 1'b0;
    queued_valid = 2'b01;
    queued_sqid[0] = QID_W'(3);
    repeat (20) begin
      #1 check(!drop, "first half dropped while its second half sat in the intake");
      @(negedge clk);
    end
    lookup_sqid = QID_W'(3);
    #1 check(hit && hit_ctx == CTX_W'(6), "the second half does not find its first half");
    take = 1'b1;
    @(negedge clk);
    take = 1'b0;
    queued_valid = '0;
    #1 check(!busy, "the paired entry is still held");

    // SQEs still being fetched hold the drop even when they turn out to be of other SQs
    restart();
    park_first(4, 7);
    fetch_pending = 1'b1;
    shutdown = 1'b1;
    repeat (200) begin
      #1 check(!drop, "first half dropped while SQEs were still being fetched");
      @(negedge clk);
    end
    fetch_pending = 1'b0;
    drop_after(4, 20, waited);
    check(waited >= 0, "first half not dropped once every fetched SQE was delivered");

    // After an SQE read error the failed burst is never delivered: without a shutdown the first
    // half still waits, and with one it drops once the shutdown has settled
    restart();
    park_first(7, 9);
    fetch_pending = 1'b1;
    fetch_cfs = 1'b1;
    repeat (100) begin
      #1 check(!drop, "first half dropped after a read error without a shutdown");
      @(negedge clk);
    end
    shutdown = 1'b1;
    drop_after(7, 200, waited);
    check(waited >= Settle && waited <= Settle + 6,
          $sformatf("first half dropped %0d cycles into the shutdown after a read error", waited));
    check(!last_deleted, "drop after a read error marked as a deleted SQ");

    // A deleted SQ drops its first half at once, shutdown or not
    restart();
    park_first(5, 8);
    sq_valid[5] = 1'b0;
    drop_after(5, 10, waited);
    check(waited >= 0 && waited <= 4, "first half of a deleted SQ not dropped");
    check(last_deleted, "drop of a deleted SQ not marked as such");

    $display("pair: %0d checks", checks);
    if (errors == 0 && checks > 500) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
