// Free context list, filled during every clear, with a two-entry prefetch.
module unv_cmd_free
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             clear_next,
    input  logic             ret_valid,
    input  logic [CTX_W-1:0] ret_ctx,
    input  logic             ret_credit,
    output logic             ctx_free,    // pulse, a context counted by fetch came back
    input  logic             pref_pop,
    output logic             pref_valid,
    output logic [CTX_W-1:0] pref_head
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FreeCountW = $clog2(NUM_CTX + 1);

  // FREE LIST
  logic [1:0] pref_count;
  logic free_write;
  logic [CTX_W-1:0] free_write_ctx;
  logic [CtxAddrW-1:0] free_write_ptr;
  logic [CtxAddrW-1:0] free_read_ptr;
  logic [FreeCountW-1:0] free_stored;
  logic free_read;
  logic free_read_q;
  logic [CTX_W-1:0] free_rdata;
  logic fill_active;
  logic [FreeCountW-1:0] fill_count;
  logic [1:0] pref_inflight;
  logic [CTX_W-1:0] pref_ctx[2];

  // Refill every context during clear, then recycle them as they come back
  logic clear_q;

  assign fill_active = clear && clear_q && (fill_count != FreeCountW'(NUM_CTX));
  assign free_write = fill_active || (ret_valid && !clear);
  assign free_write_ctx = fill_active ? CTX_W'(fill_count) : ret_ctx;
  assign free_read = !clear && (free_stored != '0)
      && ({1'b0, pref_count} + {1'b0, pref_inflight} < 3'd2);

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CTX_W)
  ) u_free_ram (
      .clk  (clk),
      .re   (free_read),
      .raddr(free_read_ptr),
      .rdata(free_rdata),
      .we   (free_write),
      .waddr(free_write_ptr),
      .wdata(free_write_ctx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      fill_count <= '0;
      free_write_ptr <= '0;
      free_read_ptr <= '0;
      free_stored <= '0;
      free_read_q <= 1'b0;
      pref_count <= '0;
      pref_inflight <= '0;
    end else begin
      clear_q <= clear;
      if (clear && !clear_q) begin
        fill_count <= '0;
        free_write_ptr <= '0;
        free_read_ptr <= '0;
        free_stored <= '0;
      end else begin
        if (fill_active) begin
          fill_count <= fill_count + FreeCountW'(1);
        end
        if (free_write) begin
          free_write_ptr <= free_write_ptr + CtxAddrW'(1);
        end
        if (free_read) begin
          free_read_ptr <= free_read_ptr + CtxAddrW'(1);
        end
        free_stored <= free_stored + FreeCountW'(free_write) - FreeCountW'(free_read);
      end
      if (clear) begin
        free_read_q <= 1'b0;
        pref_count <= '0;
        pref_inflight <= '0;
      end else begin
        free_read_q <= free_read;
        pref_inflight <= pref_inflight + 2'(free_read) - 2'(free_read_q);
        pref_count <= pref_count + 2'(free_read_q) - 2'(pref_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      ctx_free <= 1'b0;
    end else begin
      ctx_free <= ret_valid && ret_credit;
    end
  end

  // Two-entry prefetch of free contexts, head in slot 0
  always_ff @(posedge clk) begin
    if (pref_pop) begin
      // A full prefetch has no read in flight
      if (pref_count == 2'd2) begin
        pref_ctx[0] <= pref_ctx[1];
      end else if (free_read_q) begin
        pref_ctx[0] <= free_rdata;
      end
    end else if (free_read_q) begin
      if (pref_count == 2'd0) begin
        pref_ctx[0] <= free_rdata;
      end else begin
        pref_ctx[1] <= free_rdata;
      end
    end
  end

  assign pref_head  = pref_ctx[0];
  assign pref_valid = (pref_count != 2'd0);

endmodule
