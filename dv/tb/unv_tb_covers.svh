// TEST PLAN COVER POINTS
// Each cover is named after its test plan area and observed at the top's ports, with the
// testbench's model to tell CQE and MSI-X writes from data writes. make coverage reports
// every one by name, and one never hit fails the target.

// Host writes by window, marked on the address handshake
bit cover_cqe_aw;
bit cover_msix_aw;
always_comb begin
  unv_tb_window window;
  cover_cqe_aw = 1'b0;
  cover_msix_aw = 1'b0;
  if (rst_n && model != null && host_awvalid && host_awready) begin
    window = model.find_window(host_awaddr);
    cover_cqe_aw = window != null && window.kind == WIN_CQ;
    cover_msix_aw = window != null && window.kind == WIN_MSIX;
  end
end

// Read data of two IDs interleaved, and a second packet of a tag on the FTL read stream
logic [HID_W-1:0] cover_last_rid;
bit cover_rid_open;
always @(posedge clk) begin
  if (!rst_n) cover_rid_open <= 1'b0;
  else if (host_rvalid && host_rready) begin
    cover_last_rid <= host_rid;
    cover_rid_open <= !host_rlast;
  end
end

// BRING-UP AND QUEUES
c_bar0_doorbell_write: cover property (@(posedge clk) disable iff (!rst_n)
    bar0_awvalid && bar0_awready && bar0_awaddr[BAR0_SIZE_W-1:0] >= 17'h1000);
c_bar0_register_read: cover property (@(posedge clk) disable iff (!rst_n)
    bar0_arvalid && bar0_arready && bar0_araddr[BAR0_SIZE_W-1:0] < 17'h1000);
c_sqe_fetch_single: cover property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE && host_arid < ARID_LIST_BASE &&
    ((host_arlen + 1) << host_arsize) == SQE_BYTES);
c_sqe_fetch_burst: cover property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && host_arready && host_arid >= ARID_FETCH_BASE && host_arid < ARID_LIST_BASE &&
    ((host_arlen + 1) << host_arsize) > SQE_BYTES);
c_cqe_write: cover property (@(posedge clk) disable iff (!rst_n) cover_cqe_aw);
c_msix_write: cover property (@(posedge clk) disable iff (!rst_n) cover_msix_aw);

// PRP AND SGL
c_list_read: cover property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && host_arready && host_arid >= ARID_LIST_BASE);
c_data_read_interleaved: cover property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && host_rready && cover_rid_open && host_rid != cover_last_rid);

// HOST ERRORS AND BACKPRESSURE
c_host_read_error: cover property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && host_rready && host_rresp != 2'b00);
c_host_aw_stalled: cover property (@(posedge clk) disable iff (!rst_n)
    host_awvalid && !host_awready);
c_host_ar_stalled: cover property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && !host_arready);

// FTL COMMANDS
c_ftl_read: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_READ);
c_ftl_write: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_WRITE);
c_ftl_write_zeroes: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_WZEROES);
c_ftl_flush: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_FLUSH);
c_ftl_compare: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_opc == FTL_COMPARE);
c_ftl_fua: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_fua);
c_ftl_cmd_stalled: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && !ftl_cmd_ready);
c_ftl_error_completion: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cpl_valid && ftl_cpl_ready && ftl_cpl_status != '0);

// PROTECTION INFORMATION AND DATA STREAMS
c_ftl_pi_command: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_cmd_valid && ftl_cmd_ready && ftl_cmd_pi);
c_ftl_write_pi_tuple: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_wr_tvalid && ftl_wr_tready && ftl_wr_tuser[TUSER_BLK_END] && ftl_wr_tuser[PI_W-1:0] != '0);
c_ftl_write_abandon: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_wr_tvalid && ftl_wr_tready && ftl_wr_tuser[TUSER_ABANDON]);
c_ftl_read_block_end: cover property (@(posedge clk) disable iff (!rst_n)
    ftl_rd_tvalid && ftl_rd_tready && ftl_rd_tuser[TUSER_BLK_END] && !ftl_rd_tlast);

// RESETS AND FIRMWARE
c_ftl_abort: cover property (@(posedge clk) disable iff (!rst_n) ftl_abort_req && ftl_abort_ack);
c_flr_done: cover property (@(posedge clk) disable iff (!rst_n) ep_flr_done);
c_subsys_reset: cover property (@(posedge clk) disable iff (!rst_n) ep_subsys_reset);
c_fw_irq: cover property (@(posedge clk) disable iff (!rst_n) fw_irq);
c_fw_write: cover property (@(posedge clk) disable iff (!rst_n) fw_awvalid && fw_awready);
