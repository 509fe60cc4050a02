// Landing buffer, read tag table and in-order SQE delivery of the fetch unit.
module unv_fetch_land
  import unv_pkg::*;
#(
    parameter  int unsigned NQ        = 129,
    parameter  int unsigned NUM_TAGS  = FTAG_NUM,
    parameter  int unsigned LAND_SQES = 128,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned QW        = (NQ > 1) ? $clog2(NQ) : 1,
    localparam int unsigned TagW      = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam int unsigned LandW     = (LAND_SQES > 1) ? $clog2(LAND_SQES) : 1,
    localparam int unsigned CountW    = 7
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // Burst committed by the grant pipeline
    input  logic              commit,
    input  logic [    QW-1:0] commit_qid,
    input  logic [ QSZ_W-1:0] commit_fhead,
    input  logic [CountW-1:0] commit_count,
    output logic [  TagW-1:0] alloc_tag,     // tag the next commit takes
    output logic              release_tag,   // a burst left the tag table last cycle
    output logic [CountW-1:0] release_count,

    // Read data from the DMA unit
    input logic               rsp_valid,
    input logic [   TagW-1:0] rsp_tag,
    input logic [HDATA_W-1:0] rsp_data,
    input logic               rsp_last,
    input logic               rsp_err,

    // Burst dropped at the head, with or without a read error
    input  logic [    NQ-1:0] stopped,
    input  logic              evt_busy,
    output logic              drop,
    output logic              drop_err,
    output logic [    QW-1:0] drop_qid,
    output logic [ QSZ_W-1:0] drop_fhead,
    output logic [CountW-1:0] drop_count,

    // SQEs in grant order
    output logic              sqe_valid,
    input  logic              sqe_ready,
    output logic     [QW-1:0] sqe_qid,
    output unv_sqe_t          sqe_entry,
    output logic              busy        // a committed burst is not yet delivered or dropped
);

  localparam int unsigned BeatW = LandW + 1;

  typedef struct packed {
    logic [QW-1:0]     qid;
    logic [QSZ_W-1:0]  fhead;
    logic [LandW-1:0]  land;
    logic [CountW-1:0] count;
    logic [BeatW-1:0]  beats;
    logic              err;
    logic              done;
  } tag_t;

  typedef struct packed {
    logic [QW-1:0] qid;
    unv_sqe_t      entry;
  } out_t;

  // TAG TABLE STATE
  logic [      TagW:0] tag_alloc;
  logic [      TagW:0] tag_free;
  logic [      TagW:0] tags_used;
  logic [   LandW-1:0] land_alloc;
  tag_t [NUM_TAGS-1:0] tags;

  assign tags_used = tag_alloc - tag_free;
  assign alloc_tag = tag_alloc[TagW-1:0];

  // LANDING BUFFER
  // Two beats an SQE. Beats of one tag arrive in address order, so a per-tag beat count
  // gives each one its place. Read data is registered before the tag table is looked up,
  // because the tag comes from the DMA unit's response routing late in the cycle.
  logic               beat_valid;
  logic [   TagW-1:0] beat_tag;
  logic [HDATA_W-1:0] beat_data;
  logic               beat_last;
  logic               beat_err;
  logic [  BeatW-1:0] land_waddr;
  logic               land_re;
  logic [  BeatW-1:0] land_raddr;
  logic [HDATA_W-1:0] land_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      beat_tag  <= rsp_tag;
      beat_data <= rsp_data;
      beat_last <= rsp_last;
      beat_err  <= rsp_err;
    end
  end

  assign land_waddr = {tags[beat_tag].land, 1'b0} + tags[beat_tag].beats;

  // The looked-up address is registered once more in front of the RAM, because the tag table
  // read and the add leave too little of the cycle for the macro's address setup. Delivery
  // starts one cycle after the last beat is registered above and reads the burst from its
  // first beat, so every beat is written before it is read.
  logic               land_we_q;
  logic [  BeatW-1:0] land_waddr_q;
  logic [HDATA_W-1:0] land_wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      land_we_q <= 1'b0;
    end else begin
      land_we_q <= beat_valid && !beat_err;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      land_waddr_q <= land_waddr;
      land_wdata_q <= beat_data;
    end
  end

  unv_ram_1r1w #(
      .DEPTH(2 * LAND_SQES),
      .WIDTH(HDATA_W)
  ) u_land (
      .clk  (clk),
      .re   (land_re),
      .raddr(land_raddr),
      .rdata(land_rdata),
      .we   (land_we_q),
      .waddr(land_waddr_q),
      .wdata(land_wdata_q)
  );

  // DELIVERY
  // Bursts leave in grant order, which keeps every SQ in order and frees tags and landing
  // space in the order they were taken.
  // The beat count and landing slot of the head burst are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                           head_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           head_ready;
  logic                           head_drop;
  logic [             CountW-1:0] deliver_index;
  logic                           deliver_half;
  logic                           deliver_step;
  logic                           deliver_last;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [                    1:0] sqe_building;
  logic                           half_valid;
  logic                           half_second;
  logic [                 QW-1:0] half_qid;
  logic [            HDATA_W-1:0] low_half;
  logic                           out_push;
  logic                           out_pop;

  assign head_tag = tags[tag_free[TagW-1:0]];
  assign head_ready = (tags_used != '0) && head_tag.done;
  assign head_drop = head_tag.err || ((int'(head_tag.qid) < NQ) ? stopped[head_tag.qid] : 1'b1);
  assign drop = head_ready && head_drop && !(head_tag.err && evt_busy);
  assign drop_err = head_tag.err;
  assign drop_qid = head_tag.qid;
  assign drop_fhead = head_tag.fhead;
  assign drop_count = head_tag.count;
  assign deliver_step = head_ready && !head_drop
      && (deliver_half || ((int'(out_count) + int'(sqe_building)) < OUT_DEPTH));
  assign deliver_last = deliver_step && deliver_half && (deliver_index + 1'b1 == head_tag.count);
  assign land_re = deliver_step;

  // Landing space is taken and freed in grant order, so the head burst starts where the one
  // before it ended. The read address is kept in a register that steps with every beat read and
  // skips a dropped burst, which keeps the tag table lookup away from the RAM's address pins.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      land_raddr <= '0;
    end else if (deliver_step) begin
      land_raddr <= land_raddr + 1'b1;
    end else if (drop) begin
      land_raddr <= land_raddr + {head_tag.count[LandW-1:0], 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      deliver_index <= '0;
      deliver_half  <= 1'b0;
    end else if (deliver_last) begin
      deliver_index <= '0;
      deliver_half  <= 1'b0;
    end else if (deliver_step) begin
      deliver_half <= !deliver_half;
      if (deliver_half) begin
        deliver_index <= deliver_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      half_valid   <= 1'b0;
      half_second  <= 1'b0;
      sqe_building <= '0;
    end else begin
      half_valid   <= deliver_step;
      half_second  <= deliver_half;
      sqe_building <= sqe_building + 2'(deliver_step && !deliver_half) - 2'(out_push);
    end
  end

  always_ff @(posedge clk) begin
    if (deliver_step) begin
      half_qid <= head_tag.qid;
    end
    if (half_valid && !half_second) begin
      low_half <= land_rdata;
    end
  end

  assign out_push = half_valid && half_second;

  // OUTPUT FIFO
  out_t out_in;
  out_t out_head;
  logic out_empty;

  assign out_in.qid = half_qid;
  assign out_in.entry = {land_rdata, low_half};
  assign out_pop = sqe_valid && sqe_ready;
  assign sqe_valid = !out_empty;
  assign sqe_qid = out_head.qid;
  assign sqe_entry = out_head.entry;
  assign busy = (tag_alloc != tag_free) || half_valid || !out_empty;

  unv_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH),
      .HEAD_REG(1'b1)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear || clear_next),
      .push       (out_push),
      .push_data  (out_in),
      .pop        (out_pop),
      .head       (out_head),
      .empty      (out_empty),
      .full       (),
      .count      (out_count),
      .entries    (),
      .entry_valid()
  );

  // TAG TABLE
  // A released burst is reported a cycle late, from registers, to keep the head tag lookup
  // off the fetch unit's credit adders.
  logic release_now;

  assign release_now = deliver_last || drop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      release_tag <= 1'b0;
    end else begin
      release_tag <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      release_count <= head_tag.count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_alloc  <= '0;
      tag_free   <= '0;
      land_alloc <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tags[t].done  <= 1'b0;
        tags[t].err   <= 1'b0;
        tags[t].beats <= '0;
      end
    end else begin
      if (commit) begin
        tags[tag_alloc[TagW-1:0]].qid <= commit_qid;
        tags[tag_alloc[TagW-1:0]].fhead <= commit_fhead;
        tags[tag_alloc[TagW-1:0]].land <= land_alloc;
        tags[tag_alloc[TagW-1:0]].count <= commit_count;
        tags[tag_alloc[TagW-1:0]].beats <= '0;
        tags[tag_alloc[TagW-1:0]].err <= 1'b0;
        tags[tag_alloc[TagW-1:0]].done <= 1'b0;
        tag_alloc <= tag_alloc + 1'b1;
        land_alloc <= land_alloc + LandW'(commit_count);
      end

      if (beat_valid) begin
        tags[beat_tag].beats <= tags[beat_tag].beats + 1'b1;
        if (beat_err) begin
          tags[beat_tag].err <= 1'b1;
        end
        if (beat_last) begin
          tags[beat_tag].done <= 1'b1;
        end
      end

      if (release_now) begin
        tags[tag_free[TagW-1:0]].done <= 1'b0;
        tag_free <= tag_free + 1'b1;
      end
    end
  end

endmodule
