// Segment request port: firmware transfers and the choice among the three request sources.
module unv_cmd_xreq
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clear_next,

    // A new command on a context
    input logic             alloc_valid,
    input logic [CTX_W-1:0] alloc_ctx,

    // Firmware transfers, one at a time
    input  logic                      fwxfer_valid,
    output logic                      fwxfer_ready,
    input  logic        [  CTX_W-1:0] fwxfer_ctx,
    input  unv_dir_e                  fwxfer_dir,
    input  logic        [       31:0] fwxfer_offset,
    input  logic        [ XLEN_W-1:0] fwxfer_len,
    input  logic        [       31:0] fwxfer_total,
    output logic                      fwxfer_done_valid,
    output logic        [  CTX_W-1:0] fwxfer_done_ctx,
    output unv_status_t               fwxfer_done_status,
    output logic                      fwxfer_busy,
    input  logic                      xdone_valid,
    input  logic        [  CTX_W-1:0] xdone_ctx,
    input  logic        [CHUNK_W-1:0] xdone_chunk,
    input  unv_status_t               xdone_status,

    // Context table read port, shared with the read units, which wait for it
    output logic               table_read,
    output logic [  CTX_W-1:0] table_ctx,
    input  logic [HADDR_W-1:0] table_prp1,
    input  logic [HADDR_W-1:0] table_prp2,
    input  logic               table_sgl,

    // Pending requests of the read blocks and the write units
    input  logic      rpend_valid,
    input  unv_xreq_t rpend,
    output logic      rpend_taken,
    input  logic      wpend_valid,
    input  unv_xreq_t wpend,
    output logic      wpend_taken,

    output logic      xreq_valid,
    input  logic      xreq_ready,
    output unv_xreq_t xreq_out
);

  // FIRMWARE TRANSFERS
  typedef enum logic [1:0] {
    FX_IDLE,
    FX_READ,
    FX_DATA,
    FX_WAIT
  } fx_state_e;

  fx_state_e fx_state;
  unv_dir_e fx_dir;
  logic [31:0] fx_offset;
  logic [XLEN_W-1:0] fx_len;
  logic [31:0] fx_end;
  logic fpend_valid;
  unv_xreq_t fpend;
  logic fpend_taken;
  logic fx_done;

  assign table_read = (fx_state == FX_READ);
  assign fx_done = xdone_valid && (xdone_chunk == FW_CHUNK) && (fx_state == FX_WAIT);
  assign fwxfer_busy = (fx_state != FX_IDLE) || fwxfer_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fx_state <= FX_IDLE;
      fpend_valid <= 1'b0;
    end else begin
      unique case (fx_state)
        FX_IDLE: begin
          if (fwxfer_valid && fwxfer_ready) begin
            fx_state <= FX_READ;
          end
        end
        FX_READ: begin
          if (table_read) begin
            fx_state <= FX_DATA;
          end
        end
        FX_DATA: begin
          fpend_valid <= 1'b1;
          fx_state <= FX_WAIT;
        end
        default: begin
          if (fpend_taken) begin
            fpend_valid <= 1'b0;
          end
          if (fx_done) begin
            fx_state <= FX_IDLE;
          end
        end
      endcase
    end
  end

  // WALK CONTINUATION
  // A transfer goes on from the walk of the one before only when that was of the same command,
  // ended with status 0 and started at most 4 KiB before it. Every other transfer is a new walk
  // from DPTR. The limit keeps list entries read ahead past the last transfer from failing a
  // later one that a new walk would not reach.
  logic last_valid;
  logic [CTX_W-1:0] last_ctx;
  logic [19:0] last_page;  // XFER_OFFSET bits 31:12
  logic [19:0] page_step;
  logic go_on;

  assign page_step = fx_offset[31:12] - last_page;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_valid <= 1'b0;
    end else begin
      if (fx_state == FX_DATA) begin
        last_valid <= 1'b1;
      end
      if (fx_done && (xdone_status != STATUS_OK)) begin
        last_valid <= 1'b0;
      end
      if (alloc_valid && (alloc_ctx == last_ctx)) begin
        last_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fx_state == FX_READ) begin
      go_on <= last_valid && (last_ctx == table_ctx) && (page_step <= 20'd1);
    end
    if (fx_state == FX_DATA) begin
      last_ctx  <= table_ctx;
      last_page <= fx_offset[31:12];
    end
  end

  // Loaded high in the last clear cycle, so the port opens in the first cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      fwxfer_ready <= 1'b0;
      fwxfer_done_valid <= 1'b0;
    end else begin
      fwxfer_done_valid <= fx_done;
      if (clear) begin
        fwxfer_ready <= 1'b1;
      end else if (fx_state == FX_IDLE) begin
        fwxfer_ready <= !(fwxfer_valid && fwxfer_ready);
      end else if (fx_done) begin
        fwxfer_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fwxfer_valid && fwxfer_ready) begin
      table_ctx <= fwxfer_ctx;
      fx_dir <= fwxfer_dir;
      fx_offset <= fwxfer_offset;
      fx_len <= fwxfer_len;
      fx_end <= fwxfer_total;
    end
    if (fx_state == FX_DATA) begin
      fpend.ctx <= table_ctx;
      fpend.dir <= fx_dir;
      fpend.first <= !go_on;
      fpend.chunk <= FW_CHUNK;
      fpend.byte_off <= fx_offset;
      fpend.nbytes <= fx_len;
      fpend.total_bytes <= fx_end;
      fpend.prp1 <= table_prp1;
      fpend.prp2 <= table_prp2;
      fpend.layout <= '0;
      fpend.layout.sgl <= table_sgl;
    end
    if (fx_done) begin
      fwxfer_done_ctx <= xdone_ctx;
      fwxfer_done_status <= xdone_status;
    end
  end


  // SEGMENT REQUEST PORT
  // Write units first. There is at most one waiting at a time, while read blocks ask for every
  // allocated read chunk long before its data lands, so the host reads would otherwise queue
  // behind that backlog.
  logic xreq_load;

  assign xreq_load   = !xreq_valid || xreq_ready;
  assign wpend_taken = xreq_load && wpend_valid;
  assign rpend_taken = xreq_load && !wpend_valid && rpend_valid;
  assign fpend_taken = xreq_load && !rpend_valid && !wpend_valid && fpend_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_next) begin
      xreq_valid <= 1'b0;
    end else if (xreq_load) begin
      xreq_valid <= rpend_valid || wpend_valid || fpend_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wpend_taken) begin
      xreq_out <= wpend;
    end else if (rpend_taken) begin
      xreq_out <= rpend;
    end else if (fpend_taken) begin
      xreq_out <= fpend;
    end
  end

endmodule
