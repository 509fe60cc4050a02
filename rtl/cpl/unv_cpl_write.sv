// CQE writes in slot order and the interrupt events that follow them.
module unv_cpl_write
  import unv_pkg::*;
#(
    parameter  int unsigned NQ         = 129,
    parameter  int unsigned NUM_CTX    = 1024,
    parameter  int unsigned BASE_DEPTH = 4,
    localparam int unsigned CqW        = (NQ > 1) ? $clog2(NQ) : 1,
    localparam int unsigned CtxW       = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // Slot decision from the slot stage
    input logic slot_valid,
    output logic slot_room,
    input logic slot_take,  // else parked
    input logic slot_known,  // base given, no base response belongs to it
    input logic [HADDR_W-1:12] slot_page,
    input logic [HADDR_W-1:20] slot_upper_inc,
    input unv_cplreq_t slot_req,
    input logic [CqW-1:0] slot_cq,
    input logic [QSZ_W-1:0] slot_tail,
    input logic slot_phase,

    // Base responses owed to slot decisions, in request order
    input  logic                base_push,
    input  logic [HADDR_W-1:12] base_page,
    input  logic [HADDR_W-1:20] base_upper_inc,
    output logic                base_pop,

    // Queue state read for the CQE and its interrupt
    input logic [NQ-1:0][QSZ_W-1:0] sq_head,
    input logic [NQ-1:0][VEC_W-1:0] cq_vector,
    input logic [NQ-1:0]            cq_ien,

    unv_hwr_if.client cqe_wr,
    unv_irqev_if.cpl  irqev,

    output logic [QID_W-1:0] cqe_sqid,    // SQ of the CQE on the port
    output logic             done_valid,
    output logic [CTX_W-1:0] done_ctx,
    output logic             busy         // a slot decision or CQE whose beat has not left
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned BeatsW = 4;  // CQEs taken by dma whose beat has not left
  localparam int unsigned IrqDepth = 4;
  localparam logic [4:0] CqeBytes = 5'd16;

  typedef logic [QSZ_W-1:0] ptr_t;

  typedef struct packed {
    logic [HADDR_W-1:12] page;
    logic [HADDR_W-1:20] upper_inc;  // page bits above the tail's reach, plus one
  } base_t;

  // Slot decision, in the order the base addresses were requested
  typedef struct packed {
    logic           take;   // else parked, only its base response is dropped
    logic           known;  // base came from the cache, no response belongs to it
    base_t          base;
    unv_cplreq_t    req;
    logic [CqW-1:0] cq;
    ptr_t           tail;
    logic           phase;
  } outcome_t;

  typedef struct packed {
    logic [QID_W-1:0] cqid;
    logic [VEC_W-1:0] vector;
    logic             ien;
  } irq_t;

  // OUTCOME AND BASE FIFOS
  outcome_t out_in;
  outcome_t out_head;
  base_t    base_in;
  base_t    base_head;
  logic     out_empty;
  logic     out_full;
  logic     base_empty;
  logic     base_full_unused;
  logic     out_push;
  logic     out_direct;
  logic     w_pop;

  always_comb begin
    out_in.take = slot_take;
    out_in.known = slot_known;
    out_in.base.page = slot_page;
    out_in.base.upper_inc = slot_upper_inc;
    out_in.req = slot_req;
    out_in.cq = slot_cq;
    out_in.tail = slot_tail;
    out_in.phase = slot_phase;
    base_in.page = base_page;
    base_in.upper_inc = base_upper_inc;
  end

  assign slot_room = !out_full;
  assign out_push  = slot_valid && !out_direct;

  unv_fifo #(
      .WIDTH($bits(outcome_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (out_push),
      .push_data  (out_in),
      .pop        (w_pop),
      .head       (out_head),
      .empty      (out_empty),
      .full       (out_full),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  unv_fifo #(
      .WIDTH($bits(base_t)),
      .DEPTH(BASE_DEPTH)
  ) u_base (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (base_push),
      .push_data  (base_in),
      .pop        (base_pop),
      .head       (base_head),
      .empty      (base_empty),
      .full       (base_full_unused),
      .count      (),
      .entries    (),
      .entry_valid()
  );

  // CQE WRITE
  // A slot decision whose base is known goes straight to the CQE register when nothing waits
  // ahead of it.
  logic     [$clog2(IrqDepth+1)-1:0] irq_count;
  logic                              cqe_accept;
  logic                              cqe_free;
  logic                              irq_room;
  logic     [              CtxW-1:0] cqe_ctx;
  logic     [               CqW-1:0] cqe_cq;
  logic                              cqe_load;
  outcome_t                          cqe_next;
  base_t                             cqe_base;

  assign cqe_accept = cqe_wr.valid && cqe_wr.ready;
  assign cqe_free = !cqe_wr.valid || cqe_accept;
  assign irq_room = (int'(irq_count) + (cqe_wr.valid ? 1 : 0)) < IrqDepth;
  assign out_direct = slot_valid && out_empty && slot_known
      && (!slot_take || (cqe_free && irq_room));
  assign w_pop = !out_empty && (out_head.known || !base_empty)
      && (!out_head.take || (cqe_free && irq_room));
  assign base_pop = w_pop && !out_head.known;
  assign cqe_next = out_direct ? out_in : out_head;
  assign cqe_base = cqe_next.known ? cqe_next.base : base_head;
  assign cqe_load = (out_direct || w_pop) && cqe_next.take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || clear_next) begin
      cqe_wr.valid <= 1'b0;
    end else if (cqe_load) begin
      cqe_wr.valid <= 1'b1;
    end else if (cqe_accept) begin
      cqe_wr.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_load) begin
      logic [8:0] page_low;
      unv_cqe_t cqe;
      page_low = {1'b0, cqe_base.page[19:12]} + {1'b0, cqe_next.tail[15:8]};
      cqe_wr.addr <= {
        page_low[8] ? cqe_base.upper_inc : cqe_base.page[HADDR_W-1:20],
        page_low[7:0],
        cqe_next.tail[7:0],
        4'h0
      };
      cqe.status = cqe_next.req.status;
      cqe.phase = cqe_next.phase;
      cqe.cid = cqe_next.req.cid;
      cqe.sqid = 16'(cqe_next.req.sqid);
      cqe.sqhd = (int'(cqe_next.req.sqid) < NQ) ? sq_head[cqe_next.req.sqid] : '0;
      cqe.dw1 = cqe_next.req.dw1;
      cqe.dw0 = cqe_next.req.dw0;
      cqe_wr.data <= cqe_bits(cqe);
      cqe_wr.len <= CqeBytes;
      cqe_ctx <= cqe_next.req.ctx[CtxW-1:0];
      cqe_sqid <= cqe_next.req.sqid;
      cqe_cq <= cqe_next.cq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done_valid <= 1'b0;
      done_ctx   <= '0;
    end else begin
      done_valid <= cqe_accept && !clear_next;
      done_ctx   <= CTX_W'(cqe_ctx);
    end
  end

  // CQE BEATS STILL TO LEAVE
  logic [BeatsW-1:0] beats_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + BeatsW'(cqe_accept)
          - BeatsW'(cqe_wr.beat_done && (beats_owed != '0));
    end
  end

  assign busy = !out_empty || cqe_wr.valid || (beats_owed != '0);

  // INTERRUPT EVENTS
  irq_t irq_in;
  logic [VEC_W-1:0] irq_vector;
  logic irq_ien;
  irq_t irq_head;
  logic irq_empty_unused;
  logic irq_full_unused;
  logic irq_pop;
  logic irq_valid;

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(VEC_W)
  ) u_irq_vector (
      .words(cq_vector),
      .cq   (cqe_cq),
      .word (irq_vector)
  );

  unv_cpl_select #(
      .NQ   (NQ),
      .WIDTH(1)
  ) u_irq_ien (
      .words(cq_ien),
      .cq   (cqe_cq),
      .word (irq_ien)
  );

  assign irq_in = '{cqid: QID_W'(cqe_cq), vector: irq_vector, ien: irq_ien};
  assign irq_pop = irqev.valid && irqev.ready;
  assign irqev.valid = irq_valid;
  assign irqev.cqid = irq_head.cqid;
  assign irqev.vector = irq_head.vector;
  assign irqev.ien = irq_head.ien;

  unv_fifo #(
      .WIDTH($bits(irq_t)),
      .DEPTH(IrqDepth),
      .HEAD_REG(1'b1)
  ) u_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (cqe_accept),
      .push_data  (irq_in),
      .pop        (irq_pop),
      .head       (irq_head),
      .empty      (irq_empty_unused),
      .full       (irq_full_unused),
      .count      (irq_count),
      .entries    (),
      .entry_valid()
  );

  // The valid is a flop of its own, low from the first cycle of a clear
  always_ff @(posedge clk) begin
    if (!rst_n || clear || clear_next) begin
      irq_valid <= 1'b0;
    end else begin
      irq_valid <= (int'(irq_count) + int'(cqe_accept) - int'(irq_pop)) != 0;
    end
  end

endmodule
