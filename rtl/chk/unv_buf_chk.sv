// Handshake, ordering and allocation checks for the staging buffer.
module unv_buf_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CHUNKS  = 32,
    parameter int unsigned NUM_PORTS   = 7,
    parameter int unsigned NUM_QUEUED  = 6,
    parameter int unsigned NUM_TARGETS = 5,
    parameter int unsigned ROW_W       = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    // request ports
    input logic                   land_valid,
    input logic                   land_ready,
    input logic                   land_pi,
    input logic [BUF_WADDR_W-1:0] land_addr,
    input logic [    HSTRB_W-1:0] land_be,
    input logic                   ing_valid,
    input logic                   ing_ready,
    input logic                   ing_pi,
    input logic [BUF_WADDR_W-1:0] ing_addr,
    input logic [    HSTRB_W-1:0] ing_be,
    input logic                   src_valid,
    input logic                   src_ready,
    input logic                   src_pi,
    input logic [BUF_WADDR_W-1:0] src_addr,
    input logic                   src_rsp,
    input logic                   egr_valid,
    input logic                   egr_ready,
    input logic                   egr_pi,
    input logic [BUF_WADDR_W-1:0] egr_addr,
    input logic                   egr_rsp,
    input logic                   egr_pi_valid,
    input logic                   egr_pi_ready,
    input logic                   egr_pi_pi,
    input logic [BUF_WADDR_W-1:0] egr_pi_addr,
    input logic                   egr_pi_rsp,
    input logic                   ing_pi_valid,
    input logic                   ing_pi_ready,
    input logic                   ing_pi_pi,
    input logic [BUF_WADDR_W-1:0] ing_pi_addr,
    input logic [    HSTRB_W-1:0] ing_pi_be,
    input logic                   win_valid,
    input logic                   win_ready,
    input logic                   win_we,
    input logic [   CHUNK_W+11:0] win_addr,
    input logic                   win_rsp,
    // write reports
    input logic [ BUF_DONE_W-1:0] land_done,
    input logic [ BUF_DONE_W-1:0] ing_done,
    input logic [ BUF_DONE_W-1:0] ing_pi_done,
    // queues and arbitration
    input logic [  NUM_PORTS-1:0] accept,
    input logic [  NUM_PORTS-1:0] ready,
    input logic [ NUM_QUEUED-1:0] port_full,
    input logic [ NUM_QUEUED-1:0] port_head_valid,
    input logic [ NUM_QUEUED-1:0] port_pop,
    input logic [ NUM_QUEUED-1:0] head_hazard,
    input logic                   win_read_pop,
    input logic [NUM_TARGETS-1:0] busy,
    input logic [NUM_TARGETS-1:0] op_valid,
    input logic [  NUM_PORTS-1:0] target_grant   [NUM_TARGETS],
    input logic [      ROW_W-1:0] op_row         [NUM_TARGETS],
    input logic [            3:0] merge_valid    [NUM_TARGETS],     // stages 0 to 2, held word
    input logic [      ROW_W-1:0] merge_row      [NUM_TARGETS][4],
    // landing queues
    input logic [NUM_TARGETS-1:0] land_full,
    input logic [NUM_TARGETS-1:0] land_pop,
    input logic [NUM_TARGETS-1:0] head_ready,
    input logic [NUM_TARGETS-1:0] land_hazard,
    input logic [NUM_TARGETS-1:0] land_urgent,
    // allocation
    input logic                   wr_alloc_valid,
    input logic                   wr_alloc_ready,
    input logic [    CHUNK_W-1:0] wr_alloc_chunk,
    input logic                   rd_alloc_valid,
    input logic                   rd_alloc_ready,
    input logic [    CHUNK_W-1:0] rd_alloc_chunk,
    input logic                   free_valid,
    input logic [    CHUNK_W-1:0] free_chunk,
    input logic                   pi_free_valid
);

  localparam int unsigned NumWords = NUM_CHUNKS * CHUNK_BYTES / WORD_BYTES;
  localparam int unsigned NumPiWords = NUM_CHUNKS * 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REQUESTS HOLD UNTIL TAKEN
  a_land_hold :
  assert property (disable iff (!rst_n || clear) land_valid && !land_ready |=>
                   land_valid && $stable(
      {land_pi, land_addr, land_be}
  ))
  else $error("land_wr request changed before it was taken");

  a_ing_hold :
  assert property (disable iff (!rst_n || clear) ing_valid && !ing_ready |=> ing_valid && $stable(
      {ing_pi, ing_addr, ing_be}
  ))
  else $error("ing_wr request changed before it was taken");

  a_src_hold :
  assert property (disable iff (!rst_n || clear) src_valid && !src_ready |=> src_valid && $stable(
      {src_pi, src_addr}
  ))
  else $error("src_rd request changed before it was taken");

  a_egr_hold :
  assert property (disable iff (!rst_n || clear) egr_valid && !egr_ready |=> egr_valid && $stable(
      {egr_pi, egr_addr}
  ))
  else $error("egr_rd request changed before it was taken");

  a_egr_pi_hold :
  assert property (disable iff (!rst_n || clear) egr_pi_valid && !egr_pi_ready |=>
                   egr_pi_valid && $stable(
      egr_pi_addr
  ))
  else $error("egr_pi_rd request changed before it was taken");

  a_ing_pi_hold :
  assert property (disable iff (!rst_n || clear) ing_pi_valid && !ing_pi_ready |=>
                   ing_pi_valid && $stable(
      {ing_pi_addr, ing_pi_be}
  ))
  else $error("ing_pi_wr request changed before it was taken");

  a_pi_ports_pi_only :
  assert property ((egr_pi_valid |-> egr_pi_pi) and(ing_pi_valid |-> ing_pi_pi))
  else $error("a PI store port addressed the data banks");

  a_win_hold :
  assert property (disable iff (!rst_n || clear) win_valid && !win_ready |=> win_valid && $stable(
      {win_we, win_addr}
  ))
  else $error("window request changed before it was taken");

  // ADDRESS RANGE
  a_land_range :
  assert property (land_valid |-> (land_pi ? int'(land_addr) < NumPiWords :
                                             int'(land_addr) < NumWords))
  else $error("land_wr address %0h is outside the buffer", land_addr);

  a_ing_range :
  assert property (ing_valid |-> (ing_pi ? int'(ing_addr) < NumPiWords : int'(ing_addr) < NumWords))
  else $error("ing_wr address %0h is outside the buffer", ing_addr);

  a_src_range :
  assert property (src_valid |-> (src_pi ? int'(src_addr) < NumPiWords : int'(src_addr) < NumWords))
  else $error("src_rd address %0h is outside the buffer", src_addr);

  a_egr_range :
  assert property (egr_valid |-> (egr_pi ? int'(egr_addr) < NumPiWords : int'(egr_addr) < NumWords))
  else $error("egr_rd address %0h is outside the buffer", egr_addr);

  a_egr_pi_range :
  assert property (egr_pi_valid |-> int'(egr_pi_addr) < NumPiWords)
  else $error("egr_pi_rd address %0h is outside the PI store", egr_pi_addr);

  a_ing_pi_range :
  assert property (ing_pi_valid |-> int'(ing_pi_addr) < NumPiWords)
  else $error("ing_pi_wr address %0h is outside the PI store", ing_pi_addr);

  a_win_range :
  assert property (win_valid |-> int'(win_addr[CHUNK_W+11:5]) < NumWords)
  else $error("window address %0h is outside the buffer", win_addr);

  // READY FROM THE QUEUES
  // A ready port has a free slot in every queue its request can reach
  for (genvar port = 0; port < NUM_QUEUED; port++) begin : g_ready
    a_ready_room :
    assert property (ready[port] |-> !port_full[port])
    else $error("port %0d ready with its queue full", port);
  end

  a_land_ready_room :
  assert property (ready[NUM_QUEUED] |-> land_full == '0)
  else $error("landing port ready with a landing queue full");

  a_accept_ready :
  assert property ((accept & ~ready) == '0)
  else $error("a request was taken without ready");

  // READ LATENCY
  // A read answers four cycles after it leaves its queue, so at least five after it is taken
  localparam int unsigned PortSrc = 0;
  localparam int unsigned PortEgr = 1;
  localparam int unsigned PortEgrPi = 2;

  a_src_latency :
  assert property (port_pop[PortSrc] |-> ##4 src_rsp)
  else $error("src_rd response not four cycles after its queue pop");

  a_src_no_extra :
  assert property (src_rsp |-> $past(port_pop[PortSrc], 4))
  else $error("src_rd response without a request");

  a_egr_latency :
  assert property (port_pop[PortEgr] |-> ##4 egr_rsp)
  else $error("egr_rd response not four cycles after its queue pop");

  a_egr_no_extra :
  assert property (egr_rsp |-> $past(port_pop[PortEgr], 4))
  else $error("egr_rd response without a request");

  a_egr_pi_latency :
  assert property (port_pop[PortEgrPi] |-> ##4 egr_pi_rsp)
  else $error("egr_pi_rd response not four cycles after its queue pop");

  a_egr_pi_no_extra :
  assert property (egr_pi_rsp |-> $past(port_pop[PortEgrPi], 4))
  else $error("egr_pi_rd response without a request");

  a_win_latency :
  assert property (win_read_pop |-> ##4 win_rsp)
  else $error("window response not four cycles after its queue pop");

  a_win_no_extra :
  assert property (win_rsp |-> $past(win_read_pop, 4))
  else $error("window response without a read");

  // BANK ARBITRATION
  for (genvar target = 0; target < NUM_TARGETS; target++) begin : g_target
    a_one_grant :
    assert property ($onehot0(target_grant[target]))
    else $error("bank %0d granted twice in one cycle", target);

    a_busy_idle :
    assert property (busy[target] |-> !op_valid[target])
    else $error("bank %0d granted during its write-back slot", target);

    // The arbiter matches merge stages 1 and 2 and the held word, and leaves stage 0 to the
    // ordering bits
    a_no_merge_overlap :
    assert property (op_valid[target] |-> !((merge_valid[target][0] &&
                                             (merge_row[target][0] == op_row[target])) ||
                                            (merge_valid[target][1] &&
                                             (merge_row[target][1] == op_row[target])) ||
                                            (merge_valid[target][2] &&
                                             (merge_row[target][2] == op_row[target])) ||
                                            (merge_valid[target][3] &&
                                             (merge_row[target][3] == op_row[target]))))
    else $error("bank %0d granted a word that a partial write is merging", target);

    // A bank holds one merged word, so a second at stage 2 takes a forced slot
    a_one_held :
    assert property (merge_valid[target][3] && merge_valid[target][2] |-> busy[target])
    else $error("bank %0d has a merged word at stage 2 beside a held one", target);
  end

  // ORDERING
  a_head_hazard_blocks :
  assert property ((port_pop & head_hazard) == '0)
  else $error("a request left its queue ahead of an older access to its word");

  a_land_hazard_blocks :
  assert property ((land_pop & land_hazard) == '0)
  else $error("a landing word was written ahead of an older access to its word");

  a_head_when_ready :
  assert property ((land_pop & ~head_ready) == '0)
  else $error("a landing queue was popped while empty or during its bank's write-back slot");

  a_urgent_head_first :
  assert property ((land_urgent & head_ready & ~land_pop) == '0)
  else $error("a full or waited-on landing queue lost its bank to another port");

  a_clear_quiet :
  assert property (clear |-> accept == '0)
  else $error("a request was taken during clear");

  a_clear_closed :
  assert property (clear |-> ready == '0 && !wr_alloc_ready && !rd_alloc_ready)
  else $error("a ready or a chunk offer was high during clear");

  // A queue head that nothing holds off leaves within a few cycles
  for (genvar port = 0; port < NUM_QUEUED; port++) begin : g_progress
    a_head_moves :
    assert property (port_head_valid[port] |-> ##[0:32] (port_pop[port] || !port_head_valid[port]
                                                         || head_hazard[port]))
    else $error("port %0d queue head waited 32 cycles with nothing holding it off", port);
  end

  // WRITE REPORTS
  // Each writing port reports no more writes than it has taken, and at most one landing word a
  // cycle. The top-level checker of landed reads holds the requesters to the reports.
  localparam int unsigned OutW = 8;

  logic [OutW-1:0] land_out;
  logic [OutW-1:0] ing_out;
  logic [OutW-1:0] ing_pi_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_out   <= '0;
      ing_out    <= '0;
      ing_pi_out <= '0;
    end else begin
      land_out   <= land_out + OutW'(land_valid && land_ready) - OutW'(land_done);
      ing_out    <= ing_out + OutW'(ing_valid && ing_ready) - OutW'(ing_done);
      ing_pi_out <= ing_pi_out + OutW'(ing_pi_valid && ing_pi_ready) - OutW'(ing_pi_done);
    end
  end

  a_land_done_taken :
  assert property (int'(land_done) <= int'(land_out))
  else $error("landing port reported %0d writes with %0d taken", land_done, land_out);

  a_land_done_one :
  assert property (land_done <= BUF_DONE_W'(1))
  else $error("landing port reported %0d writes in one cycle", land_done);

  a_ing_done_taken :
  assert property (int'(ing_done) <= int'(ing_out))
  else $error("ing_wr reported %0d writes with %0d taken", ing_done, ing_out);

  a_ing_pi_done_taken :
  assert property (int'(ing_pi_done) <= int'(ing_pi_out))
  else $error("ing_pi_wr reported %0d writes with %0d taken", ing_pi_done, ing_pi_out);

  // CHUNK ALLOCATION
  logic [NUM_CHUNKS-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held <= '0;
    end else begin
      for (int index = 0; index < NUM_CHUNKS; index++) begin
        if (free_valid && int'(free_chunk) == index) held[index] <= 1'b0;
        if (wr_alloc_valid && wr_alloc_ready && int'(wr_alloc_chunk) == index) held[index] <= 1'b1;
        if (rd_alloc_valid && rd_alloc_ready && int'(rd_alloc_chunk) == index) held[index] <= 1'b1;
      end
    end
  end

  a_wr_chunk_valid :
  assert property (wr_alloc_ready |-> wr_alloc_chunk != FW_CHUNK &&
                   int'(wr_alloc_chunk) < NUM_CHUNKS && !held[wr_alloc_chunk])
  else $error("write chunk %0d offered while held or reserved", wr_alloc_chunk);

  a_rd_chunk_valid :
  assert property (rd_alloc_ready |-> rd_alloc_chunk != FW_CHUNK &&
                   int'(rd_alloc_chunk) < NUM_CHUNKS && !held[rd_alloc_chunk])
  else $error("read chunk %0d offered while held or reserved", rd_alloc_chunk);

  a_offers_differ :
  assert property (wr_alloc_ready && rd_alloc_ready |-> wr_alloc_chunk != rd_alloc_chunk)
  else $error("one chunk offered to both directions");

  a_offer_holds :
  assert property (disable iff (!rst_n || clear) wr_alloc_ready && !wr_alloc_valid |=>
                   wr_alloc_ready && $stable(
      wr_alloc_chunk
  ))
  else $error("write chunk offer withdrawn");

  a_free_held :
  assert property (disable iff (!rst_n || clear) free_valid |-> held[free_chunk])
  else $error("chunk %0d freed while not held", free_chunk);

  a_pi_never_frees :
  assert property (!pi_free_valid)
  else $error("a chunk was freed through pi_chunk");

endmodule
