// Random test of the fused-pair lock table and write epochs against a reference model.
module tb_unv_cmd_lock;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  localparam int unsigned NumCtx = 64;
  localparam int unsigned DoneDelay = 2;  // completion to counter update
  localparam int unsigned Buckets = LOCK_BUCKETS;
  localparam int unsigned RegionShift = LOCK_REGION_SHIFT;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic clear;
  logic query_load;
  logic [NSID_W-1:0] query_nsid;
  logic [LBA_W-1:0] query_slba;
  logic [LBA_W-1:0] query_elba;
  logic [NLB_W-1:0] query_nlb;
  logic overlap;
  logic [LOCK_ENTRIES-1:0] hits;
  logic [Buckets-1:0] query_mask;
  logic entry_free;
  logic take;
  logic [NSID_W-1:0] take_nsid;
  logic [LBA_W-1:0] take_slba;
  logic [LBA_W-1:0] take_elba;
  logic [Buckets-1:0] take_mask;
  logic [CTX_W-1:0] take_write_ctx;
  logic [LOCK_ENTRIES-1:0] take_onehot;
  logic [Buckets-1:0] ready;
  logic drained;
  logic [LOCK_ENTRIES-1:0] releases;
  logic issue_valid;
  logic [CTX_W-1:0] issue_ctx;
  logic issue_counted;
  logic [Buckets-1:0] issue_mask;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;

  unv_cmd_lock #(
      .NUM_CTX     (NumCtx),
      .BUCKETS     (Buckets),
      .BUCKET_SHIFT(RegionShift)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .query_load   (query_load),
      .query_nsid   (query_nsid),
      .query_slba   (query_slba),
      .query_elba   (query_elba),
      .query_nlb    (query_nlb),
      .hits         (hits),
      .overlap      (overlap),
      .query_mask   (query_mask),
      .entry_free   (entry_free),
      .take         (take),
      .take_nsid    (take_nsid),
      .take_slba    (take_slba),
      .take_elba    (take_elba),
      .take_mask    (take_mask),
      .take_write_ctx(take_write_ctx),
      .take_onehot  (take_onehot),
      .ready        (ready),
      .drained      (drained),
      .releases     (releases),
      .issue_valid  (issue_valid),
      .issue_ctx    (issue_ctx),
      .issue_counted(issue_counted),
      .issue_mask   (issue_mask),
      .done_valid   (done_valid),
      .done_ctx     (done_ctx),
      .release_valid(release_valid),
      .release_ctx  (release_ctx)
  );

  // REFERENCE MODEL
  typedef struct {
    int          id;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [63:0] elba;
    bit          bound;
    logic [9:0]  ctx;
  } lock_t;

  typedef struct {
    logic [9:0] ctx;
    int         issued;  // cycle
    int         done;  // cycle the FTL completed it, or -1
    bit         counted;
    logic [15:0] mask;
  } cmd_t;

  lock_t locks[$];
  cmd_t inflight[$];
  int query_ids[$];  // entries present when the query was loaded
  logic [31:0] q_nsid;
  logic [63:0] q_slba;
  logic [63:0] q_elba;
  bit query_live;
  bit query_taken;
  int flip[Buckets];  // cycle of the last take in each bucket
  int next_id;
  int cycle;
  int errors;
  int checks;
  int takes;
  int overlaps_seen;
  int waits_seen;
  int directed_waits;
  bit ctx_busy[NumCtx];
  int seed;

  function automatic bit ranges_meet(input logic [31:0] ns_a, input logic [63:0] s_a,
                                     input logic [63:0] e_a, input logic [31:0] ns_b,
                                     input logic [63:0] s_b, input logic [63:0] e_b);
    return (ns_a == ns_b) && !(e_a < s_b) && !(e_b < s_a);
  endfunction

  function automatic bit model_overlap();
    foreach (locks[i]) begin
      foreach (query_ids[j]) begin
        if (query_ids[j] == locks[i].id
            && ranges_meet(q_nsid, q_slba, q_elba, locks[i].nsid, locks[i].slba, locks[i].elba)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Buckets of a range, region by region
  function automatic logic [Buckets-1:0] model_mask(input logic [63:0] slba,
                                                    input logic [63:0] elba);
    logic [Buckets-1:0] mask = '0;
    logic [63:0] region = slba >> RegionShift;
    for (int step = 0; step < Buckets && region <= (elba >> RegionShift); step++) begin
      mask[region%Buckets] = 1'b1;
      region++;
    end
    return mask;
  endfunction

  // Writes in the query's buckets issued at or before the bucket's last take that the
  // counters have not yet seen complete, and any counted write in those buckets issued in
  // the previous cycle, which is counted a cycle late
  function automatic bit model_drained();
    logic [Buckets-1:0] mask = model_mask(q_slba, q_elba);
    foreach (inflight[i]) begin
      if (inflight[i].counted && inflight[i].issued == cycle - 1 && |(inflight[i].mask & mask)) begin
        return 1'b0;
      end
    end
    foreach (inflight[i]) begin
      if (inflight[i].counted && (inflight[i].done < 0 || cycle - inflight[i].done < DoneDelay)) begin
        for (int b = 0; b < Buckets; b++) begin
          if (mask[b] && inflight[i].mask[b] && inflight[i].issued <= flip[b]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Ranges drawn from a small space so that they meet often, some across the 32-bit boundary,
  // a few past the bucket wrap and a few over more regions than there are buckets
  task automatic random_range(output logic [31:0] nsid, output logic [63:0] slba,
                              output logic [63:0] elba);
    logic [63:0] base;
    nsid = 32'($urandom_range(1, 2));
    base = ($urandom_range(0, 3) == 0) ? 64'h0000_0000_FFFF_FFF0 : 64'h0;
    if ($urandom_range(0, 7) == 0) base += 64'(Buckets) << RegionShift;
    slba = base + 64'($urandom_range(0, 60));
    elba = slba + (($urandom_range(0, 31) == 0) ? 64'($urandom_range(0, 700))
                                                 : 64'($urandom_range(0, 12)));
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int free_ctx();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int c = $urandom_range(0, NumCtx - 1);
      if (!ctx_busy[c]) return c;
    end
    return -1;
  endfunction

  // DIRECTED BUCKET CASES
  // A write is left at the FTL, a pair takes an entry, and drained shows whether the pair
  // waits for it. Epochs carry from case to case, and the write completes and the entry is
  // released before the next.
  task automatic bucket_case(input string name, input logic [63:0] write_slba,
                             input int write_nlb, input logic [63:0] pair_slba,
                             input int pair_nlb, input bit expect_wait);
    @(negedge clk);
    issue_valid = 1'b1;
    issue_ctx = 10'd1;
    issue_counted = 1'b1;
    issue_mask = model_mask(write_slba, write_slba + 64'(write_nlb));
    query_load = 1'b1;
    query_nsid = 32'd1;
    query_slba = pair_slba;
    query_elba = pair_slba + 64'(pair_nlb);
    query_nlb = NLB_W'(pair_nlb);
    @(negedge clk);
    {issue_valid, query_load} = '0;
    check(query_mask == model_mask(query_slba, query_elba),
          $sformatf("%s: query mask %h differs", name, query_mask));
    @(negedge clk);
    check(drained, $sformatf("%s: a take would wait before the flip", name));
    take = 1'b1;
    take_nsid = query_nsid;
    take_slba = query_slba;
    take_elba = query_elba;
    take_mask = query_mask;
    take_write_ctx = 10'd2;
    @(negedge clk);
    take = 1'b0;
    repeat (3) @(negedge clk);
    check(drained == !expect_wait, $sformatf("%s: drained %b with the write at the FTL", name,
                                             drained));
    if (!drained) directed_waits++;
    done_valid = 1'b1;
    done_ctx = 10'd1;
    @(negedge clk);
    done_valid = 1'b0;
    repeat (DoneDelay + 1) @(negedge clk);
    check(drained, $sformatf("%s: not drained after the write completed", name));
    release_valid = 1'b1;
    release_ctx = 10'd2;
    #1 check(releases != '0, $sformatf("%s: the Write's release freed no entry", name));
    @(negedge clk);
    release_valid = 1'b0;
    check(entry_free && hits == '0, $sformatf("%s: entry still held after release", name));
  endtask

  task automatic bucket_cases();
    bucket_case("other bucket", 64'd0, 7, 64'd64, 7, 1'b0);
    bucket_case("same bucket, no overlap", 64'd8, 7, 64'd20, 7, 1'b1);
    bucket_case("same bucket past the wrap", 64'd40, 7, 64'd552, 7, 1'b1);
    bucket_case("pair over every bucket", 64'd1000, 7, 64'd0, 599, 1'b1);
    bucket_case("write over two regions", 64'd30, 3, 64'd32, 7, 1'b1);
    bucket_case("overlapping ranges", 64'd100, 7, 64'd104, 7, 1'b1);
    bucket_case("next region", 64'd100, 3, 64'd128, 7, 1'b0);
    check(directed_waits == 5, $sformatf("%0d directed waits, expected 5", directed_waits));
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // STIMULUS AND CHECKS
  initial begin
    int max_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    {query_load, take, issue_valid, done_valid, release_valid} = '0;
    {query_nsid, query_slba, query_elba, query_nlb, take_nsid, take_slba, take_elba} = '0;
    {take_mask, take_write_ctx, issue_ctx, issue_counted, issue_mask, done_ctx, release_ctx} = '0;
    foreach (flip[b]) flip[b] = -1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    bucket_cases();

    for (cycle = 0; cycle < max_cycles; cycle++) begin
      @(negedge clk);
      {query_load, take, issue_valid, done_valid, release_valid} = '0;

      // Outputs of the previous edge against the model
      check(entry_free == (locks.size() < LOCK_ENTRIES), "entry_free differs");
      if (query_live) begin
        check(drained == model_drained(), $sformatf("drained %b differs", drained));
        check(overlap == model_overlap(), $sformatf("overlap %b differs", overlap));
        check(query_mask == model_mask(q_slba, q_elba),
              $sformatf("query mask %h differs", query_mask));
        if (overlap) overlaps_seen++;
        if (!drained) waits_seen++;
      end

      // A new query now and then
      if ($urandom_range(0, 3) == 0) begin
        random_range(q_nsid, q_slba, q_elba);
        query_load = 1'b1;
        query_nsid = q_nsid;
        query_slba = q_slba;
        query_elba = q_elba;
        query_nlb = NLB_W'(q_elba - q_slba);
      end

      // The command of the last query takes an entry as a pair, once drained, and never with
      // a new query. The entry is bound to its Write's context at once.
      if (!query_load && query_live && !query_taken && locks.size() < LOCK_ENTRIES && drained
          && $urandom_range(0, 3) == 0) begin
        automatic int c = free_ctx();
        if (c >= 0) begin
          lock_t entry;
          entry.nsid = q_nsid;
          entry.slba = q_slba;
          entry.elba = q_elba;
          entry.id = next_id++;
          entry.bound = 1'b1;
          entry.ctx = 10'(c);
          ctx_busy[c] = 1'b1;
          take = 1'b1;
          take_nsid = entry.nsid;
          take_slba = entry.slba;
          take_elba = entry.elba;
          take_mask = query_mask;
          take_write_ctx = 10'(c);
          locks.push_back(entry);
          for (int b = 0; b < Buckets; b++) begin
            if (query_mask[b]) flip[b] = cycle;
          end
          query_taken = 1'b1;
          takes++;
        end
      end

      // Commands issued to the FTL
      if (!take && $urandom_range(0, 5) == 0) begin
        automatic int c = free_ctx();
        if (c >= 0) begin
          cmd_t command;
          logic [31:0] nsid;
          logic [63:0] slba;
          logic [63:0] elba;
          command.ctx = 10'(c);
          command.issued = cycle;
          command.done = -1;
          random_range(nsid, slba, elba);
          command.counted = ($urandom_range(0, 2) != 0);
          command.mask = model_mask(slba, elba);
          issue_valid = 1'b1;
          issue_ctx = 10'(c);
          issue_counted = command.counted;
          issue_mask = command.mask;
          ctx_busy[c] = 1'b1;
          inflight.push_back(command);
        end
      end

      // FTL completions, in any order
      if (inflight.size() != 0 && $urandom_range(0, 1) == 0) begin
        automatic int pick = $urandom_range(0, inflight.size() - 1);
        if (inflight[pick].done < 0 && inflight[pick].issued < cycle - 1) begin
          done_valid = 1'b1;
          done_ctx = inflight[pick].ctx;
          inflight[pick].done = cycle;
        end
      end

      // Completion requests release bound entries
      if ($urandom_range(0, 9) == 0) begin
        foreach (locks[i]) begin
          if (locks[i].bound && !(take && locks[i].ctx == take_write_ctx)
              && $urandom_range(0, 1) == 0) begin
            release_valid = 1'b1;
            release_ctx = locks[i].ctx;
            ctx_busy[locks[i].ctx] = 1'b0;
            locks.delete(i);
            break;
          end
        end
      end

      // Retire completed commands once the counters have seen them
      for (int i = inflight.size() - 1; i >= 0; i--) begin
        if (inflight[i].done >= 0 && cycle - inflight[i].done >= DoneDelay + 1) begin
          ctx_busy[inflight[i].ctx] = 1'b0;
          inflight.delete(i);
        end
      end

      // The query sees the entries present at its load, and only those
      if (query_load) begin
        query_ids.delete();
        foreach (locks[i]) begin
          query_ids.push_back(locks[i].id);
        end
        query_live = 1'b1;
        query_taken = 1'b0;
      end

      @(posedge clk);
    end

    $display("lock: %0d checks, %0d takes, %0d overlaps seen, %0d cycles not drained", checks,
             takes, overlaps_seen, waits_seen);
    if (errors == 0 && takes > 50 && overlaps_seen > 50 && waits_seen > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
