// Mailbox of commands waiting for firmware, kept in a one-port RAM.
module unv_fw_mbox
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      clear_next,
    input  logic          [GEN_W-1:0] gen,
           unv_mbox_if.fw             mbox,
    input  logic                      pop,          // latch the next entry into the head registers
    output logic          [     15:0] count,
    output logic                      head_valid,
    output unv_handle_t               head_handle,
    output logic          [QID_W-1:0] head_sqid,
    output unv_sqe_t                  head_sqe
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = GEN_W + CTX_W + QID_W + SQE_W;

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [CTX_W-1:0] ctx;
    logic [QID_W-1:0] sqid;
    unv_sqe_t         sqe;
  } entry_t;

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W:0] fill;
  logic [PTR_W:0] fill_d;
  logic ready_q;
  logic pop_pending;
  logic read_issue;
  logic read_landed;
  logic push;
  entry_t wr_entry;
  logic [ENTRY_W-1:0] ram_rdata;
  entry_t rd_entry;

  // PUSH HAS THE PORT, A POP READ WAITS FOR A FREE CYCLE
  // The ready is a flop that says there is room next cycle, and it is low in the clear
  assign push = mbox.valid && ready_q;
  assign mbox.ready = ready_q;
  assign read_issue = pop_pending && !push && (fill != '0);
  assign fill_d = clear ? '0 : fill + (PTR_W + 1)'(push) - (PTR_W + 1)'(read_issue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !clear_next && (fill_d != (PTR_W + 1)'(DEPTH));
    end
  end

  assign wr_entry.gen  = gen;
  assign wr_entry.ctx  = mbox.ctx;
  assign wr_entry.sqid = mbox.sqid;
  assign wr_entry.sqe  = mbox.sqe;

  unv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .ce   (push || read_issue),
      .we   (push),
      .addr (push ? wr_ptr : rd_ptr),
      .wdata(wr_entry),
      .rdata(ram_rdata)
  );

  assign rd_entry = entry_t'(ram_rdata);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill <= '0;
      pop_pending <= 1'b0;
      read_landed <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      read_landed <= read_issue;
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      fill <= fill_d;

      if (pop) begin
        // An empty mailbox answers a pop with the valid bit clear
        pop_pending <= (fill != '0) || push;
        head_valid  <= 1'b0;
      end else if (read_issue) begin
        pop_pending <= 1'b0;
      end
      if (read_landed) begin
        head_valid <= 1'b1;
      end
    end
  end

  // HEAD REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_handle <= '0;
      head_sqid <= '0;
      head_sqe <= '0;
    end else if (read_landed) begin
      head_handle.gen <= rd_entry.gen;
      head_handle.ctx <= rd_entry.ctx;
      head_sqid <= rd_entry.sqid;
      head_sqe <= rd_entry.sqe;
    end
  end

  assign count = 16'(fill);

endmodule
