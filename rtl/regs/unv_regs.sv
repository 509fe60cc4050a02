// BAR0 slave with its doorbell and MSI-X transfers, and the controller registers behind it.
module unv_regs
  import unv_pkg::*;
#(
    parameter int unsigned NUM_IOQ = 128,
    parameter int unsigned NUM_CTX = 1024,
    parameter int unsigned DSTRD = 0,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit WRR_EN = 1'b1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic            [  BAR0_ID_W-1:0] s_bar0_awid,
    input  logic            [BAR0_ADDR_W-1:0] s_bar0_awaddr,
    input  logic            [            7:0] s_bar0_awlen,
    input  logic            [            2:0] s_bar0_awsize,
    input  logic            [            1:0] s_bar0_awburst,
    input  logic                              s_bar0_awvalid,
    output logic                              s_bar0_awready,
    input  logic            [BAR0_DATA_W-1:0] s_bar0_wdata,
    input  logic            [BAR0_STRB_W-1:0] s_bar0_wstrb,
    input  logic                              s_bar0_wlast,
    input  logic                              s_bar0_wvalid,
    output logic                              s_bar0_wready,
    output logic            [  BAR0_ID_W-1:0] s_bar0_bid,
    output logic            [            1:0] s_bar0_bresp,
    output logic                              s_bar0_bvalid,
    input  logic                              s_bar0_bready,
    input  logic            [  BAR0_ID_W-1:0] s_bar0_arid,
    input  logic            [BAR0_ADDR_W-1:0] s_bar0_araddr,
    input  logic            [            7:0] s_bar0_arlen,
    input  logic            [            2:0] s_bar0_arsize,
    input  logic            [            1:0] s_bar0_arburst,
    input  logic                              s_bar0_arvalid,
    output logic                              s_bar0_arready,
    output logic            [  BAR0_ID_W-1:0] s_bar0_rid,
    output logic            [BAR0_DATA_W-1:0] s_bar0_rdata,
    output logic            [            1:0] s_bar0_rresp,
    output logic                              s_bar0_rlast,
    output logic                              s_bar0_rvalid,
    input  logic                              s_bar0_rready,
    input  logic                              ep_flr_req,
    output logic                              ep_flr_done,
    output logic                              ep_subsys_reset,
    output logic                              ftl_abort_req,
    input  logic                              ftl_abort_ack,
           unv_ctrl_if.regs                   ctrl,
           unv_db_if.regs                     db,
           unv_msix_if.regs                   msix
);

  // CONSTANTS
  localparam int unsigned DoorbellShift = 2 + DSTRD;
  localparam int unsigned DoorbellIndexMax = 512;  // doorbells of qid 0 to 255
  localparam logic [1:0] AxiFixed = 2'b00;
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [16:0] MsixRegionMask = 17'h1F000;

  // BAR0 REGIONS
  typedef enum logic [2:0] {
    DEC_NONE,
    DEC_REGS,
    DEC_DB,
    DEC_TABLE,
    DEC_PBA
  } decode_e;

  typedef enum logic [1:0] {
    W_IDLE,
    W_DATA,
    W_DRAIN,
    W_RESP
  } wstate_e;

  typedef enum logic [1:0] {
    R_IDLE,
    R_ADDR,
    R_WAIT,
    R_DATA
  } rstate_e;

  typedef struct packed {
    logic             take;
    logic [QID_W-1:0] qid;
    logic             is_cq;
    logic [QSZ_W-1:0] value;
  } doorbell_t;

  function automatic decode_e decode(input logic [16:0] offset);
    if (offset < 17'(BAR0_DB_BASE)) begin
      return DEC_REGS;
    end else if ((offset & MsixRegionMask) == BAR0_MSIX_TABLE) begin
      return DEC_TABLE;
    end else if ((offset & MsixRegionMask) == BAR0_MSIX_PBA) begin
      return DEC_PBA;
    end else if (offset < BAR0_MSIX_TABLE) begin
      return DEC_DB;
    end
    return DEC_NONE;
  endfunction

  // One dword of a doorbell window; the two low bytes carry the value and must be strobed
  function automatic doorbell_t doorbell_dword(
      input logic [16:0] offset, input logic [QSZ_W-1:0] data, input logic [1:0] strobe);
    doorbell_t result;
    logic [16:0] relative;
    logic [16:0] index;
    relative = offset - BAR0_DB_BASE;
    index = relative >> DoorbellShift;
    result.take  = (strobe == 2'b11) && ((relative & 17'((1 << DoorbellShift) - 1)) == '0) &&
        (int'(index) < DoorbellIndexMax);
    result.qid = index[QID_W:1];
    result.is_cq = index[0];
    result.value = data;
    return result;
  endfunction

  function automatic logic [BAR0_ADDR_W-1:0] next_addr(
      input logic [BAR0_ADDR_W-1:0] addr, input logic [2:0] size, input logic [1:0] burst);
    logic [BAR0_ADDR_W-1:0] step;
    step = BAR0_ADDR_W'(1) << size;
    if (burst == AxiFixed) begin
      return addr;
    end
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  // OWN CLEAR STATE
  logic                        unit_clear;
  logic                        unit_clear_start;
  logic                        unit_clear_func;

  // WRITE ENGINE
  wstate_e                     w_state_q;
  logic      [  BAR0_ID_W-1:0] w_id_q;
  logic      [BAR0_ADDR_W-1:0] w_addr_q;
  logic      [            7:0] w_left_q;
  logic                        w_last;
  logic      [            2:0] w_size_q;
  logic      [            1:0] w_burst_q;
  logic                        w_fire;
  logic                        w_open;
  logic                        w_beat_q;  // a data beat waits in the write stage
  logic      [           16:0] w_window_q;
  logic      [BAR0_DATA_W-1:0] w_data_q;
  logic      [BAR0_STRB_W-1:0] w_strb_q;
  logic      [           16:0] w_window;
  decode_e                     w_decode;
  doorbell_t                   w_db_low;
  doorbell_t                   w_db_high;
  logic                        w_regs;

  // Doorbell and MSI-X request registers
  logic                        db_valid_q;
  doorbell_t                   db_q;
  logic                        db2_valid_q;
  doorbell_t                   db2_q;
  logic                        mx_valid_q;
  logic                        mx_write_q;
  logic                        mx_pba_q;
  logic      [           11:0] mx_offset_q;
  logic      [BAR0_DATA_W-1:0] mx_wdata_q;
  logic      [BAR0_STRB_W-1:0] mx_wstrb_q;
  logic      [           31:0] intm;
  logic                        outputs_free;

  // Handshake outputs are flops loaded from the next state
  logic                        aw_ready_q;
  logic                        w_ready_q;
  logic                        b_valid_q;
  wstate_e                     w_state_d;
  logic                        db_valid_d;
  logic                        db2_valid_d;
  logic                        mx_valid_d;
  logic                        outputs_free_d;
  logic                        w_beat_clear_q;  // the beat was taken during the clear

  assign outputs_free = !w_beat_q && !db_valid_q && !db2_valid_q && !mx_valid_q;
  assign outputs_free_d = !w_fire && !db_valid_d && !db2_valid_d && !mx_valid_d;
  assign w_open = w_ready_q;
  assign s_bar0_awready = aw_ready_q;
  assign s_bar0_wready = w_ready_q;
  assign s_bar0_bvalid = b_valid_q;
  assign s_bar0_bid = w_id_q;
  assign s_bar0_bresp = AxiOkay;
  assign w_fire = s_bar0_wvalid && w_ready_q;
  assign w_last = s_bar0_wlast || (w_left_q == '0);

  // A data beat is registered before it is decoded, which keeps the late BAR0 inputs off the
  // register and doorbell enables. The beat's registers load whenever the channel is open and
  // the valid bit alone follows the transfer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q       <= 1'b0;
      w_beat_clear_q <= 1'b0;
    end else begin
      w_beat_q       <= w_fire;
      w_beat_clear_q <= unit_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (w_open) begin
      w_window_q <= {w_addr_q[16:3], 3'b000};
      w_data_q   <= s_bar0_wdata;
      w_strb_q   <= s_bar0_wstrb;
    end
  end

  assign w_window = w_window_q;
  assign w_decode = decode(w_window);
  assign w_db_low = doorbell_dword(w_window, w_data_q[QSZ_W-1:0], w_strb_q[1:0]);
  assign w_db_high = doorbell_dword(w_window + 17'd4, w_data_q[32+:QSZ_W], w_strb_q[5:4]);
  assign w_regs = w_beat_q && (w_decode == DEC_REGS);

  always_comb begin
    w_state_d = w_state_q;
    unique case (w_state_q)
      W_IDLE:  if (s_bar0_awvalid) w_state_d = W_DATA;
      W_DATA:  if (w_fire && w_last) w_state_d = W_DRAIN;
      W_DRAIN: if (outputs_free) w_state_d = W_RESP;
      W_RESP:  if (s_bar0_bready) w_state_d = W_IDLE;
      default: w_state_d = W_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_state_q  <= W_IDLE;
      aw_ready_q <= 1'b1;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      w_state_q  <= w_state_d;
      aw_ready_q <= (w_state_d == W_IDLE);
      w_ready_q  <= (w_state_d == W_DATA) && outputs_free_d;
      b_valid_q  <= (w_state_d == W_RESP);
    end
  end

  always_ff @(posedge clk) begin
    // The address registers load in every idle cycle, which keeps the ready off their enables
    if (w_state_q == W_IDLE) begin
      w_id_q    <= s_bar0_awid;
      w_addr_q  <= s_bar0_awaddr;
      w_left_q  <= s_bar0_awlen;
      w_size_q  <= s_bar0_awsize;
      w_burst_q <= s_bar0_awburst;
    end else if (w_fire) begin
      w_addr_q <= next_addr(w_addr_q, w_size_q, w_burst_q);
      w_left_q <= w_left_q - 1'b1;
    end
  end

  // READ ENGINE
  rstate_e                   r_state_q;
  logic    [  BAR0_ID_W-1:0] r_id_q;
  logic    [BAR0_ADDR_W-1:0] r_addr_q;
  logic    [            7:0] r_left_q;
  logic    [            2:0] r_size_q;
  logic    [            1:0] r_burst_q;
  logic    [BAR0_DATA_W-1:0] r_data_q;
  logic    [           16:0] r_window;
  decode_e                   r_decode;
  logic    [BAR0_DATA_W-1:0] r_regs_data;
  logic                      r_msix_issue;

  assign r_window = {r_addr_q[16:3], 3'b000};
  assign r_decode = decode(r_window);
  assign r_msix_issue = (r_state_q == R_ADDR) && ((r_decode == DEC_TABLE) ||
                                                  (r_decode == DEC_PBA)) && !mx_valid_q &&
      !(w_beat_q && ((w_decode == DEC_TABLE) || (w_decode == DEC_PBA)));

  rstate_e       r_state_d;
  logic          ar_ready_q;
  logic          r_valid_q;
  logic          r_last_q;
  logic          r_fire;
  logic    [7:0] r_left_d;

  assign s_bar0_arready = ar_ready_q;
  assign s_bar0_rvalid = r_valid_q;
  assign s_bar0_rid = r_id_q;
  assign s_bar0_rdata = r_data_q;
  assign s_bar0_rresp = AxiOkay;
  assign s_bar0_rlast = r_last_q;
  assign r_fire = r_valid_q && s_bar0_rready;

  always_comb begin
    r_state_d = r_state_q;
    unique case (r_state_q)
      R_IDLE:  if (s_bar0_arvalid) r_state_d = R_ADDR;
      R_ADDR: begin
        if (r_decode == DEC_TABLE || r_decode == DEC_PBA) begin
          if (r_msix_issue) r_state_d = R_WAIT;
        end else begin
          r_state_d = R_DATA;
        end
      end
      R_WAIT:  if (msix.rsp_valid) r_state_d = R_DATA;
      R_DATA: begin
        if (s_bar0_rready) r_state_d = (r_left_q == '0) ? R_IDLE : R_ADDR;
      end
      default: r_state_d = R_IDLE;
    endcase

    r_left_d = r_left_q;
    if (r_state_q == R_IDLE) r_left_d = s_bar0_arlen;
    else if (r_fire) r_left_d = r_left_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_state_q  <= R_IDLE;
      ar_ready_q <= 1'b1;
      r_valid_q  <= 1'b0;
    end else begin
      r_state_q  <= r_state_d;
      ar_ready_q <= (r_state_d == R_IDLE);
      r_valid_q  <= (r_state_d == R_DATA);
    end
  end

  always_ff @(posedge clk) begin
    if (r_state_q == R_IDLE) begin
      r_id_q    <= s_bar0_arid;
      r_addr_q  <= s_bar0_araddr;
      r_size_q  <= s_bar0_arsize;
      r_burst_q <= s_bar0_arburst;
    end else if (r_fire) begin
      r_addr_q <= next_addr(r_addr_q, r_size_q, r_burst_q);
    end
    r_left_q <= r_left_d;
    r_last_q <= (r_left_d == '0);

    if (r_state_q == R_ADDR && r_decode != DEC_TABLE && r_decode != DEC_PBA) begin
      r_data_q <= (r_decode == DEC_REGS) ? r_regs_data : '0;
    end else if (r_state_q == R_WAIT && msix.rsp_valid) begin
      r_data_q <= msix.rsp_rdata;
    end
  end

  // DOORBELL TRANSFERS
  // A window with two doorbells gives the lower one first. A doorbell taken during the clear
  // is dropped, and so is one that would be offered during it, since no queue exists after
  // a clear.
  assign db.valid = db_valid_q;
  assign db.qid   = db_q.qid;
  assign db.is_cq = db_q.is_cq;
  assign db.value = db_q.value;

  always_comb begin
    db_valid_d  = db_valid_q;
    db2_valid_d = db2_valid_q;
    if (w_beat_q && w_decode == DEC_DB) begin
      db_valid_d  = (w_db_low.take || w_db_high.take) && !w_beat_clear_q;
      db2_valid_d = w_db_low.take && w_db_high.take && !w_beat_clear_q;
    end else if (db_valid_q && db.ready) begin
      db_valid_d  = db2_valid_q;
      db2_valid_d = 1'b0;
    end
    if (ctrl.clear_next) begin
      db_valid_d  = 1'b0;
      db2_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_valid_q  <= 1'b0;
      db2_valid_q <= 1'b0;
    end else begin
      db_valid_q  <= db_valid_d;
      db2_valid_q <= db2_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (w_beat_q && w_decode == DEC_DB) begin
      db_q  <= w_db_low.take ? w_db_low : w_db_high;
      db2_q <= w_db_high;
    end else if (db_valid_q && db.ready && db2_valid_q) begin
      db_q <= db2_q;
    end
  end

  // MSI-X REQUESTS
  assign msix.req_valid  = mx_valid_q;
  assign msix.req_write  = mx_write_q;
  assign msix.req_pba    = mx_pba_q;
  assign msix.req_offset = mx_offset_q;
  assign msix.req_wdata  = mx_wdata_q;
  assign msix.req_wstrb  = mx_wstrb_q;
  assign msix.intm       = intm;

  always_comb begin
    mx_valid_d = mx_valid_q;
    if (w_beat_q && (w_decode == DEC_TABLE || w_decode == DEC_PBA)) begin
      mx_valid_d = (w_decode == DEC_TABLE) && (w_strb_q != '0);
    end else if (r_msix_issue) begin
      mx_valid_d = 1'b1;
    end else if (msix.req_ready) begin
      mx_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mx_valid_q <= 1'b0;
    end else begin
      mx_valid_q <= mx_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (w_beat_q && (w_decode == DEC_TABLE || w_decode == DEC_PBA)) begin
      mx_write_q  <= 1'b1;
      mx_pba_q    <= (w_decode == DEC_PBA);
      mx_offset_q <= w_window[11:0];
      mx_wdata_q  <= w_data_q;
      mx_wstrb_q  <= w_strb_q;
    end else if (r_msix_issue) begin
      mx_write_q  <= 1'b0;
      mx_pba_q    <= (r_decode == DEC_PBA);
      mx_offset_q <= r_window[11:0];
      mx_wstrb_q  <= '0;
    end
  end

  // OWN CLEAR
  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (unit_clear),
      .clear_start     (unit_clear_start),
      .clear_func      (unit_clear_func)
  );

  // CONTROLLER REGISTERS AND SEQUENCER
  unv_regs_ctrl #(
      .NUM_CTX(NUM_CTX),
      .DSTRD  (DSTRD),
      .WRR_EN (WRR_EN)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (unit_clear),
      .clear_start    (unit_clear_start),
      .clear_func     (unit_clear_func),
      .reg_write      (w_regs),
      .write_offset   (w_window[11:0]),
      .write_data     (w_data_q),
      .write_strobe   (w_strb_q),
      .read_offset    (r_window[11:0]),
      .read_data      (r_regs_data),
      .intm           (intm),
      .ep_flr_req     (ep_flr_req),
      .ep_flr_done    (ep_flr_done),
      .ep_subsys_reset(ep_subsys_reset),
      .ftl_abort_req  (ftl_abort_req),
      .ftl_abort_ack  (ftl_abort_ack),
      .ctrl           (ctrl)
  );

  // SGL and PI support is reported by firmware in Identify, and the doorbell space is
  // decoded for every qid, so these inputs have no use here
  logic unused_inputs;
  assign unused_inputs = SGL_EN ^ PI_EN ^ (NUM_IOQ == 0) ^ db_q.take;

endmodule
