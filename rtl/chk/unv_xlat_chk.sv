// Handshake, list tag, segment and request order rules of the PRP and SGL walkers.
module unv_xlat_chk
  import unv_pkg::*;
#(
    parameter int unsigned TAG_W = LTAG_W,
    parameter int unsigned PARKED = 4,
    parameter int unsigned PICK_W = 2,
    parameter int unsigned HELD = 32,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned PRP = 4,  // PRP walkers, one tag each
    parameter int unsigned ALL = 8,  // PRP and SGL walkers, each SGL walker with two tags
    localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic xreq_valid,
    input logic xreq_ready,
    input logic [CTX_W-1:0] xreq_ctx,
    input logic [CHUNK_W-1:0] xreq_chunk,
    input logic xreq_hold,  // the port's request goes to the held store
    input logic held_full,
    input logic arrival,  // a request reaches the parking places
    input logic [CTX_W-1:0] arrival_ctx,
    input logic dispatch,
    input logic [PICK_W-1:0] pick,
    input logic [CTX_W-1:0] dispatch_ctx,
    input logic [CHUNK_W-1:0] dispatch_chunk,
    input logic seg_valid,
    input logic seg_ready,
    input logic [CTX_W-1:0] seg_ctx,
    input unv_dir_e seg_dir,
    input unv_seg_target_e seg_target,
    input logic [HADDR_W-1:0] seg_haddr,
    input logic [XLEN_W-1:0] seg_len,
    input logic [11:0] seg_boff,
    input logic seg_last,
    input logic seg_more,
    input logic seg_err,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [HADDR_W-1:0] rd_req_addr,
    input logic [XLEN_W-1:0] rd_req_len,
    input logic [TAG_W-1:0] rd_req_tag,
    input logic rd_rsp_valid,
    input logic [TAG_W-1:0] rd_rsp_tag,
    input logic rd_rsp_last,
    input logic [(1<<TAG_W)-1:0] tag_grant,  // a walker's read granted
    input logic [(1<<TAG_W)-1:0] tag_restart,  // its walker restarted for a new command
    input logic [(1<<TAG_W)-1:0] tag_pass,  // a beat handed to the walker
    input logic [1:0] gen_owns,  // each generator runs an SGL job
    input logic [3:0] gen_engine_0,
    input logic [3:0] gen_engine_1,
    input logic disp_go,  // the dispatch register starts an engine
    input logic disp_first,
    input logic disp_reload,
    input logic disp_evict,
    input logic disp_sgl,
    input logic [CTX_W-1:0] disp_ctx,
    input logic [CtxIdxW-1:0] evict_ctx,  // the evicted engine's context, as written
    input logic end_valid,  // the context's completion is released
    input logic [CTX_W-1:0] end_ctx,
    input logic list_wait,
    input logic [ALL-1:0] engine_start,
    input logic [ALL-1:0] engine_busy,
    input logic [ALL-1:0] engine_bound,
    input logic [CTX_W-1:0] engine_ctx[ALL]
);

  logic active;
  assign active = rst_n && !clear;

  // HANDSHAKES
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      {seg_ctx, seg_haddr, seg_len, seg_boff, seg_last, seg_more, seg_err}
  ))
  else $error("segment changed before it was taken");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_addr, rd_req_len, rd_req_tag}
  ))
  else $error("list read changed before it was taken");

  a_xreq_hold :
  assert property (@(posedge clk) disable iff (!active) xreq_valid && !xreq_ready |=> xreq_valid)
  else $error("request withdrawn before it was taken");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !xreq_ready)
  else $error("request accepted during clear");

  a_clear_seg :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !seg_valid)
  else $error("segment offered during clear");

  a_clear_rd :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !rd_req_valid)
  else $error("list read offered during clear");

  // SAVED POSITIONS
  // A position RAM word is the walk of the context's present command only once the engine of
  // that walk has been evicted. A reload of any other word would start from a walk of an
  // earlier command or from a word never written.
  logic [NUM_CTX-1:0] saved[2];

  always_ff @(posedge clk) begin
    if (!active) begin
      saved[0] <= '0;
      saved[1] <= '0;
    end else if (disp_go) begin
      if (disp_evict) begin
        saved[disp_sgl][evict_ctx] <= 1'b1;
      end
      if (disp_first) begin
        saved[disp_sgl][CtxIdxW'(disp_ctx)] <= 1'b0;
      end
    end
  end

  a_reload_saved :
  assert property (@(posedge clk) disable iff (!active)
      disp_go && disp_reload |-> saved[disp_sgl][CtxIdxW'(disp_ctx)])
  else $error("context %0d reloads a walker position not saved for its command", disp_ctx);

  // LIST READS
  a_list_shape :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid |-> rd_req_len != '0 && rd_req_addr[2:0] == '0 &&
      (13'(rd_req_addr[11:0]) + 13'(rd_req_len)) <= 13'd4096)
  else $error("list read %h of %0d bytes is malformed", rd_req_addr, rd_req_len);

  logic [(1<<TAG_W)-1:0] tag_open;

  always_ff @(posedge clk) begin
    if (!active) begin
      tag_open <= '0;
    end else begin
      if (rd_rsp_valid && rd_rsp_last) begin
        tag_open[rd_rsp_tag] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        tag_open[rd_req_tag] <= 1'b1;
      end
    end
  end

  a_tag_free :
  assert property (@(posedge clk) disable iff (!active)
      rd_req_valid && rd_req_ready |-> !tag_open[rd_req_tag])
  else $error("list tag %0d issued while outstanding", rd_req_tag);

  a_rsp_open :
  assert property (@(posedge clk) disable iff (!active) rd_rsp_valid |-> tag_open[rd_rsp_tag])
  else $error("list response for idle tag %0d", rd_rsp_tag);

  // STALE READS
  // A read stays owned from its grant until its walker restarts, and only owned beats pass
  logic [(1<<TAG_W)-1:0] tag_owned;

  always_ff @(posedge clk) begin
    if (!active) begin
      tag_owned <= '0;
    end else begin
      for (int r = 0; r < (1 << TAG_W); r++) begin
        if (tag_restart[r] || (rd_rsp_valid && rd_rsp_last && rd_rsp_tag == TAG_W'(r))) begin
          tag_owned[r] <= 1'b0;
        end
        if (tag_grant[r]) begin
          tag_owned[r] <= 1'b1;
        end
      end
    end
  end

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!active)
      rd_rsp_valid |-> tag_pass[rd_rsp_tag] == tag_owned[rd_rsp_tag])
  else
    $error(
        "list beat of tag %0d passed %0d while owned %0d",
        rd_rsp_tag,
        tag_pass[rd_rsp_tag],
        tag_owned[rd_rsp_tag]
    );

  a_pass_only_rsp :
  assert property (@(posedge clk) disable iff (!active)
      (tag_pass & ~((1 << TAG_W)'(rd_rsp_valid) << rd_rsp_tag)) == '0)
  else $error("list beat handed to a walker with no response");

  for (genvar r = 0; r < (1 << TAG_W); r++) begin : g_restart
    a_one_stale :
    assert property (@(posedge clk) disable iff (!active)
        tag_restart[r] |-> !(tag_open[r] && !tag_owned[r]))
    else $error("tag %0d restarted over a stale read", r);
  end

  // GENERATORS
  a_one_owner :
  assert property (@(posedge clk) disable iff (!active)
      !(gen_owns == 2'b11 && gen_engine_0 == gen_engine_1))
  else $error("both generators run SGL engine %0d", gen_engine_0);

  // SEGMENTS
  a_seg_page :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && !seg_err |-> seg_len != '0 &&
      (13'(seg_haddr[11:0]) + 13'(seg_len)) <= 13'd4096)
  else $error("segment %h of %0d bytes is empty or crosses a host page", seg_haddr, seg_len);

  a_piece_end :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && seg_more |-> seg_last && !seg_err)
  else $error("a piece that does not end a request is not a plain last segment");

  a_err_last :
  assert property (@(posedge clk) disable iff (!active) seg_valid && seg_err |-> seg_last)
  else $error("failed request gave more than one segment");

  // Segments of one request are contiguous among the segments of their direction
  logic [1:0] in_request;
  logic [CTX_W-1:0] request_ctx[2];

  always_ff @(posedge clk) begin
    if (!active) begin
      in_request <= '0;
    end else if (seg_valid && seg_ready) begin
      in_request[seg_dir]  <= !seg_last;
      request_ctx[seg_dir] <= seg_ctx;
    end
  end

  a_seg_contiguous :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && in_request[seg_dir] |-> seg_ctx == request_ctx[seg_dir])
  else $error("segments of two requests interleaved in one direction");

  a_discard_read :
  assert property (@(posedge clk) disable iff (!active)
      seg_valid && seg_target == SEG_DISCARD |-> seg_dir == DIR_C2H)
  else $error("bit bucket segment on host-to-controller data");

  // REQUEST ORDER
  // A copy of the parked list, kept from the arrivals and the dispatch index. The dispatched
  // request must be the one the copy holds there, or the arrival, and no older request of its
  // context may still wait.
  logic [CTX_W-1:0] shadow_ctx[PARKED];
  logic [PARKED-1:0] shadow_valid;
  logic dispatch_older_same;
  logic arrival_parked_same;
  logic [$clog2(PARKED)-1:0] pick_parked;

  assign pick_parked = $clog2(PARKED)'(pick);

  always_comb begin
    dispatch_older_same = 1'b0;
    arrival_parked_same = 1'b0;
    for (int j = 0; j < PARKED; j++) begin
      if (j < int'(pick) && shadow_valid[j] && shadow_ctx[j] == dispatch_ctx) begin
        dispatch_older_same = 1'b1;
      end
      if (shadow_valid[j] && shadow_ctx[j] == arrival_ctx) begin
        arrival_parked_same = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      shadow_valid <= '0;
    end else begin
      int n;
      logic [CTX_W-1:0] next_ctx[PARKED];
      logic [PARKED-1:0] next_valid;
      n = 0;
      next_valid = '0;
      for (int j = 0; j < PARKED; j++) begin
        next_ctx[j] = '0;
      end
      for (int j = 0; j < PARKED; j++) begin
        if (shadow_valid[j] && !(dispatch && j == int'(pick))) begin
          next_ctx[n]   = shadow_ctx[j];
          next_valid[n] = 1'b1;
          n++;
        end
      end
      if (arrival && n < PARKED && !(dispatch && int'(pick) == PARKED)) begin
        next_ctx[n]   = arrival_ctx;
        next_valid[n] = 1'b1;
      end
      shadow_ctx   <= next_ctx;
      shadow_valid <= next_valid;
    end
  end

  a_dispatch_parked :
  assert property (@(posedge clk) disable iff (!active)
      dispatch && int'(pick) < PARKED |-> shadow_valid[pick_parked] &&
      shadow_ctx[pick_parked] == dispatch_ctx)
  else $error("dispatched a request that is not parked at %0d", pick);

  a_dispatch_arrival :
  assert property (@(posedge clk) disable iff (!active)
      dispatch && int'(pick) == PARKED |-> arrival && arrival_ctx == dispatch_ctx)
  else $error("dispatched an arrival with no request there");

  a_context_order :
  assert property (@(posedge clk) disable iff (!active) dispatch |-> !dispatch_older_same)
  else $error("request of ctx %0d passed an older one of its context", dispatch_ctx);

  a_park_room :
  assert property (@(posedge clk) disable iff (!active) arrival |-> !(&shadow_valid) || dispatch)
  else $error("request arrived with every parking place full");

  // HELD REQUESTS
  // At most one request of a context is parked, and the port stays open for other contexts
  // while the held store has room.
  a_park_one :
  assert property (@(posedge clk) disable iff (!active) arrival |-> !arrival_parked_same)
  else $error("second request of ctx %0d parked", arrival_ctx);

  a_held_room :
  assert property (@(posedge clk) disable iff (!active)
      xreq_valid && xreq_ready && xreq_hold |-> !held_full)
  else $error("request held with the store full");

  // Order from the port to the dispatch register, kept per context over the parking places and
  // the held store. Each taken request is listed with its chunk, and a dispatch must name the
  // chunk of its context's oldest listed request.
  localparam int unsigned Listed = PARKED + HELD + 4;

  logic [CTX_W-1:0] listed_ctx[Listed];
  logic [CHUNK_W-1:0] listed_chunk[Listed];
  logic [Listed-1:0] listed_valid;
  logic [CTX_W-1:0] all_ctx[Listed+1];
  logic [CHUNK_W-1:0] all_chunk[Listed+1];
  logic [Listed:0] all_valid;
  logic oldest_found;
  int oldest;

  always_comb begin
    for (int j = 0; j < Listed; j++) begin
      all_ctx[j]   = listed_ctx[j];
      all_chunk[j] = listed_chunk[j];
      all_valid[j] = listed_valid[j];
    end
    all_ctx[Listed] = xreq_ctx;
    all_chunk[Listed] = xreq_chunk;
    all_valid[Listed] = xreq_valid && xreq_ready;
    oldest_found = 1'b0;
    oldest = 0;
    for (int j = Listed; j >= 0; j--) begin
      if (all_valid[j] && all_ctx[j] == dispatch_ctx) begin
        oldest_found = 1'b1;
        oldest = j;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      listed_valid <= '0;
    end else begin
      int n;
      n = 0;
      for (int j = 0; j <= Listed; j++) begin
        if (all_valid[j] && !(dispatch && oldest_found && j == oldest) && n < Listed) begin
          listed_ctx[n]   <= all_ctx[j];
          listed_chunk[n] <= all_chunk[j];
          n++;
        end
      end
      for (int j = 0; j < Listed; j++) begin
        listed_valid[j] <= (j < n);
      end
    end
  end

  a_port_order :
  assert property (@(posedge clk) disable iff (!active)
      dispatch |-> oldest_found && all_chunk[oldest] == dispatch_chunk)
  else $error("ctx %0d dispatched chunk %0d out of its port order", dispatch_ctx, dispatch_chunk);

  a_listed_room :
  assert property (@(posedge clk) disable iff (!active) !listed_valid[Listed-1])
  else $error("more requests inside than the order check lists");

  // WALK END
  // Nothing of a context is left inside when its completion is released, and from then on no
  // walker bound to it is granted a read until the walker takes another request.
  logic [ALL-1:0] end_hit;
  logic [ALL-1:0] walk_ended;
  logic end_listed;

  always_comb begin
    for (int e = 0; e < ALL; e++) begin
      end_hit[e] = end_valid && engine_bound[e] && engine_ctx[e] == end_ctx;
    end
    end_listed = 1'b0;
    for (int j = 0; j <= Listed; j++) begin
      if (all_valid[j] && all_ctx[j] == end_ctx) begin
        end_listed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      walk_ended <= '0;
    end else begin
      for (int e = 0; e < ALL; e++) begin
        if (engine_start[e]) begin
          walk_ended[e] <= 1'b0;
        end else if (end_hit[e]) begin
          walk_ended[e] <= 1'b1;
        end
      end
    end
  end

  a_end_idle :
  assert property (@(posedge clk) disable iff (!active)
      end_valid |-> !end_listed && !(dispatch && dispatch_ctx == end_ctx) &&
      (end_hit & engine_busy) == '0)
  else $error("ctx %0d ended with a request still inside", end_ctx);

  for (genvar r = 0; r < (1 << TAG_W); r++) begin : g_end
    localparam int unsigned E = (r < PRP) ? r : PRP + (r - PRP) / 2;
    if (E < ALL) begin : g_tag
      a_no_read_after_end :
      assert property (@(posedge clk) disable iff (!active)
          tag_grant[r] |-> !walk_ended[E] && !end_hit[E])
      else $error("list tag %0d granted after the end of ctx %0d", r, engine_ctx[E]);
    end
  end

  a_list_wait :
  assert property (@(posedge clk) disable iff (!active) !list_wait |-> !rd_req_valid)
  else $error("list read waits while the wait flag is low");

endmodule
