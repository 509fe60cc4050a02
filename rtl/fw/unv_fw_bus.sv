// AXI4-Lite slave of the firmware registers, one access at a time, and the chunk window.
module unv_fw_bus
  import unv_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            clear_next,
    input  logic            [FW_ADDR_W-1:0] s_fw_awaddr,
    input  logic                            s_fw_awvalid,
    output logic                            s_fw_awready,
    input  logic            [FW_DATA_W-1:0] s_fw_wdata,
    input  logic            [FW_STRB_W-1:0] s_fw_wstrb,
    input  logic                            s_fw_wvalid,
    output logic                            s_fw_wready,
    output logic            [          1:0] s_fw_bresp,
    output logic                            s_fw_bvalid,
    input  logic                            s_fw_bready,
    input  logic            [FW_ADDR_W-1:0] s_fw_araddr,
    input  logic                            s_fw_arvalid,
    output logic                            s_fw_arready,
    output logic            [FW_DATA_W-1:0] s_fw_rdata,
    output logic            [          1:0] s_fw_rresp,
    output logic                            s_fw_rvalid,
    input  logic                            s_fw_rready,
           unv_bufwin_if.fw                 win,

    // Register access
    input  logic [FW_DATA_W-1:0] reg_rdata,     // for ar_addr, taken as the read starts
    output logic [FW_ADDR_W-1:0] ar_addr,
    output logic [FW_ADDR_W-1:2] aw_addr,       // byte lanes come from the strobes
    output logic [FW_DATA_W-1:0] w_data,
    output logic [FW_STRB_W-1:0] w_strb,
    output logic                 reg_write,     // pulse, a register write outside the window
    output logic                 write_clear,   // the write was completed during the clear
    output logic                 write_dropped  // the write was held when the clear began
);

  // A window read waits in BUS_WIN_READ for its data, and a window write leaves
  // BUS_WIN_WRITE once its request was taken
  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_WIN_READ,
    BUS_WIN_WRITE,
    BUS_BRESP,
    BUS_RRESP
  } bus_state_e;

  logic aw_held;
  logic w_held;
  logic ar_held;
  bus_state_e bus_state;
  bus_state_e bus_state_d;
  logic win_req;  // window request offered and not yet taken
  logic bus_is_read;
  logic [11:2] win_offset;
  logic [FW_DATA_W-1:0] bus_wdata;
  logic [FW_DATA_W-1:0] read_data;
  logic start_read;
  logic start_write;
  logic in_window_ar;
  logic in_window_aw;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic aw_held_d;
  logic w_held_d;
  logic ar_held_d;
  logic b_valid_q;
  logic r_valid_q;
  logic win_we_q;

  // AXI4-LITE CHANNELS
  // Each ready is the flop of its channel being free
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;

  assign s_fw_awready = aw_ready_q;
  assign s_fw_wready = w_ready_q;
  assign s_fw_arready = ar_ready_q;
  assign s_fw_bresp = 2'b00;
  assign s_fw_rresp = 2'b00;
  assign s_fw_bvalid = b_valid_q;
  assign s_fw_rvalid = r_valid_q;
  assign s_fw_rdata = read_data;

  assign aw_fire = s_fw_awvalid && aw_ready_q;
  assign w_fire = s_fw_wvalid && w_ready_q;
  assign ar_fire = s_fw_arvalid && ar_ready_q;
  assign in_window_ar = (ar_addr[FW_ADDR_W-1:12] == FW_WINDOW[FW_ADDR_W-1:12]);
  assign in_window_aw = (aw_addr[FW_ADDR_W-1:12] == FW_WINDOW[FW_ADDR_W-1:12]);
  assign start_read = (bus_state == BUS_IDLE) && ar_held;
  assign start_write = (bus_state == BUS_IDLE) && !ar_held && aw_held && w_held;
  assign reg_write = start_write && !in_window_aw;

  always_comb begin
    aw_held_d = aw_held || aw_fire;
    w_held_d = w_held || w_fire;
    ar_held_d = ar_held || ar_fire;
    bus_state_d = bus_state;
    case (bus_state)
      BUS_IDLE: begin
        if (start_read) begin
          ar_held_d   = 1'b0;
          bus_state_d = in_window_ar ? BUS_WIN_READ : BUS_RRESP;
        end else if (start_write) begin
          aw_held_d = 1'b0;
          w_held_d  = 1'b0;
          if (!in_window_aw) begin
            bus_state_d = BUS_BRESP;
          end else if (w_strb == '1) begin
            bus_state_d = BUS_WIN_WRITE;
          end else begin
            bus_state_d = BUS_WIN_READ;
          end
        end
      end
      BUS_WIN_READ: begin
        if (win.rsp_valid) begin
          bus_state_d = bus_is_read ? BUS_RRESP : BUS_WIN_WRITE;
        end
      end
      BUS_WIN_WRITE: begin
        if (!win_req) begin
          bus_state_d = BUS_BRESP;
        end
      end
      BUS_BRESP: begin
        if (s_fw_bready) begin
          bus_state_d = BUS_IDLE;
        end
      end
      default: begin
        if (s_fw_rready) begin
          bus_state_d = BUS_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      aw_ready_q <= 1'b1;
      w_ready_q <= 1'b1;
      ar_ready_q <= 1'b1;
      bus_state <= BUS_IDLE;
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      win_we_q <= 1'b0;
      bus_is_read <= 1'b0;
    end else begin
      aw_held <= aw_held_d;
      w_held <= w_held_d;
      ar_held <= ar_held_d;
      aw_ready_q <= !aw_held_d;
      w_ready_q <= !w_held_d;
      ar_ready_q <= !ar_held_d;
      bus_state <= bus_state_d;
      b_valid_q <= (bus_state_d == BUS_BRESP);
      r_valid_q <= (bus_state_d == BUS_RRESP);
      win_we_q <= (bus_state_d == BUS_WIN_WRITE);
      if (start_read) begin
        bus_is_read <= 1'b1;
      end else if (start_write) begin
        bus_is_read <= 1'b0;
      end
    end
  end

  // A write counts as made during the clear when its later channel is taken in the announcement
  // or the clear. Without the announcement, a write taken in its first cycle and held behind a
  // read past the clear would be checked against the generation alone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_clear <= 1'b0;
    end else if ((aw_fire || w_fire) && aw_held_d && w_held_d) begin
      write_clear <= clear || clear_next;
    end
  end

  // A write still held whole in the first cycle of the announcement had both beats taken
  // before the clear, so it is marked for dropping however long a read keeps it waiting. A
  // write that starts in that cycle is not marked, since unv_fw_qcfg sees the cycle itself.
  logic clear_begin;

  assign clear_begin = clear_next && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_dropped <= 1'b0;
    end else if (start_write) begin
      write_dropped <= 1'b0;
    end else if (clear_begin && aw_held && w_held) begin
      write_dropped <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr <= s_fw_awaddr[FW_ADDR_W-1:2];
    end
    if (w_fire) begin
      w_data <= s_fw_wdata;
      w_strb <= s_fw_wstrb;
    end
    if (ar_fire) begin
      ar_addr <= s_fw_araddr;
    end
    if (start_read) begin
      win_offset <= ar_addr[11:2];
      read_data  <= reg_rdata;
    end else if (start_write) begin
      win_offset <= aw_addr[11:2];
      bus_wdata  <= w_data;
    end
    if ((bus_state == BUS_WIN_READ) && win.rsp_valid) begin
      if (bus_is_read) begin
        read_data <= win.rsp_rdata;
      end else begin
        bus_wdata <= merge_bytes(win.rsp_rdata, bus_wdata, w_strb);
      end
    end
  end

  // FIRMWARE CHUNK WINDOW
  // The window's ready is combinational from its request, so only the request flag waits on
  // it and the bus state moves a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_req <= 1'b0;
    end else if (start_read) begin
      win_req <= in_window_ar;
    end else if (start_write) begin
      win_req <= in_window_aw;
    end else if ((bus_state == BUS_WIN_READ) && win.rsp_valid) begin
      win_req <= !bus_is_read;
    end else if (win.ready) begin
      win_req <= 1'b0;
    end
  end

  assign win.valid = win_req;
  assign win.we = win_we_q;
  assign win.addr = {FW_CHUNK, win_offset, 2'b00};
  assign win.wdata = bus_wdata;

endmodule
