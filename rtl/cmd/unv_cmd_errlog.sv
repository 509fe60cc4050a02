// Error log feed: every failed completion request of a hardware command.
module unv_cmd_errlog
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // Command identity, written as each command is delivered
    input logic              info_valid,
    input logic [ CTX_W-1:0] info_ctx,
    input logic              info_hw,       // completed by the hardware, not by firmware
    input logic [NSID_W-1:0] info_nsid,
    input logic [ LBA_W-1:0] info_slba,
    input logic [      15:0] info_location,

    // Completion requests released by the gate
    input logic                    cpl_valid,
    input logic        [CTX_W-1:0] cpl_ctx,
    input logic        [QID_W-1:0] cpl_sqid,
    input logic        [     15:0] cpl_cid,
    input unv_status_t             cpl_status,
    input logic        [NLB_W-1:0] cpl_pos,     // failing block within the command

    unv_errlog_if.cmd errlog
);

  localparam int unsigned CtxAddrW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned InfoW = 1 + NSID_W + LBA_W + 16;

  logic [InfoW-1:0] info_rdata;
  logic read_q;
  logic [QID_W-1:0] sqid_q;
  logic [15:0] cid_q;
  unv_status_t status_q;
  logic [NLB_W-1:0] pos_q;
  logic stored_hw;
  logic [NSID_W-1:0] stored_nsid;
  logic [LBA_W-1:0] stored_slba;
  logic [15:0] stored_location;
  logic [15:0] location;
  logic info_valid_q;
  logic [CTX_W-1:0] info_write_ctx;
  logic [InfoW-1:0] info_q;

  // The identity is written a cycle late, which keeps decode's check logic off the RAM pins
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      info_valid_q <= 1'b0;
    end else begin
      info_valid_q <= info_valid;
    end
  end

  // Taken every cycle, so decode's intake handshake does not reach these flops
  always_ff @(posedge clk) begin
    info_write_ctx <= info_ctx;
    info_q <= {info_hw, info_nsid, info_slba, info_location};
  end

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(InfoW)
  ) u_info (
      .clk  (clk),
      .re   (cpl_valid),
      .raddr(CtxAddrW'(cpl_ctx)),
      .rdata(info_rdata),
      .we   (info_valid_q),
      .waddr(CtxAddrW'(info_write_ctx)),
      .wdata(info_q)
  );

  // LOOKUP
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_q <= 1'b0;
    end else begin
      read_q <= cpl_valid && (cpl_status != STATUS_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_valid) begin
      sqid_q   <= cpl_sqid;
      cid_q    <= cpl_cid;
      status_q <= cpl_status;
      pos_q    <= cpl_pos;
    end
  end

  assign {stored_hw, stored_nsid, stored_slba, stored_location} = info_rdata;

  // Decode found these, so the delivery stage knew the field; LBA range is found later
  always_comb begin
    location = ERRLOC_NONE;
    if (status_q.sct == SCT_GENERIC) begin
      unique case (status_q.sc)
        SC_LBA_RANGE: location = ERRLOC_SLBA;
        SC_INVALID_NS, SC_INVALID_FIELD, SC_FUSED_MISSING: location = stored_location;
        default: location = ERRLOC_NONE;
      endcase
    end
  end

  // FAILING LBA
  // The block index is added to the low bits here and the carry goes up a cycle later, which
  // keeps a 64-bit add off the RAM output. The carry then moves through three 16-bit parts,
  // each told here whether the parts below it are all ones.
  localparam int unsigned LowW = NLB_W + 1;

  logic lba_valid;
  logic [LowW-1:0] lba_low;
  logic [LBA_W-1:NLB_W] lba_high;
  logic [1:0] lba_ones;  // bits 31:16 and 47:32 of the LBA are all ones
  logic [QID_W-1:0] lba_sqid;
  logic [15:0] lba_cid;
  unv_status_t lba_status;
  logic [15:0] lba_location;
  logic [NSID_W-1:0] lba_nsid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lba_valid <= 1'b0;
    end else begin
      lba_valid <= read_q && stored_hw;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      lba_low <= {1'b0, stored_slba[NLB_W-1:0]} + {1'b0, pos_q};
      lba_high <= stored_slba[LBA_W-1:NLB_W];
      lba_ones <= {&stored_slba[47:32], &stored_slba[31:16]};
      lba_sqid <= sqid_q;
      lba_cid <= cid_q;
      lba_status <= status_q;
      lba_location <= location;
      lba_nsid <= stored_nsid;
    end
  end

  // RECORD
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      errlog.valid <= 1'b0;
    end else begin
      errlog.valid <= lba_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lba_valid) begin
      errlog.sqid <= lba_sqid;
      errlog.cid <= lba_cid;
      errlog.status <= lba_status;
      errlog.location <= lba_location;
      errlog.nsid <= lba_nsid;
      errlog.slba <= {
        lba_high[63:48] + 16'(lba_low[NLB_W] && (lba_ones == 2'b11)),
        lba_high[47:32] + 16'(lba_low[NLB_W] && lba_ones[0]),
        lba_high[31:16] + 16'(lba_low[NLB_W]),
        lba_low[NLB_W-1:0]
      };
    end
  end

endmodule
