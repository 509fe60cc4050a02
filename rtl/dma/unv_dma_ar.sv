// Host read address channel shared by fetch, list and data reads, and the client read responses.
module unv_dma_ar
  import unv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,
    input logic hold_new,    // quiesce or bus mastering off

    // Client reads
    unv_rd_if.dma fetch_rd,
    unv_rd_if.dma list_rd,

    // Data reads, one tag each
    input  logic               data_valid,
    input  logic [  HID_W-1:0] data_tag,
    input  logic [HADDR_W-1:0] data_addr,
    input  logic [        7:0] data_len,    // beats minus one
    output logic               data_pop,

    // AXI READ CHANNELS
    output logic [  HID_W-1:0] arid,
    output logic [HADDR_W-1:0] araddr,
    output logic [        7:0] arlen,
    output logic               arvalid,
    input  logic               arready,
    input  logic               r_take,
    input  logic [  HID_W-1:0] rid,
    input  logic [HDATA_W-1:0] rdata,
    input  logic               rerr,     // SLVERR or DECERR
    input  logic               rlast
);

  localparam int unsigned FetchTagW = FTAG_W;
  localparam int unsigned ListTagW = LTAG_W;

  // CLIENT REQUEST REGISTERS
  logic fetch_held;
  logic fetch_open;  // !fetch_held outside the clear, kept apart for the ready alone
  logic [HADDR_W-1:0] fetch_addr;
  logic [XLEN_W-1:0] fetch_len;
  logic [FetchTagW-1:0] fetch_tag;
  logic list_held;
  logic list_open;
  logic [HADDR_W-1:0] list_addr;
  logic [XLEN_W-1:0] list_len;
  logic [ListTagW-1:0] list_tag;

  assign fetch_rd.req_ready = fetch_open;
  assign list_rd.req_ready  = list_open;

  // ARBITER: fetch, then list, then data
  logic ar_free;
  logic ar_load;
  logic pick_fetch;
  logic pick_list;
  logic pick_data;

  assign ar_free = (!arvalid || arready) && !hold_new && !clear;
  assign pick_fetch = ar_free && fetch_held;
  assign pick_list = ar_free && !fetch_held && list_held;
  assign pick_data = ar_free && !fetch_held && !list_held && data_valid;
  assign ar_load = pick_fetch || pick_list || pick_data;
  assign data_pop = pick_data;

  function automatic logic [7:0] beats_minus_one(logic [4:0] lane, logic [XLEN_W-1:0] len);
    return 8'((13'(lane) + 13'(len) - 13'd1) >> 5);
  endfunction

  // The readies are registers of their own, low in the clear's cycles.
  // The held flags fan out to the arbiter and the request registers, and the fetch ready
  // reaches the whole of fetch's issue stage. The held flags are dropped in the clear's last
  // cycle, so the readies open with them.
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      fetch_open <= 1'b0;
      list_open  <= 1'b0;
    end else if (clear) begin
      fetch_open <= 1'b1;
      list_open  <= 1'b1;
    end else begin
      if (fetch_rd.req_valid && fetch_rd.req_ready) begin
        fetch_open <= 1'b0;
      end else if (pick_fetch) begin
        fetch_open <= 1'b1;
      end
      if (list_rd.req_valid && list_rd.req_ready) begin
        list_open <= 1'b0;
      end else if (pick_list) begin
        list_open <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_held <= 1'b0;
      list_held  <= 1'b0;
    end else begin
      if (fetch_rd.req_valid && fetch_rd.req_ready) begin
        fetch_held <= 1'b1;
      end else if (pick_fetch) begin
        fetch_held <= 1'b0;
      end
      if (list_rd.req_valid && list_rd.req_ready) begin
        list_held <= 1'b1;
      end else if (pick_list) begin
        list_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_rd.req_valid && fetch_rd.req_ready) begin
      fetch_addr <= fetch_rd.req_addr;
      fetch_len  <= fetch_rd.req_len;
      fetch_tag  <= fetch_rd.req_tag;
    end
    if (list_rd.req_valid && list_rd.req_ready) begin
      list_addr <= list_rd.req_addr;
      list_len  <= list_rd.req_len;
      list_tag  <= list_rd.req_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (arvalid && arready) begin
      arvalid <= ar_load;
    end else if (!arvalid) begin
      arvalid <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      if (pick_fetch) begin
        arid   <= ARID_FETCH_BASE | HID_W'(fetch_tag);
        araddr <= fetch_addr;
        arlen  <= beats_minus_one(fetch_addr[4:0], fetch_len);
      end else if (pick_list) begin
        arid   <= ARID_LIST_BASE | HID_W'(list_tag);
        araddr <= list_addr;
        arlen  <= beats_minus_one(list_addr[4:0], list_len);
      end else begin
        arid   <= ARID_DATA_BASE | data_tag;
        araddr <= data_addr;
        arlen  <= data_len;
      end
    end
  end

  // CLIENT RESPONSES
  // A sticky error makes the last beat report any failed beat of the read
  logic r_fetch;
  logic r_list;
  logic [(1<<FetchTagW)-1:0] fetch_err;
  logic [(1<<ListTagW)-1:0] list_err;

  assign r_fetch = (rid[HID_W-1:FetchTagW] == ARID_FETCH_BASE[HID_W-1:FetchTagW]);
  assign r_list  = (rid[HID_W-1:ListTagW] == ARID_LIST_BASE[HID_W-1:ListTagW]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      fetch_rd.rsp_valid <= 1'b0;
      list_rd.rsp_valid  <= 1'b0;
    end else begin
      fetch_rd.rsp_valid <= r_take && r_fetch;
      list_rd.rsp_valid  <= r_take && r_list;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_err <= '0;
      list_err  <= '0;
    end else begin
      if (r_take && r_fetch) begin
        fetch_err[FetchTagW'(rid)] <= rlast ? 1'b0 : (fetch_err[FetchTagW'(rid)] || rerr);
      end
      if (r_take && r_list) begin
        list_err[ListTagW'(rid)] <= rlast ? 1'b0 : (list_err[ListTagW'(rid)] || rerr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      fetch_rd.rsp_tag  <= FetchTagW'(rid);
      fetch_rd.rsp_data <= rdata;
      fetch_rd.rsp_last <= rlast;
      fetch_rd.rsp_err  <= rerr || fetch_err[FetchTagW'(rid)];
      list_rd.rsp_tag   <= ListTagW'(rid);
      list_rd.rsp_data  <= rdata;
      list_rd.rsp_last  <= rlast;
      list_rd.rsp_err   <= rerr || list_err[ListTagW'(rid)];
    end
  end

endmodule
