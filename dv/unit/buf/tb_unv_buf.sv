// Staging buffer against a word-level model: random traffic, merges, quotas and throughput.
module tb_unv_buf;
  import unv_pkg::*;

  localparam int unsigned BufKib = 128;
  localparam int unsigned NumChunks = BufKib / 4;
  localparam int unsigned NumWords = NumChunks * 128;
  localparam int unsigned NumPiWords = NumChunks * 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  unv_ctrl_if ctrl ();
  unv_fwcfg_if fwcfg ();
  unv_bufwr_if land_wr ();
  unv_bufrd_if src_rd ();
  unv_bufrd_if egr_rd ();
  unv_bufwr_if ing_wr ();
  unv_bufrd_if egr_pi_rd ();
  unv_bufwr_if ing_pi_wr ();
  unv_bufwin_if win ();
  unv_chunk_if cmd_chunk ();
  unv_chunk_if pi_chunk ();

  unv_buf #(
      .BUF_KIB(BufKib)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl.unit),
      .fwcfg    (fwcfg.unit),
      .land_wr  (land_wr.buf_),
      .src_rd   (src_rd.buf_),
      .egr_rd   (egr_rd.buf_),
      .ing_wr   (ing_wr.buf_),
      .egr_pi_rd(egr_pi_rd.buf_),
      .ing_pi_wr(ing_pi_wr.buf_),
      .win      (win.buf_),
      .cmd_chunk(cmd_chunk.buf_),
      .pi_chunk (pi_chunk.buf_)
  );

  // CLEAR
  // The unit clears a cycle after the announcement, and from reset until the first edge
  // after rst_n rises
  logic unit_clear;

  always_ff @(posedge clk) begin
    unit_clear <= !rst_n || ctrl.clear_next;
  end

  task automatic announce_clear(int cycles);
    @(negedge clk);
    ctrl.clear_next = 1'b1;
    ctrl.clear_start_next = 1'b1;
    @(negedge clk);
    ctrl.clear_start_next = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    ctrl.clear_next = 1'b0;
  endtask

  // REFERENCE MODEL
  logic [HDATA_W-1:0] model_data [  NumWords];
  logic [HDATA_W-1:0] model_pi   [NumPiWords];
  bit                 known_data [  NumWords];
  bit                 known_pi   [NumPiWords];
  int                 errors = 0;
  int                 checks = 0;

  function automatic logic [HDATA_W-1:0] merge(
      logic [HDATA_W-1:0] old_word, logic [HDATA_W-1:0] new_word, logic [HSTRB_W-1:0] be);
    logic [HDATA_W-1:0] result;
    result = old_word;
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      if (be[lane]) result[lane*8+:8] = new_word[lane*8+:8];
    end
    return result;
  endfunction

  // A partial write into a word never written makes only the written lanes known, so the
  // model keeps whole-word knowledge and skips checks of words that are not fully known.
  function automatic void model_write(bit pi, int addr, logic [HDATA_W-1:0] data,
                                      logic [HSTRB_W-1:0] be);
    if (pi) begin
      model_pi[addr] = merge(model_pi[addr], data, be);
      if (be == '1) known_pi[addr] = 1'b1;
    end else begin
      model_data[addr] = merge(model_data[addr], data, be);
      if (be == '1) known_data[addr] = 1'b1;
    end
  endfunction

  typedef struct {
    bit                 known;
    logic [HDATA_W-1:0] data;
    int                 addr;
    bit                 pi;
  } expect_t;

  function automatic expect_t model_read(bit pi, int addr);
    expect_t item;
    item.pi = pi;
    item.addr = addr;
    item.known = pi ? known_pi[addr] : known_data[addr];
    item.data = pi ? model_pi[addr] : model_data[addr];
    return item;
  endfunction

  expect_t src_expect                                                  [$];
  expect_t egr_expect                                                  [$];
  expect_t egr_pi_expect                                               [$];
  expect_t win_expect                                                  [$];
  int      win_expect_lane                                             [$];

  // TRAFFIC SETTINGS
  int      region_words = 16;  // data words in play, from word 0
  int      region_pi = 4;
  int      write_full_pct = 50;
  int      idle_pct = 30;
  int      pi_pct = 15;
  bit      traffic_on = 1'b0;
  bit      stream_mode = 1'b0;  // consecutive words, valid always high
  int      stream_base                                                 [4];
  bit      stream_on                                                   [4];

  // PORT DRIVERS
  // Requests change after the falling edge; handshakes are sampled at the rising edge.
  bit      land_taken;
  bit      src_taken;
  bit      egr_taken;
  bit      ing_taken;
  bit      win_taken;
  bit      egr_pi_taken;
  bit      ing_pi_taken;
  int      accepted                                                    [7];
  int      accepted_in_stream                                          [4];
  bit      win_enable = 1'b1;
  int      land_next;
  int      src_next;
  int      egr_next;
  int      ing_next;

  function automatic int pick_addr(bit pi);
    return pi ? $urandom_range(region_pi - 1) : $urandom_range(region_words - 1);
  endfunction

  function automatic logic [HDATA_W-1:0] random_word();
    logic [HDATA_W-1:0] word;
    for (int part = 0; part < HDATA_W / 32; part++) word[part*32+:32] = $urandom();
    return word;
  endfunction

  // Landing as at the top level: host read data interleaves between read IDs, so the landing
  // words come from several 16-word runs at once, a run picked at random for each word
  localparam int unsigned LandRuns = 8;
  localparam int unsigned LandRunWords = 16;
  bit land_scatter = 1'b0;
  int land_run_base       [LandRuns];
  int land_run_pos        [LandRuns];

  function automatic int stream_addr(int port);
    int run;
    int addr;
    if (!land_scatter || port != 0) return stream_base[port] + accepted_in_stream[port];
    run = $urandom_range(LandRuns - 1);
    if (land_run_pos[run] == LandRunWords) begin
      land_run_base[run] = stream_base[0] + LandRunWords * $urandom_range(1024 / LandRunWords - 1);
      land_run_pos[run]  = 0;
    end
    addr = land_run_base[run] + land_run_pos[run];
    land_run_pos[run]++;
    return addr;
  endfunction

  function automatic logic [HSTRB_W-1:0] random_be();
    if ($urandom_range(99) < write_full_pct) return '1;
    return {$urandom(), $urandom()} & HSTRB_W'('1);
  endfunction

  initial begin
    land_wr.valid = 1'b0;
    src_rd.req_valid = 1'b0;
    egr_rd.req_valid = 1'b0;
    ing_wr.valid = 1'b0;
    win.valid = 1'b0;
    egr_pi_rd.req_valid = 1'b0;
    ing_pi_wr.valid = 1'b0;
    egr_pi_rd.req_pi = 1'b1;
    ing_pi_wr.pi = 1'b1;
    land_wr.pi = 1'b0;
    ing_wr.pi = 1'b0;
    src_rd.req_pi = 1'b0;
    egr_rd.req_pi = 1'b0;
    land_wr.addr = '0;
    ing_wr.addr = '0;
    src_rd.req_addr = '0;
    egr_rd.req_addr = '0;
    land_wr.data = '0;
    ing_wr.data = '0;
    land_wr.be = '0;
    ing_wr.be = '0;
    win.we = 1'b0;
    win.addr = '0;
    win.wdata = '0;
  end

  task automatic next_write(ref logic valid, ref logic pi, ref logic [BUF_WADDR_W-1:0] addr,
                            ref logic [HDATA_W-1:0] data, ref logic [HSTRB_W-1:0] be,
                            input int port);
    if (!traffic_on) begin
      valid = 1'b0;
    end else if (stream_mode) begin
      valid = stream_on[port];
      pi    = 1'b0;
      addr  = BUF_WADDR_W'(stream_addr(port));
      data  = random_word();
      be    = '1;
    end else if ($urandom_range(99) < idle_pct) begin
      valid = 1'b0;
    end else begin
      valid = 1'b1;
      pi    = $urandom_range(99) < pi_pct;
      addr  = BUF_WADDR_W'(pick_addr(pi));
      data  = random_word();
      be    = random_be();
    end
  endtask

  task automatic next_read(ref logic valid, ref logic pi, ref logic [BUF_WADDR_W-1:0] addr,
                           input int port);
    if (!traffic_on) begin
      valid = 1'b0;
    end else if (stream_mode) begin
      valid = stream_on[port];
      pi    = 1'b0;
      addr  = BUF_WADDR_W'(stream_base[port] + accepted_in_stream[port]);
    end else if ($urandom_range(99) < idle_pct) begin
      valid = 1'b0;
    end else begin
      valid = 1'b1;
      pi    = $urandom_range(99) < pi_pct;
      addr  = BUF_WADDR_W'(pick_addr(pi));
    end
  endtask


  bit manual = 1'b0;  // a phase task drives the write ports itself
  int driver_seed = 0;
  bit driver_seeded = 1'b0;

  // The drivers' process takes the test's seed too, so each seed gives other traffic
  always @(negedge clk) begin
    if (!driver_seeded && rst_n) begin
      void'($urandom(driver_seed));
      driver_seeded = 1'b1;
    end
    if (manual) begin
      // left to the phase task
    end else begin
      if (!land_wr.valid || land_taken) begin
        next_write(land_wr.valid, land_wr.pi, land_wr.addr, land_wr.data, land_wr.be, 0);
      end
      if (!src_rd.req_valid || src_taken) begin
        next_read(src_rd.req_valid, src_rd.req_pi, src_rd.req_addr, 1);
      end
      if (!egr_rd.req_valid || egr_taken) begin
        next_read(egr_rd.req_valid, egr_rd.req_pi, egr_rd.req_addr, 2);
      end
      if (!ing_wr.valid || ing_taken) begin
        next_write(ing_wr.valid, ing_wr.pi, ing_wr.addr, ing_wr.data, ing_wr.be, 3);
      end
      // The FTL streams' PI ports: whole words or one 8-byte slot, PI store only
      if (!egr_pi_rd.req_valid || egr_pi_taken) begin
        egr_pi_rd.req_valid = traffic_on && !stream_mode && ($urandom_range(99) < 30);
        egr_pi_rd.req_addr  = BUF_WADDR_W'(pick_addr(1'b1));
      end
      if (!ing_pi_wr.valid || ing_pi_taken) begin
        ing_pi_wr.valid = traffic_on && !stream_mode && ($urandom_range(99) < 30);
        ing_pi_wr.addr = BUF_WADDR_W'(pick_addr(1'b1));
        ing_pi_wr.data = random_word();
        ing_pi_wr.be = $urandom_range(1) ? '1 : HSTRB_W'(8'hFF) << (8 * $urandom_range(3));
      end
      if (!win.valid || win_taken) begin
        if (!traffic_on || stream_mode || !win_enable || $urandom_range(99) < 70) begin
          win.valid = 1'b0;
        end else begin
          win.valid = 1'b1;
          win.we    = $urandom_range(1);
          win.addr  = (CHUNK_W + 12)'({pick_addr(1'b0), 3'($urandom_range(7)), 2'b00});
          win.wdata = $urandom();
        end
      end
    end
    land_taken = 1'b0;
    src_taken = 1'b0;
    egr_taken = 1'b0;
    ing_taken = 1'b0;
    win_taken = 1'b0;
    egr_pi_taken = 1'b0;
    ing_pi_taken = 1'b0;
  end

  // HANDSHAKE MONITOR
  // Every request accepted in one cycle sees exactly the writes accepted in earlier cycles.
  always @(posedge clk) begin
    expect_t item;
    if (rst_n) begin
      if (src_rd.req_valid && src_rd.req_ready) begin
        src_expect.push_back(model_read(src_rd.req_pi, int'(src_rd.req_addr)));
        src_taken = 1'b1;
        accepted[1]++;
        accepted_in_stream[1]++;
      end
      if (egr_rd.req_valid && egr_rd.req_ready) begin
        egr_expect.push_back(model_read(egr_rd.req_pi, int'(egr_rd.req_addr)));
        egr_taken = 1'b1;
        accepted[2]++;
        accepted_in_stream[2]++;
      end
      if (egr_pi_rd.req_valid && egr_pi_rd.req_ready) begin
        egr_pi_expect.push_back(model_read(1'b1, int'(egr_pi_rd.req_addr)));
        egr_pi_taken = 1'b1;
        accepted[5]++;
      end
      if (win.valid && win.ready && !win.we) begin
        win_expect.push_back(model_read(1'b0, int'(win.addr[CHUNK_W+11:5])));
        win_expect_lane.push_back(int'(win.addr[4:2]));
      end
      if (ing_wr.valid && ing_wr.ready) begin
        model_write(ing_wr.pi, int'(ing_wr.addr), ing_wr.data, ing_wr.be);
        ing_taken = 1'b1;
        accepted[3]++;
        accepted_in_stream[3]++;
      end
      if (ing_pi_wr.valid && ing_pi_wr.ready) begin
        model_write(1'b1, int'(ing_pi_wr.addr), ing_pi_wr.data, ing_pi_wr.be);
        ing_pi_taken = 1'b1;
        accepted[6]++;
      end
      if (win.valid && win.ready && win.we) begin
        model_write(1'b0, int'(win.addr[CHUNK_W+11:5]), {(HDATA_W / 32) {win.wdata}},
                    HSTRB_W'(4'hF) << (4 * win.addr[4:2]));
      end
      if (win.valid && win.ready) begin
        win_taken = 1'b1;
        accepted[4]++;
      end
      // A landing word is written after a word taken in the same cycle on another port
      if (land_wr.valid && land_wr.ready) begin
        model_write(land_wr.pi, int'(land_wr.addr), land_wr.data, land_wr.be);
        land_taken = 1'b1;
        accepted[0]++;
        accepted_in_stream[0]++;
      end
    end
  end

  // WRITE REPORTS
  // Every write taken on the landing and FTL ingress ports is reported once
  longint unsigned land_done_count = 0;
  longint unsigned ing_done_count = 0;
  longint unsigned ing_pi_done_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      land_done_count += land_wr.done;
      ing_done_count += ing_wr.done;
      ing_pi_done_count += ing_pi_wr.done;
    end
  end

  // RESPONSE CHECKS
  always @(posedge clk) begin
    expect_t item;
    if (rst_n) begin
      if (src_rd.rsp_valid) begin
        if (src_expect.size() == 0) begin
          $error("src_rd response with no read outstanding");
          errors++;
        end else begin
          item = src_expect.pop_front();
          check_word("src_rd", item, src_rd.rsp_data);
        end
      end
      if (egr_rd.rsp_valid) begin
        if (egr_expect.size() == 0) begin
          $error("egr_rd response with no read outstanding");
          errors++;
        end else begin
          item = egr_expect.pop_front();
          check_word("egr_rd", item, egr_rd.rsp_data);
        end
      end
      if (egr_pi_rd.rsp_valid) begin
        if (egr_pi_expect.size() == 0) begin
          $error("egr_pi_rd response with no read outstanding");
          errors++;
        end else begin
          item = egr_pi_expect.pop_front();
          check_word("egr_pi_rd", item, egr_pi_rd.rsp_data);
        end
      end
      if (win.rsp_valid) begin
        if (win_expect.size() == 0) begin
          $error("window response with no read outstanding");
          errors++;
        end else begin
          int lane;
          item = win_expect.pop_front();
          lane = win_expect_lane.pop_front();
          if (item.known) begin
            checks++;
            if (win.rsp_rdata !== item.data[lane*32+:32]) begin
              $error("window read of word %0d lane %0d: got %h, expected %h", item.addr, lane,
                     win.rsp_rdata, item.data[lane*32+:32]);
              errors++;
            end
          end
        end
      end
    end
  end

  function automatic void check_word(string port, expect_t item, logic [HDATA_W-1:0] seen);
    if (!item.known) return;
    checks++;
    if (seen !== item.data) begin
      $error("%s read of %s word %0d: got %h, expected %h", port, item.pi ? "PI" : "data",
             item.addr, seen, item.data);
      errors++;
    end
  endfunction

  // CHUNK CLIENTS
  bit wr_alloc_on = 1'b0;
  bit rd_alloc_on = 1'b0;
  int held_wr            [        $];
  int held_rd            [        $];
  bit chunk_held         [NumChunks];
  int max_held_wr;
  int max_held_rd;

  assign cmd_chunk.alloc_valid = wr_alloc_on;
  assign pi_chunk.alloc_valid = rd_alloc_on;
  assign pi_chunk.free_valid = 1'b0;
  assign pi_chunk.free_dir = DIR_C2H;
  assign pi_chunk.free_chunk = '0;

  initial begin
    cmd_chunk.free_valid = 1'b0;
    cmd_chunk.free_dir   = DIR_H2C;
    cmd_chunk.free_chunk = '0;
  end

  always @(posedge clk) begin
    if (rst_n && !unit_clear) begin
      if (cmd_chunk.alloc_valid && cmd_chunk.alloc_ready) grant_check(0, cmd_chunk.alloc_chunk);
      if (pi_chunk.alloc_valid && pi_chunk.alloc_ready) grant_check(1, pi_chunk.alloc_chunk);
      if (cmd_chunk.free_valid) begin
        chunk_held[cmd_chunk.free_chunk] = 1'b0;
        if (cmd_chunk.free_dir == DIR_H2C) begin
          foreach (held_wr[index])
          if (held_wr[index] == cmd_chunk.free_chunk) held_wr.delete(index);
        end else begin
          foreach (held_rd[index])
          if (held_rd[index] == cmd_chunk.free_chunk) held_rd.delete(index);
        end
      end
    end
  end

  function automatic void grant_check(int dir, int chunk_index);
    if (chunk_index == int'(FW_CHUNK) || chunk_index >= NumChunks) begin
      $error("chunk %0d granted", chunk_index);
      errors++;
    end else if (chunk_held[chunk_index]) begin
      $error("chunk %0d granted twice", chunk_index);
      errors++;
    end
    chunk_held[chunk_index] = 1'b1;
    if (dir == 0) held_wr.push_back(chunk_index);
    else held_rd.push_back(chunk_index);
    if (held_wr.size() > int'(fwcfg.wr_quota) || held_rd.size() > int'(fwcfg.rd_quota)) begin
      $error("quota exceeded: %0d write chunks of %0d, %0d read chunks of %0d", held_wr.size(),
             fwcfg.wr_quota, held_rd.size(), fwcfg.rd_quota);
      errors++;
    end
    if (held_wr.size() > max_held_wr) max_held_wr = held_wr.size();
    if (held_rd.size() > max_held_rd) max_held_rd = held_rd.size();
  endfunction

  task automatic free_chunk(int dir);
    int chunk_index;
    if (dir == 0) chunk_index = held_wr[$urandom_range(held_wr.size()-1)];
    else chunk_index = held_rd[$urandom_range(held_rd.size()-1)];
    @(negedge clk);
    cmd_chunk.free_valid = 1'b1;
    cmd_chunk.free_dir   = dir == 0 ? DIR_H2C : DIR_C2H;
    cmd_chunk.free_chunk = CHUNK_W'(chunk_index);
    @(negedge clk);
    cmd_chunk.free_valid = 1'b0;
  endtask

  // PHASES
  task automatic settle();
    traffic_on = 1'b0;
    repeat (200) @(posedge clk);
    if (src_expect.size() != 0 || egr_expect.size() != 0 || win_expect.size() != 0 ||
        egr_pi_expect.size() != 0) begin
      $error("reads left unanswered: %0d %0d %0d %0d", src_expect.size(), egr_expect.size(),
             win_expect.size(), egr_pi_expect.size());
      errors++;
    end
    if (land_done_count != accepted[0] || ing_done_count != accepted[3] ||
        ing_pi_done_count != accepted[6]) begin
      $error("writes reported %0d %0d %0d of %0d %0d %0d taken (landing, ingress, ingress PI)",
             land_done_count, ing_done_count, ing_pi_done_count, accepted[0], accepted[3],
             accepted[6]);
      errors++;
    end
  endtask

  task automatic fill_region();
    // Known contents for every word in play, through the two write ports
    manual = 1'b1;
    for (int word = 0; word < region_words; word += 2) begin
      @(negedge clk);
      force_write(word);
    end
    for (int word = 0; word < region_pi; word++) begin
      @(negedge clk);
      land_wr.valid = 1'b1;
      land_wr.pi = 1'b1;
      land_wr.addr = BUF_WADDR_W'(word);
      land_wr.data = random_word();
      land_wr.be = '1;
      @(posedge clk);
      while (!land_wr.ready) @(posedge clk);
    end
    @(negedge clk);
    land_wr.valid = 1'b0;
    ing_wr.valid = 1'b0;
    manual = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic force_write(int word);
    land_wr.valid = 1'b1;
    land_wr.pi = 1'b0;
    land_wr.addr = BUF_WADDR_W'(word);
    land_wr.data = random_word();
    land_wr.be = '1;
    ing_wr.valid = (word + 1) < region_words;
    ing_wr.pi = 1'b0;
    ing_wr.addr = BUF_WADDR_W'(word + 1);
    ing_wr.data = random_word();
    ing_wr.be = '1;
    @(posedge clk);
    while (!land_wr.ready || (ing_wr.valid && !ing_wr.ready)) begin
      @(negedge clk);
      if (land_wr.ready) land_wr.valid = 1'b0;
      if (ing_wr.ready) ing_wr.valid = 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic random_phase(int cycles, int words, int pis, int full_pct, int idle);
    $display("random traffic on %0d words and %0d PI words", words, pis);
    region_words = words;
    region_pi = pis;
    write_full_pct = full_pct;
    idle_pct = idle;
    fill_region();
    traffic_on = 1'b1;
    // Soft clears in mid-traffic: nothing is taken while clear is high, and requests
    // held across it are taken afterwards
    for (int step = 0; step < cycles; step += 500) begin
      repeat (490) @(posedge clk);
      announce_clear(10);
    end
    settle();
  endtask

  real stream_rate[4];

  task automatic stream_phase(bit [3:0] ports, int cycles, bit same_bank, string label);
    for (int port = 0; port < 4; port++) begin
      stream_base[port] = port * 1024 + (same_bank ? 0 : $urandom_range(3));
      accepted_in_stream[port] = 0;
    end
    // Streams only fill words they will read, so every read is checked
    region_words = NumWords;
    stream_mode  = 1'b1;
    @(negedge clk);
    traffic_on = 1'b1;
    for (int port = 0; port < 4; port++) stream_on[port] = ports[port];
    repeat (cycles) @(posedge clk);
    for (int port = 0; port < 4; port++) begin
      stream_rate[port] = real'(accepted_in_stream[port]) / real'(cycles);
    end
    traffic_on  = 1'b0;
    stream_mode = 1'b0;
    settle();
    $display("throughput %s: land %0.3f src %0.3f egr %0.3f ing %0.3f words a cycle", label,
             ports[0] ? stream_rate[0] : 0.0, ports[1] ? stream_rate[1] : 0.0,
             ports[2] ? stream_rate[2] : 0.0, ports[3] ? stream_rate[3] : 0.0);
  endtask


  task automatic landing_mix_phase(int cycles);
    foreach (land_run_pos[run]) land_run_pos[run] = LandRunWords;
    land_scatter = 1'b1;
    stream_phase(4'b1111, cycles, 1'b0, "landing mix");
    land_scatter = 1'b0;
    for (int port = 0; port < 4; port++) check_rate(port, 0.75);
  endtask

  // ORDERING RACES
  // Every port on one data word and one PI word, every write partial and no idle cycles, so
  // read-merge-writes meet back to back and reads race queued writes of other ports. The
  // counters show that the races happened.
  int merge_meets = 0;
  int src_after_ing = 0;
  int order_holds = 0;
  int last_merge_cycle[5];
  int last_merge_row[5];
  int cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && traffic_on) begin
      for (int target = 0; target < 5; target++) begin
        if (dut.op_valid[target] && dut.op_write[target] && dut.op_partial[target]) begin
          if (int'(dut.op_row[target]) == last_merge_row[target] &&
              cycle - last_merge_cycle[target] <= 6) begin
            merge_meets++;
          end
          last_merge_cycle[target] = cycle;
          last_merge_row[target]   = int'(dut.op_row[target]);
        end
      end
      if (!dut.port_empty[0] && (dut.slot_older[dut.port_head_slot[0]][6] ||
                                 dut.slot_older[dut.port_head_slot[0]][7])) begin
        src_after_ing++;
      end
      order_holds += $countones(dut.head_hazard & ~dut.port_empty);
    end
  end

  task automatic race_phase(int cycles);
    random_phase(cycles, 1, 1, 0, 0);
    $display("%0d merges right behind one to the same word, %0d cycles a source read waited",
             merge_meets, src_after_ing);
    $display("on an ingress write, %0d head cycles held by the ordering check", order_holds);
    if (merge_meets < 100 || src_after_ing < 100 || order_holds < 1000) begin
      $error("the ordering races were hardly reached");
      errors++;
    end
  endtask

  // Every landed word is whole, so each read here is checked
  task automatic read_back(int first, int words);
    int checks_before;
    checks_before = checks;
    manual = 1'b1;
    for (int word = first; word < first + words; word++) begin
      @(negedge clk);
      egr_rd.req_valid = 1'b1;
      egr_rd.req_pi = 1'b0;
      egr_rd.req_addr = BUF_WADDR_W'(word);
      @(posedge clk);
      while (!egr_rd.req_ready) @(posedge clk);
    end
    @(negedge clk);
    egr_rd.req_valid = 1'b0;
    manual = 1'b0;
    settle();
    $display("%0d landed words read back", checks - checks_before);
  endtask

  function automatic void check_rate(int port, real floor);
    if (stream_rate[port] < floor) begin
      $error("stream %0d sustained %0.3f words a cycle, below %0.2f", port, stream_rate[port],
             floor);
      errors++;
    end
  endfunction

  task automatic quota_phase();
    @(negedge clk);
    fwcfg.wr_quota = 6'd5;
    fwcfg.rd_quota = 6'd3;
    wr_alloc_on = 1'b1;
    rd_alloc_on = 1'b1;
    repeat (200) @(posedge clk);
    if (held_wr.size() != 5 || held_rd.size() != 3) begin
      $error("quota not reached: %0d write chunks, %0d read chunks", held_wr.size(),
             held_rd.size());
      errors++;
    end
    for (int round = 0; round < 60; round++) begin
      if (held_wr.size() > 0 && $urandom_range(1)) free_chunk(0);
      if (held_rd.size() > 0 && $urandom_range(1)) free_chunk(1);
      repeat ($urandom_range(4)) @(posedge clk);
    end
    // Large quotas: every chunk but the firmware chunk is granted once
    @(negedge clk);
    fwcfg.wr_quota = 6'd32;
    fwcfg.rd_quota = 6'd32;
    repeat (80) @(posedge clk);
    if (held_wr.size() + held_rd.size() != NumChunks - 1) begin
      $error("%0d chunks held, expected %0d", held_wr.size() + held_rd.size(), NumChunks - 1);
      errors++;
    end
    @(negedge clk);
    wr_alloc_on = 1'b0;
    rd_alloc_on = 1'b0;
    // Soft clear frees every chunk
    announce_clear(8);
    @(negedge clk);
    held_wr.delete();
    held_rd.delete();
    foreach (chunk_held[index]) chunk_held[index] = 1'b0;
    fwcfg.wr_quota = 6'd16;
    fwcfg.rd_quota = 6'd15;
    wr_alloc_on = 1'b1;
    rd_alloc_on = 1'b1;
    repeat (80) @(posedge clk);
    if (held_wr.size() != 16 || held_rd.size() != 15) begin
      $error("after clear: %0d write chunks, %0d read chunks", held_wr.size(), held_rd.size());
      errors++;
    end
    @(negedge clk);
    wr_alloc_on = 1'b0;
    rd_alloc_on = 1'b0;
  endtask

  // MAIN
  initial begin
    int seed;
    int max_cycles;
    string test_case;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));
    driver_seed = seed;

    ctrl.clear_next = 1'b0;
    ctrl.clear_start_next = 1'b0;
    ctrl.clear_func_next = 1'b0;
    fwcfg.wr_quota = 6'd16;
    fwcfg.rd_quota = 6'd15;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    fork
      if (test_case == "race") begin
        race_phase(8000);
        random_phase(2000, 8, 2, 0, 0);
      end else if (test_case == "stream_alone") begin
        stream_phase(4'b0001, 4000, 1'b0, "land alone");
        check_rate(0, 0.99);
        stream_phase(4'b0010, 4000, 1'b0, "src alone");
        check_rate(1, 0.99);
        stream_phase(4'b0100, 4000, 1'b0, "egr alone");
        check_rate(2, 0.99);
        stream_phase(4'b1000, 4000, 1'b0, "ing alone");
        check_rate(3, 0.99);
        random_phase(2000, 64, 8, 50, 20);
      end else if (test_case == "landing_mix") begin
        landing_mix_phase(20000);
        read_back(0, 1024);
        random_phase(2000, 1024, 64, 70, 30);
      end else begin
        // Dense collisions: a few words in every bank and the PI store
        random_phase(4000, 16, 4, 50, 20);
        random_phase(4000, 8, 2, 20, 10);
        // Wider region with the window busy
        random_phase(4000, 1024, 64, 70, 30);

        // Each stream alone, then all four together
        stream_phase(4'b0001, 1000, 1'b0, "land alone");
        check_rate(0, 0.99);
        stream_phase(4'b0010, 1000, 1'b0, "src alone");
        check_rate(1, 0.99);
        stream_phase(4'b0100, 1000, 1'b0, "egr alone");
        check_rate(2, 0.99);
        stream_phase(4'b1000, 1000, 1'b0, "ing alone");
        check_rate(3, 0.99);
        stream_phase(4'b1111, 4000, 1'b0, "all four");
        for (int port = 0; port < 4; port++) check_rate(port, 0.75);
        stream_phase(4'b1111, 4000, 1'b1, "all four from one bank");
        for (int port = 0; port < 4; port++) check_rate(port, 0.75);

        quota_phase();
      end
      begin
        repeat (max_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    $display("%0d read checks, %0d and %0d requests on the PI ports", checks, accepted[5],
             accepted[6]);
    if (accepted[5] < 100 || accepted[6] < 100) begin
      $error("the PI ports were hardly used");
      errors++;
    end
    if (checks < 1000) begin
      $error("only %0d reads were checked", checks);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "buf test failed");
    end
    $finish;
  end

endmodule
