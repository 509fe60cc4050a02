// Buffer reads of the host write side, each held until its pieces have landed.
module unv_dma_wr_src
  import unv_pkg::*;
  import unv_dma_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8  // buffer words in flight, a power of two
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // READ PIECES LANDED IN THE BUFFER
    input logic                   open_valid,
    input logic [    CHUNK_W-1:0] open_chunk,
    input logic                   land_valid,
    input logic [    CHUNK_W-1:0] land_chunk,
    input logic [BLK_IN_UNIT_W:0] land_count,

    // READ QUEUE HEAD
    input  logic       r_empty,
    input  unv_dma_r_t r_head,
    output logic       r_pop,

    unv_bufrd_if.src src_rd,

    // WORDS FOR THE W BEATS
    output logic               data_empty,
    output logic [HDATA_W-1:0] data_head,
    input  logic               data_pop,

    // REQUEST DONE
    output logic                      done_valid,
    input  logic                      done_ready,
    output logic        [  CTX_W-1:0] done_ctx,
    output logic        [CHUNK_W-1:0] done_chunk,
    output unv_status_t               done_status
);

  localparam int unsigned CountW = $clog2(DATA_DEPTH) + 1;

  // BUFFER READS
  logic rq_busy;
  logic [7:0] rq_word;
  logic [CountW-1:0] credit_used;
  logic [CountW-1:0] done_pending;
  logic req_load;
  logic req_done_flag;
  logic side_empty;
  logic side_full;
  logic side_done;
  logic [CTX_W+CHUNK_W+STATUS_W-1:0] side_info;
  logic report_direct;
  logic done_push;
  logic done_direct;
  logic [CTX_W+CHUNK_W+STATUS_W-1:0] done_in;
  logic done_empty;
  logic unused_done_full;
  logic [CTX_W+CHUNK_W+STATUS_W-1:0] done_head;

  // LANDED PIECES
  // A piece's write address may have left before its data is in the RAM, so its reads wait
  // until the pieces it needs have landed, counting the strobe of the cycle
  localparam int unsigned NumChunks = 1 << CHUNK_W;

  logic [BLK_IN_UNIT_W:0] landed[NumChunks];
  logic [BLK_IN_UNIT_W:0] head_landed;
  logic head_in_ram;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChunks; c++) landed[c] <= '0;
    end else begin
      for (int c = 0; c < NumChunks; c++) begin
        if (open_valid && open_chunk == CHUNK_W'(c)) begin
          landed[c] <= '0;
        end else if (land_valid && land_chunk == CHUNK_W'(c)) begin
          landed[c] <= land_count;
        end
      end
    end
  end

  // Firmware, bit-bucket and error parts need nothing landed
  assign head_landed = (land_valid && land_chunk == r_head.chunk) ? land_count :
      landed[r_head.chunk];
  assign head_in_ram = (r_head.need == '0) || (head_landed >= r_head.need);

  assign rq_busy = !r_empty;
  assign req_done_flag = r_head.done && (rq_word == r_head.last_word);
  assign req_load = rq_busy && r_head.words && head_in_ram &&
      (!src_rd.req_valid || src_rd.req_ready) &&
      (credit_used < CountW'(DATA_DEPTH)) && !side_full && !clear &&
      (!req_done_flag || (done_pending < CountW'(4)));

  // A report with no reads waits for every earlier read so reports stay in order
  assign report_direct = rq_busy && !r_head.words && side_empty && !src_rd.req_valid &&
      (done_pending < CountW'(4)) && !clear;
  assign r_pop = report_direct || (req_load && (rq_word == r_head.last_word));

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      src_rd.req_valid <= 1'b0;
    end else if (!src_rd.req_valid || src_rd.req_ready) begin
      src_rd.req_valid <= req_load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rq_word <= '0;
      credit_used <= '0;
      done_pending <= '0;
    end else begin
      if (req_load) begin
        rq_word <= (rq_word == r_head.last_word) ? 8'd0 : rq_word + 8'd1;
      end
      credit_used <= credit_used + CountW'(req_load) - CountW'(data_pop);
      done_pending <= done_pending + CountW'((req_load && req_done_flag) || report_direct) -
          CountW'(done_valid && done_ready);
    end
  end

  logic req_flag_q;
  logic [CTX_W+CHUNK_W+STATUS_W-1:0] req_info_q;

  always_ff @(posedge clk) begin
    if (req_load) begin
      src_rd.req_pi <= r_head.pi;
      src_rd.req_addr <= r_head.addr + BUF_WADDR_W'(rq_word);
      req_flag_q <= req_done_flag;
      req_info_q <= {r_head.ctx, r_head.chunk, r_head.status};
    end
  end

  unv_fifo #(
      .WIDTH(1 + CTX_W + CHUNK_W + STATUS_W),
      .DEPTH(DATA_DEPTH)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(src_rd.req_valid && src_rd.req_ready),
      .push_data({req_flag_q, req_info_q}),
      .pop(src_rd.rsp_valid),
      .head({side_done, side_info}),
      .empty(side_empty),
      .full(side_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  assign done_push = (src_rd.rsp_valid && side_done) || report_direct;
  assign done_in   = report_direct ? {r_head.ctx, r_head.chunk, r_head.status} : side_info;

  unv_fifo #(
      .WIDTH(CTX_W + CHUNK_W + STATUS_W),
      .DEPTH(4)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(done_push && !done_direct),
      .push_data(done_in),
      .pop(done_valid && done_ready && !done_empty),
      .head(done_head),
      .empty(done_empty),
      .full(unused_done_full),
      .count(),
      .entries(),
      .entry_valid()
  );

  // A report into an empty queue that is taken at once does not enter it
  assign done_direct = done_empty && done_push && done_ready;
  assign done_valid = !done_empty || done_push;
  assign {done_ctx, done_chunk, done_status} = done_empty ? done_in : done_head;

  // Buffer words waiting for the W beats
  logic unused_data_full;

  unv_fifo #(
      .WIDTH(HDATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .push(src_rd.rsp_valid),
      .push_data(src_rd.rsp_data),
      .pop(data_pop),
      .head(data_head),
      .empty(data_empty),
      .full(unused_data_full),
      .count(),
      .entries(),
      .entry_valid()
  );

endmodule
