// One buffer bank: word reads, full writes and read-merge-write of partial words.
module unv_buf_bank
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned HOLD_LIMIT = 8,  // cycles a held merged word waits for a free slot
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               op_valid,
    input  logic               op_write,
    input  logic               op_partial,        // some byte enables clear
    input  logic               op_defer,          // a partial write whose write-back may wait
    input  logic [  AddrW-1:0] op_addr,
    input  logic [HSTRB_W-1:0] op_be,             // the cycle after the op
    input  logic [HDATA_W-1:0] op_wdata,          // the cycle after the op
    output logic               busy,              // write-back slot, grant nothing this cycle
    output logic               deferred_done,     // a deferred write-back reaches the RAM
    output logic [        3:0] merge_valid,       // stages 0 to 2 and the held word
    output logic [  AddrW-1:0] merge_addr   [4],
    output logic [HDATA_W-1:0] rdata
);

  // ACCESS STAGE
  logic               ram_ce;
  logic               ram_we;
  logic [  AddrW-1:0] ram_addr;
  logic [HDATA_W-1:0] ram_wdata;
  logic [HDATA_W-1:0] ram_rdata;
  logic               write_back;
  logic [HDATA_W-1:0] merged_word;

  // Partial writes travel beside the read for three cycles. Their data comes a cycle after
  // the op, so the data stages start at the second.
  logic [        2:0] rmw_valid;
  logic [        2:0] rmw_defer;
  logic [  AddrW-1:0] rmw_addr    [  3];
  logic [HDATA_W-1:0] rmw_wdata   [1:2];
  logic [HSTRB_W-1:0] rmw_be      [1:2];
  logic               partial;
  logic [HDATA_W-1:0] bit_mask;
  logic [HDATA_W-1:0] merged;

  assign partial = op_write && op_partial;

  // WRITE-BACK SLOT
  // A merged word is written in a cycle with no op. A deferrable one that finds the bank in
  // use waits in the held register, and the slot is forced (busy) once it has waited
  // HOLD_LIMIT cycles or the next partial write reaches stage 2. Any other partial write is
  // written from stage 2 in a forced slot, because its requester counts its report from the
  // pop. The arbiter keeps every access off the held row, as for stages 1 and 2.
  localparam int unsigned AgeW = $clog2(HOLD_LIMIT + 1);

  logic               held_valid;
  logic [  AddrW-1:0] held_addr;
  logic [HDATA_W-1:0] held_word;
  logic [   AgeW-1:0] held_age;
  logic               fixed_now;  // a partial write that may not wait is at stage 2
  logic               back_go;  // a write-back takes the RAM in this cycle
  logic               from_held;
  logic               fresh_held;  // the word of stage 2 moves to the held register
  logic               held_next;
  logic [   AgeW-1:0] age_next;
  logic               force_next;
  logic               back_deferred;

  assign fixed_now = rmw_valid[2] && !rmw_defer[2];
  assign back_go = (held_valid || rmw_valid[2]) && !op_valid;
  assign from_held = held_valid && !fixed_now;
  assign fresh_held = rmw_valid[2] && rmw_defer[2] && (held_valid || !back_go);
  assign held_next = fresh_held || (held_valid && !(back_go && from_held));
  assign age_next   = fresh_held ? '0 :
      (held_age == AgeW'(HOLD_LIMIT)) ? held_age : held_age + AgeW'(1);
  assign force_next = (rmw_valid[1] && !rmw_defer[1]) ||
      (held_next && (rmw_valid[1] || (age_next >= AgeW'(HOLD_LIMIT))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_ce        <= 1'b0;
      rmw_valid     <= '0;
      write_back    <= 1'b0;
      back_deferred <= 1'b0;
      held_valid    <= 1'b0;
      busy          <= 1'b0;
    end else begin
      ram_ce        <= op_valid || back_go;
      rmw_valid     <= {rmw_valid[1:0], op_valid && partial};
      write_back    <= back_go;
      back_deferred <= back_go && (from_held || rmw_defer[2]);
      held_valid    <= held_next;
      busy          <= force_next;
    end
  end

  // A deferrable word at stage 2 is loaded whether or not it goes, since a held one then
  // always leaves, so the wide registers are enabled from flops only
  always_ff @(posedge clk) begin
    if (rmw_valid[2] && rmw_defer[2]) begin
      held_addr <= rmw_addr[2];
      held_word <= merged;
    end
    held_age    <= age_next;
    merged_word <= from_held ? held_word : merged;
  end

  always_ff @(posedge clk) begin
    if (back_go) begin
      ram_we   <= 1'b1;
      ram_addr <= from_held ? held_addr : rmw_addr[2];
    end else begin
      ram_we   <= op_write && !partial;
      ram_addr <= op_addr;
    end
    rmw_defer    <= {rmw_defer[1:0], op_defer};
    rmw_addr[0]  <= op_addr;
    rmw_addr[1]  <= rmw_addr[0];
    rmw_addr[2]  <= rmw_addr[1];
    rmw_wdata[1] <= op_wdata;
    rmw_be[1]    <= op_be;
    rmw_wdata[2] <= rmw_wdata[1];
    rmw_be[2]    <= rmw_be[1];
  end

  // The write data reaches the RAM from flops through this mux in the access cycle
  assign ram_wdata = write_back ? merged_word : op_wdata;

  unv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HDATA_W)
  ) ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ DATA REGISTER
  always_ff @(posedge clk) begin
    rdata <= ram_rdata;
  end

  // MERGE
  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      bit_mask[lane*8+:8] = {8{rmw_be[2][lane]}};
    end
    merged = (rdata & ~bit_mask) | (rmw_wdata[2] & bit_mask);
  end

  assign deferred_done = back_deferred;
  assign merge_valid = {held_valid, rmw_valid};
  assign merge_addr[0:2] = rmw_addr;
  assign merge_addr[3] = held_addr;

endmodule
