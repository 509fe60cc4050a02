// W beats of the ordered write queue: pieces shifted into host lanes and joined, and single beats.
module unv_dma_wbeat
  import unv_pkg::*;
  import unv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Pieces of bursts whose address has left
    input  logic       burst_valid,
    input  unv_dma_w_t burst_entry,
    output logic       burst_pop,

    // Buffer words in burst order
    input  logic               word_valid,
    input  logic [HDATA_W-1:0] word,
    output logic               word_pop,

    // AXI W CHANNEL
    output logic [HDATA_W-1:0] wdata,
    output logic [HSTRB_W-1:0] wstrb,
    output logic               wlast,
    output logic               wvalid,
    input  logic               wready,

    output logic cqe_beat_done,
    output logic irq_beat_done
);

  logic w_active;
  unv_dma_w_t burst;
  logic [7:0] beat;
  logic [8:0] words_used;
  logic [HDATA_W-1:0] prev_word;
  logic aligned;
  logic preload;
  logic [4:0] shift;
  logic out_free;
  logic start_burst;
  logic burst_end;
  logic [8:0] words_needed;
  logic need_pop;
  logic emit;
  logic preload_step;
  logic [HDATA_W-1:0] cur_word;
  logic [HDATA_W-1:0] beat_data;
  logic [HSTRB_W-1:0] strobe;
  logic piece_end_beat;
  logic hold;
  logic [HDATA_W-1:0] pend_data;
  logic [HSTRB_W-1:0] pend_strb;  // partial beat of the piece before, zero when none
  logic [HDATA_W-1:0] merged_data;
  logic [HSTRB_W-1:0] merged_strb;

  assign out_free = !wvalid || wready;
  // The next piece starts with the last beat of the one before
  assign piece_end_beat = (beat == burst.last_beat);
  assign burst_end = emit && (burst.single || piece_end_beat);
  assign start_burst = (!w_active || burst_end) && burst_valid && !clear;
  assign burst_pop = start_burst;
  // A burst whose source and host lanes agree sends each word as it is, with no preload cycle
  assign aligned = (burst.src_lane == burst.host_lane);
  assign preload = (burst.src_lane > burst.host_lane);
  assign shift = burst.src_lane - burst.host_lane;

  always_comb begin
    words_needed = 9'(beat) + (preload ? 9'd2 : 9'd1);
    if (words_needed > 9'(burst.last_word) + 9'd1) begin
      words_needed = 9'(burst.last_word) + 9'd1;
    end
  end

  assign preload_step = w_active && !burst.single && preload && (words_used == '0) && word_valid;
  assign need_pop = (words_used < words_needed);
  assign emit = w_active && out_free && (burst.single ||
      (!(preload && words_used == '0) && (!need_pop || word_valid)));
  assign word_pop = preload_step || (emit && !burst.single && need_pop);
  assign cur_word = need_pop ? word : '0;
  assign beat_data = aligned ? cur_word : HDATA_W'({cur_word, prev_word} >> (8 * shift));

  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      strobe[lane] = !((beat == 8'd0) && (5'(lane) < burst.host_lane)) &&
          !((beat == burst.last_beat) && (5'(lane) > burst.end_lane));
    end
  end

  // JOINING
  // The partial last beat of a piece that does not close its burst waits for the next piece
  // of the burst, whose first beat fills the lanes above it.
  assign hold = !burst.single && piece_end_beat && !burst.close && (burst.end_lane != 5'd31);

  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      merged_data[lane*8+:8] = pend_strb[lane] ? pend_data[lane*8+:8] : beat_data[lane*8+:8];
    end
  end
  assign merged_strb = pend_strb | strobe;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_strb <= '0;
    end else if (emit) begin
      pend_strb <= hold ? merged_strb : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && hold) begin
      pend_data <= merged_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w_active <= 1'b0;
      beat <= '0;
      words_used <= '0;
    end else begin
      if (start_burst) begin
        w_active <= 1'b1;
        beat <= '0;
        words_used <= '0;
      end else begin
        if (preload_step) begin
          words_used <= 9'd1;
        end
        if (emit) begin
          beat <= beat + 8'd1;
          words_used <= words_used + 9'(word_pop);
          if (burst_end) begin
            w_active <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_burst) begin
      burst <= burst_entry;
    end
    if (word_pop) begin
      prev_word <= word;
    end
  end

  // BEAT REGISTER
  logic w_single;
  logic w_irq;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wvalid <= 1'b0;
    end else if (out_free) begin
      wvalid <= emit && !hold;
    end
  end

  // A flush sends the held beat as the burst's last, or an empty beat when none is held. A held
  // beat also loads the register, which then stays invalid, to keep the hold off the enable.
  always_ff @(posedge clk) begin
    if (emit) begin
      w_single <= burst.single && !burst.flush;
      w_irq <= burst.irq;
      if (burst.flush) begin
        wdata <= pend_data;
        wstrb <= pend_strb;
        wlast <= 1'b1;
      end else if (burst.single) begin
        wdata <= HDATA_W'(burst.data) << (8 * burst.host_lane);
        wstrb <= HSTRB_W'((33'd1 << burst.bytes) - 33'd1) << burst.host_lane;
        wlast <= 1'b1;
      end else begin
        wdata <= merged_data;
        wstrb <= merged_strb;
        wlast <= piece_end_beat && burst.close;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqe_beat_done <= 1'b0;
      irq_beat_done <= 1'b0;
    end else begin
      cqe_beat_done <= wvalid && wready && w_single && !w_irq;
      irq_beat_done <= wvalid && wready && w_single && w_irq;
    end
  end

endmodule
