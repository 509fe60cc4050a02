// BAR0 master for the proofs: single-beat writes of CC or AQA, one at a time.
module unv_formal_bar0
  import unv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start_in,  // begin a write when idle
    input  logic                   aqa_in,    // AQA, else CC
    input  logic [           31:0] value_in,
    output logic [BAR0_ADDR_W-1:0] awaddr,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [BAR0_DATA_W-1:0] wdata,
    output logic [BAR0_STRB_W-1:0] wstrb,
    output logic                   wvalid,
    input  logic                   wready,
    input  logic                   bvalid
);

  typedef enum logic [1:0] {
    M_IDLE,
    M_ADDR,
    M_DATA,
    M_RESP
  } master_e;

  master_e state_q;

  // CC and AQA are the upper dwords of the 64-bit words at 10h and 20h
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
    end else begin
      unique case (state_q)
        M_IDLE: begin
          if (start_in) begin
            state_q <= M_ADDR;
            awvalid <= 1'b1;
            awaddr  <= aqa_in ? 32'h0000_0024 : 32'h0000_0014;
            wdata   <= {value_in, 32'd0};
            wstrb   <= 8'hF0;
          end
        end
        M_ADDR: begin
          if (awready) begin
            state_q <= M_DATA;
            awvalid <= 1'b0;
            wvalid  <= 1'b1;
          end
        end
        M_DATA: begin
          if (wready) begin
            state_q <= M_RESP;
            wvalid  <= 1'b0;
          end
        end
        M_RESP:  if (bvalid) state_q <= M_IDLE;
        default: state_q <= M_IDLE;
      endcase
    end
  end

endmodule
