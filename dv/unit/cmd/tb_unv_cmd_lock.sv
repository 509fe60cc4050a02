// Random test of the fused-pair lock table and write epochs against a reference model.
module tb_unv_cmd_lock;
  import unv_pkg::*;
  import unv_cmd_pkg::*;

  localparam int unsigned NumCtx = 64;
  localparam int unsigned DoneDelay = 2;  // completion to counter update

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic clear;
  logic query_load;
  logic [NSID_W-1:0] query_nsid;
  logic [LBA_W-1:0] query_slba;
  logic [LBA_W-1:0] query_elba;
  logic overlap;
  logic entry_free;
  logic take;
  logic [NSID_W-1:0] take_nsid;
  logic [LBA_W-1:0] take_slba;
  logic [LBA_W-1:0] take_elba;
  logic cancel;
  logic bind_valid;
  logic [CTX_W-1:0] bind_ctx;
  logic drained;
  logic issue_valid;
  logic [CTX_W-1:0] issue_ctx;
  logic issue_counted;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;

  unv_cmd_lock #(
      .NUM_CTX(NumCtx)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .query_load   (query_load),
      .query_nsid   (query_nsid),
      .query_slba   (query_slba),
      .query_elba   (query_elba),
      .overlap      (overlap),
      .entry_free   (entry_free),
      .take         (take),
      .take_nsid    (take_nsid),
      .take_slba    (take_slba),
      .take_elba    (take_elba),
      .cancel       (cancel),
      .bind_valid   (bind_valid),
      .bind_ctx     (bind_ctx),
      .drained      (drained),
      .issue_valid  (issue_valid),
      .issue_ctx    (issue_ctx),
      .issue_counted(issue_counted),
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
  } cmd_t;

  lock_t locks[$];
  cmd_t inflight[$];
  int query_ids[$];  // entries present when the query was loaded
  logic [31:0] q_nsid;
  logic [63:0] q_slba;
  logic [63:0] q_elba;
  bit query_live;
  int last_take;
  int next_id;
  int cycle;
  int errors;
  int checks;
  int takes;
  int overlaps_seen;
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

  // Writes issued at or before the last take that the counters have not yet seen complete,
  // and any counted write issued in the previous cycle, which is counted a cycle late
  function automatic bit model_drained();
    foreach (inflight[i]) begin
      if (inflight[i].counted && inflight[i].issued == cycle - 1) return 1'b0;
    end
    foreach (inflight[i]) begin
      if (inflight[i].counted && inflight[i].issued <= last_take
          && (inflight[i].done < 0 || cycle - inflight[i].done < DoneDelay)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Ranges drawn from a small space so that they meet often, some across the 32-bit boundary
  task automatic random_range(output logic [31:0] nsid, output logic [63:0] slba,
                              output logic [63:0] elba);
    logic [63:0] base;
    nsid = 32'($urandom_range(1, 2));
    base = ($urandom_range(0, 3) == 0) ? 64'h0000_0000_FFFF_FFF0 : 64'h0;
    slba = base + 64'($urandom_range(0, 60));
    elba = slba + 64'($urandom_range(0, 12));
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

  // STIMULUS AND CHECKS
  initial begin
    int max_cycles;
    int pending_bind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    {query_load, take, cancel, bind_valid, issue_valid, done_valid, release_valid} = '0;
    {query_nsid, query_slba, query_elba, take_nsid, take_slba, take_elba} = '0;
    {bind_ctx, issue_ctx, issue_counted, done_ctx, release_ctx} = '0;
    last_take = -1;
    pending_bind = -1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (cycle = 0; cycle < max_cycles; cycle++) begin
      @(negedge clk);
      {query_load, take, cancel, bind_valid, issue_valid, done_valid, release_valid} = '0;

      // Outputs of the previous edge against the model
      check(entry_free == (locks.size() < LOCK_ENTRIES), "entry_free differs");
      check(drained == model_drained(), $sformatf("drained %b differs", drained));
      if (query_live) begin
        check(overlap == model_overlap(), $sformatf("overlap %b differs", overlap));
        if (overlap) overlaps_seen++;
      end

      // A new query now and then
      if ($urandom_range(0, 3) == 0) begin
        random_range(q_nsid, q_slba, q_elba);
        query_load = 1'b1;
        query_nsid = q_nsid;
        query_slba = q_slba;
        query_elba = q_elba;
      end

      // A pair takes an entry only once the last one has drained, and never with a query
      if (!query_load && pending_bind < 0 && locks.size() < LOCK_ENTRIES && drained
          && $urandom_range(0, 3) == 0) begin
        lock_t entry;
        random_range(entry.nsid, entry.slba, entry.elba);
        entry.id = next_id++;
        entry.bound = 1'b0;
        take = 1'b1;
        take_nsid = entry.nsid;
        take_slba = entry.slba;
        take_elba = entry.elba;
        locks.push_back(entry);
        last_take = cycle;
        pending_bind = entry.id;
        takes++;
      end else if (pending_bind >= 0 && $urandom_range(0, 2) == 0) begin
        // Either the Write reaches its hold, or the pair breaks
        automatic int c = free_ctx();
        foreach (locks[i]) begin
          if (locks[i].id == pending_bind) begin
            if ($urandom_range(0, 4) == 0 || c < 0) begin
              cancel = 1'b1;
              locks.delete(i);
            end else begin
              bind_valid = 1'b1;
              bind_ctx = 10'(c);
              ctx_busy[c] = 1'b1;
              locks[i].bound = 1'b1;
              locks[i].ctx = 10'(c);
            end
            break;
          end
        end
        pending_bind = -1;
      end

      // Commands issued to the FTL
      if (!bind_valid && $urandom_range(0, 5) == 0) begin
        automatic int c = free_ctx();
        if (c >= 0) begin
          cmd_t command;
          command.ctx = 10'(c);
          command.issued = cycle;
          command.done = -1;
          command.counted = ($urandom_range(0, 2) != 0);
          issue_valid = 1'b1;
          issue_ctx = 10'(c);
          issue_counted = command.counted;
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
          if (locks[i].bound && !(bind_valid && locks[i].ctx == bind_ctx)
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
          if (!(take && locks[i].id == pending_bind)) query_ids.push_back(locks[i].id);
        end
        query_live = 1'b1;
      end

      @(posedge clk);
    end

    $display("lock: %0d checks, %0d takes, %0d overlaps seen", checks, takes, overlaps_seen);
    if (errors == 0 && takes > 50 && overlaps_seen > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
