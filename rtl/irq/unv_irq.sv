// MSI-X table and PBA, interrupt coalescing, MSI and INTx.
module unv_irq
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           unv_ctrl_if.unit                      ctrl,
           unv_fwcfg_if.unit                     fwcfg,
           unv_qstate_if.reader                  qstate,
           unv_msix_if.irq                       msix,
           unv_irqev_if.irq                      irqev,
           unv_hwr_if.client                     irq_wr,
    input  logic                                 ep_msix_en,
    input  logic                                 ep_msix_fmask,
    input  logic                                 ep_msi_en,
    input  logic                [   HADDR_W-1:0] ep_msi_addr,
    input  logic                [MSI_DATA_W-1:0] ep_msi_data,
    input  logic                [           2:0] ep_msi_mme,
    output logic                                 ep_intx
);

  localparam int unsigned VindexWidth = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned Group = 16;
  localparam int unsigned NumGroups = (NQ + Group - 1) / Group;
  localparam int unsigned GindexWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned TickCycles = 60000;  // 100 us at 600 MHz
  localparam int unsigned TickWidth = $clog2(TickCycles);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam int unsigned PbaWords = (NQ + 63) / 64;
  localparam int unsigned MessageBytes = 4;

  // Lookups by vector, an AND-OR tree that reads zero past the last vector
  function automatic logic vector_bit(input logic [NQ-1:0] bits,
                                      input logic [VindexWidth-1:0] index);
    logic [NQ-1:0] hit;
    for (int v = 0; v < NQ; v++) begin
      hit[v] = bits[v] && (int'(index) == v);
    end
    return |hit;
  endfunction

  typedef enum logic [2:0] {
    MX_IDLE,
    MX_READ,
    MX_MERGE,
    MX_WRITE,
    MX_RESP
  } mx_state_e;

  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [31:0]        data;
  } message_t;

  // CLEAR
  logic clear;
  logic clear_start_unused;
  logic clear_func;

  unv_clear_stage u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_next      (ctrl.clear_next),
      .clear_start_next(ctrl.clear_start_next),
      .clear_func_next (ctrl.clear_func_next),
      .clear           (clear),
      .clear_start     (clear_start_unused),
      .clear_func      (clear_func)
  );

  // INTERRUPT MODE
  localparam int unsigned MsiFolds = 6;  // MME 0 to 5

  logic                msix_mode;
  logic                msi_mode;
  logic [         2:0] msi_log2;
  logic [         4:0] msi_fold_mask;
  logic [MsiFolds-1:0] msi_fold_select;
  logic [      NQ-1:0] eff_mask;

  assign msix_mode     = ep_msix_en;
  assign msi_mode      = !ep_msix_en && ep_msi_en;
  assign msi_log2      = (ep_msi_mme > 3'd5) ? 3'd5 : ep_msi_mme;
  assign msi_fold_mask = 5'((6'd1 << msi_log2) - 6'd1);

  always_comb begin
    for (int k = 0; k < MsiFolds; k++) begin
      msi_fold_select[k] = (int'(msi_log2) == k);
    end
  end

  // The INTMS bit of a vector is looked up for every MME and picked by MME last, because the
  // endpoint's settings arrive a third of the period late and the vector is known early
  function automatic logic msi_mask_bit(input logic [31:0] intm, input logic [4:0] index,
                                        input logic [MsiFolds-1:0] select);
    logic masked;
    masked = 1'b0;
    for (int k = 0; k < MsiFolds; k++) begin
      masked |= select[k] && intm[index&5'((1<<k)-1)];
    end
    return masked;
  endfunction

  // PER-VECTOR STATE
  logic [         NQ-1:0]      mask_q;  // vector control mask bit
  logic [         NQ-1:0]      mask_now;  // with a table write of the last cycle applied
  logic                        mask_write_q;
  logic [VindexWidth-1:0]      mx_vec;
  logic [BAR0_DATA_W-1:0]      mx_word_q;
  logic [         NQ-1:0]      addr_written_q;  // table words hold host data, else read as zero
  logic [         NQ-1:0]      data_written_q;
  logic [         NQ-1:0]      pending_q;
  logic [         NQ-1:0]      armed_q;  // CQEs held back by aggregation
  logic [         NQ-1:0][7:0] agg_count_q;
  logic [         NQ-1:0][7:0] agg_ticks_q;
  logic [         NQ-1:0]      expire;
  logic [         NQ-1:0]      candidate;

  always_comb begin
    for (int v = 0; v < NQ; v++) begin
      if (msix_mode) begin
        eff_mask[v] = mask_now[v] || ep_msix_fmask;
      end else if (msi_mode) begin
        eff_mask[v] = msi_mask_bit(msix.intm, 5'(v), msi_fold_select);
      end else begin
        eff_mask[v] = 1'b1;
      end
      expire[v]    = armed_q[v] && (agg_ticks_q[v] >= fwcfg.coal_time);
      candidate[v] = pending_q[v] && !eff_mask[v];
    end
  end

  // AGGREGATION TIMER
  logic [TickWidth-1:0] tick_count_q;
  logic                 tick;

  assign tick = (int'(tick_count_q) == TickCycles - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
    end
  end

  // EVENT INTAKE
  logic                   irqev_ready_q;
  logic [VindexWidth-1:0] ev_vec;
  logic                   ev_take;
  logic [         NQ-1:0] ev_select;
  logic                   ev_admin;
  logic [         NQ-1:0] now_by_vector;  // an event on the vector would fire at once
  logic                   ev_mask_bit;
  logic                   ev_mask_stored;
  logic                   ev_intm_bit;
  logic                   ev_masked;
  logic                   ev_now;
  logic                   ev_send;

  // The ready is low in every clear cycle, so an event taken is never one the clear drops
  assign irqev.ready = irqev_ready_q;
  assign ev_vec = VindexWidth'(irqev.vector);
  assign ev_take = irqev.valid && irqev_ready_q && irqev.ien && (msix_mode || msi_mode) &&
      (int'(irqev.vector) < NQ);

  // Per-vector bits are looked up first and the interrupt mode applied last, so the
  // mode and threshold logic stays off the path from the event to the table RAMs
  assign ev_admin = (irqev.cqid == '0);
  assign ev_mask_stored = |(mask_q & ev_select);
  assign ev_mask_bit = (mask_write_q && (ev_vec == mx_vec)) ? mx_word_q[32] : ev_mask_stored;
  assign ev_intm_bit = msi_mask_bit(msix.intm, 5'(ev_vec), msi_fold_select);
  assign ev_masked = msix_mode ? (ev_mask_bit || ep_msix_fmask) : ev_intm_bit;
  assign ev_now = |(now_by_vector & ev_select);
  assign ev_send = ev_take && ev_now && !ev_masked;

  // The threshold is compared for every vector at once, so the per-vector updates below
  // use their own bit and not the looked-up one
  always_comb begin
    for (int v = 0; v < NQ; v++) begin
      ev_select[v] = (int'(ev_vec) == v);
      now_by_vector[v] = ev_admin || fwcfg.coal_dis[v] || (agg_count_q[v] >= fwcfg.coal_thr);
    end
  end

  // PENDING SCAN, LEVEL ONE
  logic [  NumGroups-1:0]      group_any_q;
  logic [  NumGroups-1:0][3:0] group_first_q;
  logic [GindexWidth-1:0]      last_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any_q   <= '0;
      group_first_q <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        group_any_q[g]   <= 1'b0;
        group_first_q[g] <= '0;
        for (int i = Group - 1; i >= 0; i--) begin
          if (g * Group + i < NQ) begin
            if (candidate[g*Group+i]) begin
              group_any_q[g]   <= 1'b1;
              group_first_q[g] <= 4'(i);
            end
          end
        end
      end
    end
  end

  // PENDING SCAN, LEVEL TWO
  // Groups are taken round robin from the one after the last group served. The pick is
  // registered and checked against the pending bits again when it is used.
  logic                   scan_found;
  logic [GindexWidth-1:0] scan_group;
  logic [            3:0] scan_first;
  logic [VindexWidth-1:0] scan_vec;

  always_comb begin
    scan_found = 1'b0;
    scan_group = '0;
    scan_first = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        scan_found = 1'b1;
        scan_group = GindexWidth'(g);
        scan_first = group_first_q[g];
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_any_q[g] && (g > int'(last_group_q))) begin
        scan_group = GindexWidth'(g);
        scan_first = group_first_q[g];
      end
    end
    scan_vec = VindexWidth'(int'(scan_group) * Group + int'(scan_first));
  end

  logic                   pick_valid_q;
  logic [GindexWidth-1:0] pick_group_q;
  logic [VindexWidth-1:0] pick_vec_q;
  logic [         NQ-1:0] pick_select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= scan_found && !ctrl.clear_next;
    end
  end

  always_ff @(posedge clk) begin
    pick_group_q <= scan_group;
    pick_vec_q   <= scan_vec;
    for (int v = 0; v < NQ; v++) begin
      pick_select_q[v] <= (int'(scan_vec) == v);
    end
  end

  // SEND STAGE ZERO: table read
  // An offered event holds the table port in its cycle, also when it is only counted, so the
  // table access waits on the valid alone and not on the event's lookups
  logic [  OutPtrWidth:0] out_count_q;
  logic                   s1_valid_q;
  logic [VindexWidth-1:0] s1_vec_q;
  logic                   s1_msi_q;
  logic                   scan_claim;
  logic                   scan_send;
  logic                   scan_pending;  // the registered pick is still pending
  logic                   scan_unmasked;
  logic                   scan_masked;
  logic                   scan_mask_bit;
  logic                   scan_mask_stored;
  logic                   scan_room;
  logic                   send_valid;
  logic                   port_busy;
  logic [VindexWidth-1:0] send_vec;

  // The pick claims the table port before its mask is known, which keeps the endpoint's
  // mask inputs off the table access path. A masked pick leaves the scan within two cycles.
  assign scan_pending = |(pick_select_q & pending_q);
  assign scan_unmasked = !scan_masked;
  assign scan_room = (int'(out_count_q) + int'(s1_valid_q)) < OutDepth;
  assign scan_claim = pick_valid_q && scan_pending && scan_room && !ev_take;
  assign scan_send = scan_claim && scan_unmasked;
  assign send_valid = ev_send || scan_send;
  assign port_busy = irqev.valid || scan_claim;
  assign send_vec = ev_take ? ev_vec : pick_vec_q;

  // The pick's mask bit is looked up in the stored mask and the forwarded write apart, which
  // keeps the wide forwarding of mask_now off the table port. A pick is always a vector
  // below NQ, so a direct index matches the per-vector mask.
  assign scan_mask_stored = |(pick_select_q & mask_q);
  assign scan_mask_bit = (mask_write_q && (pick_vec_q == mx_vec)) ? mx_word_q[32] :
      scan_mask_stored;

  always_comb begin
    if (msix_mode) begin
      scan_masked = scan_mask_bit || ep_msix_fmask;
    end else if (msi_mode) begin
      scan_masked = msi_mask_bit(msix.intm, 5'(pick_vec_q), msi_fold_select);
    end else begin
      scan_masked = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      last_group_q <= '0;
    end else begin
      s1_valid_q <= send_valid && !ctrl.clear_next;
      if (scan_send) begin
        last_group_q <= pick_group_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_vec_q <= send_vec;
    s1_msi_q <= !msix_mode;
  end

  // TABLE RAMS
  mx_state_e                   mx_state_q;
  logic                        mx_write_q;
  logic      [           11:3] mx_offset_q;
  logic      [BAR0_DATA_W-1:0] mx_wdata_q;
  logic      [BAR0_STRB_W-1:0] mx_wstrb_q;
  logic                        mx_upper;
  logic                        mx_ram_read;
  logic                        mx_ram_write;
  logic                        addr_ce;
  logic                        data_ce;
  logic      [VindexWidth-1:0] ram_addr;
  logic      [    HADDR_W-1:0] addr_rdata;
  logic      [           31:0] data_rdata;

  assign mx_vec       = VindexWidth'(mx_offset_q[11:4]);
  assign mx_upper     = mx_offset_q[3];
  assign mx_ram_read  = (mx_state_q == MX_READ) && !port_busy;
  assign mx_ram_write = (mx_state_q == MX_WRITE) && !port_busy;
  assign addr_ce      = send_valid || mx_ram_read || (mx_ram_write && !mx_upper);
  assign data_ce      = send_valid || mx_ram_read || (mx_ram_write && mx_upper);
  assign ram_addr     = port_busy ? send_vec : mx_vec;

  unv_ram_sp #(
      .DEPTH(NQ),
      .WIDTH(HADDR_W)
  ) u_addr_ram (
      .clk  (clk),
      .ce   (addr_ce),
      .we   (mx_ram_write),
      .addr (ram_addr),
      .wdata(mx_word_q),
      .rdata(addr_rdata)
  );

  unv_ram_sp #(
      .DEPTH(NQ),
      .WIDTH(32)
  ) u_data_ram (
      .clk  (clk),
      .ce   (data_ce),
      .we   (mx_ram_write),
      .addr (ram_addr),
      .wdata(mx_word_q[31:0]),
      .rdata(data_rdata)
  );

  // SEND STAGE ONE: message build
  message_t s1_message;
  logic [4:0] s1_fold;

  always_comb begin
    s1_fold = 5'(s1_vec_q) & msi_fold_mask;
    if (s1_msi_q) begin
      s1_message.addr = ep_msi_addr;
      s1_message.data = {16'd0, ep_msi_data[15:5], (ep_msi_data[4:0] & ~msi_fold_mask) | s1_fold};
    end else begin
      s1_message.addr = vector_bit(addr_written_q, s1_vec_q) ? addr_rdata : '0;
      s1_message.data = vector_bit(data_written_q, s1_vec_q) ? data_rdata : '0;
    end
  end

  // OUTPUT QUEUE
  message_t                   out_mem        [OutDepth];
  logic     [OutPtrWidth-1:0] out_wr_ptr_q;
  logic     [OutPtrWidth-1:0] out_rd_ptr_q;
  logic     [  OutPtrWidth:0] out_count_next;
  logic                       out_pop;

  assign out_pop = irq_wr.valid && irq_wr.ready;
  assign out_count_next = out_count_q + (OutPtrWidth + 1)'(s1_valid_q) -
      (OutPtrWidth + 1)'(out_pop);

  // An event accepted now may need a slot two cycles later, behind the one in stage one. The
  // queue is empty after a clear, so the ready rises for the first cycle after it.
  logic irq_wr_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr_q   <= '0;
      out_rd_ptr_q   <= '0;
      out_count_q    <= '0;
      irqev_ready_q  <= 1'b0;
      irq_wr_valid_q <= 1'b0;
    end else if (clear) begin
      out_wr_ptr_q   <= '0;
      out_rd_ptr_q   <= '0;
      out_count_q    <= '0;
      irqev_ready_q  <= !ctrl.clear_next;
      irq_wr_valid_q <= 1'b0;
    end else begin
      if (s1_valid_q) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      out_count_q <= out_count_next;
      irqev_ready_q  <= !ctrl.clear_next &&
          ((int'(out_count_next) + int'(send_valid) + 1) <= OutDepth);
      irq_wr_valid_q <= !ctrl.clear_next && (out_count_next != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      out_mem[out_wr_ptr_q] <= s1_message;
    end
  end

  // The head is a register of its own, loaded from the entry behind the popped one, or from
  // the push when that entry is the one being written
  message_t out_head_q;
  logic [OutPtrWidth-1:0] out_next_ptr;
  logic out_head_new;

  assign out_next_ptr = out_rd_ptr_q + 1'b1;
  assign out_head_new = (out_count_q == '0) || (out_pop && (out_count_q == (OutPtrWidth + 1)'(1)));

  always_ff @(posedge clk) begin
    if (s1_valid_q && out_head_new) begin
      out_head_q <= s1_message;
    end else if (out_pop) begin
      out_head_q <= out_mem[out_next_ptr];
    end
  end

  assign irq_wr.valid = irq_wr_valid_q;
  assign irq_wr.addr  = out_head_q.addr;
  assign irq_wr.data  = 128'(out_head_q.data);
  assign irq_wr.len   = 5'(MessageBytes);

  // PER-VECTOR UPDATES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      armed_q     <= '0;
      agg_count_q <= '0;
      agg_ticks_q <= '0;
    end else if (clear) begin
      pending_q   <= '0;
      armed_q     <= '0;
      agg_count_q <= '0;
      agg_ticks_q <= '0;
    end else begin
      for (int v = 0; v < NQ; v++) begin
        if (ev_take && ev_select[v]) begin
          if (now_by_vector[v]) begin
            armed_q[v]     <= 1'b0;
            agg_count_q[v] <= '0;
            agg_ticks_q[v] <= '0;
          end else begin
            armed_q[v]     <= 1'b1;
            agg_count_q[v] <= agg_count_q[v] + 1'b1;
            if (!armed_q[v]) begin
              agg_ticks_q[v] <= '0;
            end
          end
        end else if (expire[v]) begin
          armed_q[v]     <= 1'b0;
          agg_count_q[v] <= '0;
          agg_ticks_q[v] <= '0;
        end else if (tick && armed_q[v] && agg_ticks_q[v] != 8'hFF) begin
          agg_ticks_q[v] <= agg_ticks_q[v] + 1'b1;
        end

        // A message sent covers a pending request raised in the same cycle. The event terms
        // use the vector's own bits, which equal the looked-up ones for the selected vector.
        if ((ev_take && ev_select[v] && now_by_vector[v] && !eff_mask[v]) ||
            (scan_send && pick_select_q[v])) begin
          pending_q[v] <= 1'b0;
        end else if ((ev_take && ev_select[v] && now_by_vector[v] && eff_mask[v]) || expire[v]) begin
          pending_q[v] <= 1'b1;
        end
      end
    end
  end

  // TABLE ACCESS FROM BAR0
  // A table access takes its RAM cycles only when no interrupt event holds the table port,
  // so an interrupt raised in the cycle of a table write uses the old entry.
  logic      [BAR0_DATA_W-1:0] mx_old;
  logic      [BAR0_DATA_W-1:0] mx_bytes;
  logic      [BAR0_DATA_W-1:0] mx_pba_word;
  logic      [BAR0_DATA_W-1:0] mx_rsp_q;
  logic                        req_fire;

  mx_state_e                   mx_state_next;
  logic                        mx_ready_q;
  logic                        mx_rsp_valid_q;

  assign msix.req_ready = mx_ready_q;
  assign req_fire       = msix.req_valid && msix.req_ready;
  assign msix.rsp_valid = mx_rsp_valid_q;
  assign msix.rsp_rdata = mx_rsp_q;

  always_comb begin
    for (int b = 0; b < BAR0_STRB_W; b++) begin
      mx_bytes[b*8+:8] = {8{mx_wstrb_q[b]}};
    end
    if (mx_upper) begin
      mx_old[63:33] = '0;
      mx_old[32] = vector_bit(mask_now, mx_vec);
      mx_old[31:0] = vector_bit(data_written_q, mx_vec) ? data_rdata : '0;
    end else begin
      mx_old = vector_bit(addr_written_q, mx_vec) ? addr_rdata : '0;
    end
    mx_pba_word = '0;
    for (int i = 0; i < 64; i++) begin
      for (int w = 0; w < PbaWords; w++) begin
        if (int'(msix.req_offset[11:3]) == w && w * 64 + i < NQ) begin
          mx_pba_word[i] = pending_q[w*64+i];
        end
      end
    end
  end

  // An access taken before a clear still finishes, so the BAR0 read gets its answer
  always_comb begin
    mx_state_next = mx_state_q;
    unique case (mx_state_q)
      MX_IDLE: begin
        if (req_fire) begin
          if (msix.req_pba || int'(msix.req_offset[11:4]) >= NQ) begin
            mx_state_next = msix.req_write ? MX_IDLE : MX_RESP;
          end else begin
            mx_state_next = MX_READ;
          end
        end
      end
      MX_READ:  if (mx_ram_read) mx_state_next = MX_MERGE;
      MX_MERGE: mx_state_next = mx_write_q ? MX_WRITE : MX_RESP;
      MX_WRITE: if (mx_ram_write) mx_state_next = MX_IDLE;
      MX_RESP:  mx_state_next = MX_IDLE;
      default:  mx_state_next = MX_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mx_state_q     <= MX_IDLE;
      mx_ready_q     <= 1'b0;
      mx_rsp_valid_q <= 1'b0;
    end else begin
      mx_state_q     <= mx_state_next;
      mx_ready_q     <= (mx_state_next == MX_IDLE) && !ctrl.clear_next;
      mx_rsp_valid_q <= (mx_state_next == MX_RESP);
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      mx_write_q  <= msix.req_write;
      mx_offset_q <= msix.req_offset[11:3];
      mx_wdata_q  <= msix.req_wdata;
      mx_wstrb_q  <= msix.req_wstrb;
    end
    if (mx_state_q == MX_MERGE) begin
      mx_word_q <= (mx_old & ~mx_bytes) | (mx_wdata_q & mx_bytes);
      mx_rsp_q  <= mx_old;
    end else if (req_fire) begin
      mx_rsp_q <= msix.req_pba ? mx_pba_word : '0;
    end
  end

  // Vector control and written bits; the table itself survives a controller reset.
  // They follow a RAM write by one cycle, which keeps the table port arbitration off their
  // enables. The mask is forwarded in that cycle, so an event sees the whole new entry.
  logic addr_write_q;
  logic data_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_write_q <= 1'b0;
      addr_write_q <= 1'b0;
      data_write_q <= 1'b0;
    end else begin
      mask_write_q <= mx_ram_write && mx_upper && mx_wstrb_q[4];
      addr_write_q <= mx_ram_write && !mx_upper;
      data_write_q <= mx_ram_write && mx_upper;
    end
  end

  always_comb begin
    mask_now = mask_q;
    if (mask_write_q) begin
      mask_now[mx_vec] = mx_word_q[32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q         <= '1;
      addr_written_q <= '0;
      data_written_q <= '0;
    end else if (clear && clear_func) begin
      mask_q         <= '1;
      addr_written_q <= '0;
      data_written_q <= '0;
    end else begin
      mask_q <= mask_now;
      if (data_write_q) begin
        data_written_q[mx_vec] <= 1'b1;
      end
      if (addr_write_q) begin
        addr_written_q[mx_vec] <= 1'b1;
      end
    end
  end

  // INTX
  logic [NQ-1:0] posted_q;
  logic          intx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_q <= '0;
      intx_q   <= 1'b0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        posted_q[q] <= qstate.cq_valid[q] && qstate.cq_ien[q] &&
            (qstate.cq_tail[q] != qstate.cq_head[q]);
      end
      intx_q <= (posted_q != '0) && !msix.intm[0] && !ep_msix_en && !ep_msi_en && !ctrl.clear_next;
    end
  end

  assign ep_intx = intx_q;

endmodule
