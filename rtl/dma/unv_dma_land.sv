// Read data landing: realigns each tag's beats into whole buffer words using its leftover bytes.
module unv_dma_land
  import unv_pkg::*;
#(
    parameter int unsigned NUM_RTAGS = 128,
    parameter int unsigned SLOT_W = 4,
    localparam int unsigned TagW = (NUM_RTAGS > 1) ? $clog2(NUM_RTAGS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // TAG DESCRIPTOR, WRITTEN AT ISSUE
    input logic               desc_we,
    input logic [   TagW-1:0] desc_tag,
    input logic               desc_pi,
    input logic [CHUNK_W-1:0] desc_chunk,
    input logic [       11:0] desc_boff,
    input logic [        4:0] desc_hlane,  // host address bits 4:0
    input logic [ XLEN_W-1:0] desc_len,
    input logic [ SLOT_W-1:0] desc_slot,

    // READ BEATS
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [   TagW-1:0] in_tag,
    input  logic [HDATA_W-1:0] in_data,
    input  logic               in_err,

    // BUFFER WRITES
    output logic                   land_valid,
    input  logic                   land_ready,
    input  logic [ BUF_DONE_W-1:0] land_done,
    output logic                   land_pi,
    output logic [BUF_WADDR_W-1:0] land_addr,
    output logic [    HDATA_W-1:0] land_data,
    output logic [    HSTRB_W-1:0] land_be,

    // TAG COMPLETE
    output logic              done_valid,
    output logic [  TagW-1:0] done_tag,
    output logic [SLOT_W-1:0] done_slot,
    output logic              done_err,
    output logic              busy
);

  // DESCRIPTOR LAYOUT
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic               pi;
    logic [CHUNK_W-1:0] chunk;
    logic [4:0]         rot;         // target lane minus host lane
    logic [7:0]         base;        // target word of beat 0's low part, plus one
    logic [4:0]         first_lane;
    logic [4:0]         end_lane;
    logic [7:0]         last_beat;
  } desc_t;

  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned LeftW = HDATA_W + HSTRB_W;

  desc_t desc_in;
  logic [12:0] host_end;

  assign host_end = 13'(desc_hlane) + 13'(desc_len) - 13'd1;

  always_comb begin
    desc_in.slot = desc_slot;
    desc_in.pi = desc_pi;
    desc_in.chunk = desc_chunk;
    desc_in.rot = desc_boff[4:0] - desc_hlane;
    desc_in.base = 8'((13'(desc_boff) + 13'd32 - 13'(desc_hlane)) >> 5);
    desc_in.first_lane = desc_hlane;
    desc_in.end_lane = host_end[4:0];
    desc_in.last_beat = host_end[12:5];
  end

  // B STAGE
  logic b_valid;
  logic b_step;  // 0: word of this beat, 1: tail flush after the last beat
  logic [TagW-1:0] b_tag;
  logic [HDATA_W-1:0] b_data;
  logic b_err;
  logic b_bypass;
  logic [LeftW-1:0] bypass_left;
  logic [7:0] b_index;  // the beat's number in its tag

  desc_t desc;
  logic [DescW-1:0] desc_rdata;
  logic [LeftW-1:0] left_rdata;
  logic [LeftW-1:0] left_now;
  logic [7:0] beat_index[NUM_RTAGS];
  logic [NUM_RTAGS-1:0] tag_err;

  assign desc = desc_t'(desc_rdata);
  assign left_now = b_bypass ? bypass_left : left_rdata;

  logic pop;
  logic b_done;
  logic out_free;

  assign out_free = !land_valid || land_ready;
  assign in_ready = (!b_valid || b_done) && !clear;
  assign pop = in_valid && in_ready;

  // LANE ARITHMETIC
  logic [7:0] index;
  logic final_beat;
  logic [HSTRB_W-1:0] host_mask;
  logic [HDATA_W-1:0] rot_data;
  logic [HSTRB_W-1:0] rot_mask;
  logic [HSTRB_W-1:0] low_lanes;  // lanes below rot hold bytes for the next word
  logic [HDATA_W-1:0] word_data;
  logic [HSTRB_W-1:0] word_mask;
  logic [HSTRB_W-1:0] left_mask;
  logic [6:0] word_index;
  logic need_word;
  logic need_flush;

  assign index = b_index;
  assign final_beat = (index == desc.last_beat);

  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      host_mask[lane] = !((index == 8'd0) && (5'(lane) < desc.first_lane)) &&
          !(final_beat && (5'(lane) > desc.end_lane));
      low_lanes[lane] = 5'(lane) < desc.rot;
    end
  end

  assign rot_data = HDATA_W'({b_data, b_data} >> (HDATA_W - 8 * desc.rot));
  assign rot_mask = HSTRB_W'({host_mask, host_mask} >> (6'(HSTRB_W) - 6'(desc.rot)));

  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      if (low_lanes[lane]) begin
        word_data[lane*8+:8] = left_now[lane*8+:8];
        word_mask[lane] = left_now[HDATA_W+lane] && (index != 8'd0);
      end else begin
        word_data[lane*8+:8] = rot_data[lane*8+:8];
        word_mask[lane] = rot_mask[lane];
      end
    end
  end

  assign left_mask  = rot_mask & low_lanes;
  assign word_index = 7'(desc.base + index - 8'd1);
  assign need_word  = |word_mask;
  assign need_flush = final_beat && (|left_mask);

  always_comb begin
    b_done = 1'b0;
    if (b_valid) begin
      if (!b_step) begin
        b_done = !need_flush && (!need_word || out_free);
      end else begin
        b_done = out_free;
      end
    end
  end

  // STAGE CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid  <= 1'b0;
      b_step   <= 1'b0;
      b_bypass <= 1'b0;
    end else begin
      if (b_valid && !b_step && need_flush && (!need_word || out_free)) begin
        b_step <= 1'b1;
      end
      if (b_done) begin
        b_valid <= 1'b0;
        b_step  <= 1'b0;
      end
      if (pop) begin
        b_valid  <= 1'b1;
        b_step   <= 1'b0;
        // The leftover RAM returns the old word when read in its write cycle
        b_bypass <= b_done && (b_tag == in_tag);
      end
    end
  end

  // The beat number is looked up as the beat is taken, from the progress table or, for a beat
  // of the tag that finishes this cycle, from the stage itself
  always_ff @(posedge clk) begin
    if (pop) begin
      b_tag <= in_tag;
      b_data <= in_data;
      b_err <= in_err;
      bypass_left <= {left_mask, rot_data};
      if (b_done && (b_tag == in_tag)) begin
        b_index <= final_beat ? 8'd0 : index + 8'd1;
      end else begin
        b_index <= beat_index[in_tag];
      end
    end
  end

  // PER-TAG PROGRESS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int t = 0; t < NUM_RTAGS; t++) begin
        beat_index[t] <= '0;
      end
      tag_err <= '0;
    end else if (b_done) begin
      beat_index[b_tag] <= final_beat ? 8'd0 : index + 8'd1;
      tag_err[b_tag] <= final_beat ? 1'b0 : (tag_err[b_tag] || b_err);
    end
  end

  // RAMS
  unv_ram_1r1w #(
      .DEPTH(NUM_RTAGS),
      .WIDTH(DescW)
  ) u_desc (
      .clk  (clk),
      .re   (pop),
      .raddr(in_tag),
      .rdata(desc_rdata),
      .we   (desc_we),
      .waddr(desc_tag),
      .wdata(desc_in)
  );

  unv_ram_1r1w #(
      .DEPTH(NUM_RTAGS),
      .WIDTH(LeftW)
  ) u_leftover (
      .clk  (clk),
      .re   (pop),
      .raddr(in_tag),
      .rdata(left_rdata),
      .we   (b_done),
      .waddr(b_tag),
      .wdata({left_mask, rot_data})
  );

  // BUFFER WRITE REGISTER
  // A tag is reported only once the write holding its last byte is in the RAM. Every write
  // taken by the buffer waits in the written queue until the buffer reports it, and the last
  // write of a tag carries the report. The last beat always carries a byte, so it always loads
  // a word or a flush.
  localparam int unsigned WrittenDepth = 32;  // the buffer holds no more landing words

  typedef struct packed {
    logic              final_write;
    logic [TagW-1:0]   tag;
    logic [SLOT_W-1:0] slot;
    logic              err;
  } written_t;

  logic load_word;
  logic load_flush;
  logic load_final;
  logic out_final;
  logic [TagW-1:0] out_tag;
  logic [SLOT_W-1:0] out_slot;
  logic out_err;
  written_t written_new;
  written_t written_head;
  logic written_pop;
  logic written_empty;
  logic written_full_unused;
  logic [$clog2(WrittenDepth + 1)-1:0] written_count_unused;
  written_t written_entries_unused[WrittenDepth];
  logic [WrittenDepth-1:0] written_entry_valid_unused;

  assign load_word  = b_valid && !b_step && need_word && out_free;
  assign load_flush = b_valid && b_step && out_free;
  assign load_final = final_beat && ((load_word && !need_flush) || load_flush);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      land_valid <= 1'b0;
      out_final  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= written_pop && written_head.final_write;
      if (out_free) begin
        land_valid <= load_word || load_flush;
        out_final  <= load_final;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_final) begin
      out_tag  <= b_tag;
      out_slot <= desc.slot;
      out_err  <= tag_err[b_tag] || b_err;
    end
    if (written_pop) begin
      done_tag  <= written_head.tag;
      done_slot <= written_head.slot;
      done_err  <= written_head.err;
    end
  end

  assign written_new = '{final_write: out_final, tag: out_tag, slot: out_slot, err: out_err};

  // The buffer reports one landing word a cycle at most, and what it finishes during a clear
  // is dropped with the queue
  assign written_pop = (land_done != '0) && !written_empty && !clear;

  unv_fifo #(
      .WIDTH($bits(written_t)),
      .DEPTH(WrittenDepth)
  ) u_written (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (land_valid && land_ready),
      .push_data  (written_new),
      .pop        (written_pop),
      .head       (written_head),
      .empty      (written_empty),
      .full       (written_full_unused),
      .count      (written_count_unused),
      .entries    (written_entries_unused),
      .entry_valid(written_entry_valid_unused)
  );

  always_ff @(posedge clk) begin
    if (load_word || load_flush) begin
      land_pi <= desc.pi;
      if (load_word) begin
        land_data <= word_data;
        land_be   <= word_mask;
      end else begin
        land_data <= rot_data;
        land_be   <= left_mask;
      end
      if (desc.pi) begin
        land_addr <= BUF_WADDR_W'({desc.chunk, load_word ? word_index[0] : !word_index[0]});
      end else begin
        land_addr <= {desc.chunk, load_word ? word_index[6:0] : word_index[6:0] + 7'd1};
      end
    end
  end

  assign busy = b_valid || land_valid || !written_empty;

endmodule
