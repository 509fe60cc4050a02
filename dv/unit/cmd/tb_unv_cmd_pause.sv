// Read pause list with a slow FTL: resumes go out ahead of pauses queued before them.
module tb_unv_cmd_pause;
  import unv_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                   open_valid;
  logic     [  CTX_W-1:0] open_ctx;
  logic     [CHUNK_W-1:0] open_chunk;
  logic                   issued_valid;
  logic     [CHUNK_W-1:0] issued_chunk;
  logic                   free_valid;
  unv_dir_e               free_dir;
  logic     [CHUNK_W-1:0] free_chunk;
  logic                   pause_valid;
  logic                   pause_ready;
  logic     [  CTX_W-1:0] pause_tag;
  logic                   pause_on;

  // A quota of 2 gives a cap of one unit, so every opened packet pauses its tag
  unv_cmd_pause dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (1'b0),
      .ftl_discard       (1'b0),
      .rd_quota          ((CHUNK_W + 1)'(2)),
      .open_valid        (open_valid),
      .open_ctx          (open_ctx),
      .open_chunk        (open_chunk),
      .issued_valid      (issued_valid),
      .issued_chunk      (issued_chunk),
      .free_valid        (free_valid),
      .free_dir          (free_dir),
      .free_chunk        (free_chunk),
      .ftl_rd_pause_valid(pause_valid),
      .ftl_rd_pause_ready(pause_ready),
      .ftl_rd_pause_tag  (pause_tag),
      .ftl_rd_pause_on   (pause_on)
  );

  int errors;
  int taken;
  logic paused[int];

  // WATCHDOG
  longint unsigned max_cycles;
  longint unsigned cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("TEST FAILED (watchdog after %0d cycles)", cycles);
      $fatal(1);
    end
  end

  // MESSAGES TAKEN
  // A pause goes only to a running tag and a resume only to a paused one
  always @(posedge clk) begin
    if (rst_n && pause_valid && pause_ready) begin
      taken++;
      if (paused.exists(pause_tag) && paused[pause_tag] == pause_on) begin
        errors++;
        $error("tag %0d sent %s twice", pause_tag, pause_on ? "a pause" : "a resume");
      end
      paused[pause_tag] = pause_on;
    end
  end

  // STIMULUS
  task automatic open_unit(input int tag, input int chunk);
    @(negedge clk);
    open_valid = 1'b1;
    open_ctx   = CTX_W'(tag);
    open_chunk = CHUNK_W'(chunk);
    @(negedge clk);
    open_valid = 1'b0;
  endtask

  task automatic issue_unit(input int chunk);
    @(negedge clk);
    issued_valid = 1'b1;
    issued_chunk = CHUNK_W'(chunk);
    @(negedge clk);
    issued_valid = 1'b0;
  endtask

  task automatic free_unit(input int chunk);
    @(negedge clk);
    free_valid = 1'b1;
    free_dir   = DIR_C2H;
    free_chunk = CHUNK_W'(chunk);
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (8) @(negedge clk);
  endtask

  // Waits for the offer, checks it and takes it after a stall of its own
  task automatic expect_message(input int tag, input logic on, input int stall);
    int waited;
    waited = 0;
    while (!pause_valid && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (!pause_valid) begin
      errors++;
      $error("no message offered, expected %s of tag %0d", on ? "the pause" : "the resume", tag);
      return;
    end
    if (int'(pause_tag) != tag || pause_on != on) begin
      errors++;
      $error("offered %s of tag %0d, expected %s of tag %0d", pause_on ? "the pause" : "the resume",
             pause_tag, on ? "the pause" : "the resume", tag);
    end
    repeat (stall) @(negedge clk);
    pause_ready = 1'b1;
    @(negedge clk);
    pause_ready = 1'b0;
  endtask

  task automatic expect_quiet();
    repeat (20) begin
      @(negedge clk);
      if (pause_valid) begin
        errors++;
        $error("unexpected %s of tag %0d", pause_on ? "pause" : "resume", pause_tag);
        return;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    cycles = 0;
    rst_n = 1'b0;
    open_valid = 1'b0;
    open_ctx = '0;
    open_chunk = '0;
    issued_valid = 1'b0;
    issued_chunk = '0;
    free_valid = 1'b0;
    free_dir = DIR_H2C;
    free_chunk = '0;
    pause_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    settle();

    // The pause of tag 3 waits at the port while tag 2's pause queues and tag 3's unit ends
    open_unit(3, 0);
    settle();
    open_unit(2, 1);
    settle();
    issue_unit(0);
    settle();
    expect_message(3, 1'b1, 0);
    expect_message(3, 1'b0, 0);
    expect_message(2, 1'b1, 0);
    expect_quiet();

    // Three pauses queued behind a pause whose unit is freed, the FTL slow on each
    open_unit(5, 2);
    settle();
    open_unit(6, 3);
    open_unit(7, 4);
    settle();
    free_unit(2);
    settle();
    expect_message(5, 1'b1, 40);
    expect_message(5, 1'b0, 40);
    expect_message(6, 1'b1, 3);
    expect_message(7, 1'b1, 3);
    expect_quiet();

    // Every unit ends, so every paused tag resumes, lowest entry first
    issue_unit(1);
    issue_unit(3);
    issue_unit(4);
    settle();
    expect_message(2, 1'b0, 5);
    expect_message(6, 1'b0, 5);
    expect_message(7, 1'b0, 5);
    expect_quiet();

    $display("pause: %0d messages taken", taken);
    if (errors == 0 && taken == 10) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors, %0d messages)", errors, taken);
      $fatal(1);
    end
    $finish;
  end

endmodule
