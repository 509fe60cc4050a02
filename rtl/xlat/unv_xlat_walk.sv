// PRP walker engine: list read-ahead for one context and the page entries of one request.
module unv_xlat_walk
  import unv_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned PAGE_W = 21,
    localparam int unsigned EntryIdxW = $clog2(ENTRIES),
    localparam int unsigned SaveW = PAGE_W + (HADDR_W - 3) + 1 + STATUS_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // REQUEST
    input  logic                      start,
    input  logic                      start_first,     // walker restarts at PRP1
    input  logic                      start_reload,    // position comes from the context RAM
    input  logic        [  CTX_W-1:0] req_ctx,
    input  unv_dir_e                  req_dir,
    input  logic        [CHUNK_W-1:0] req_chunk,
    input  logic        [       11:0] req_byte_off,    // offset in the first 4 KiB
    input  logic        [       31:0] req_blk_first,   // first block of the request
    input  logic        [       32:0] req_lin,         // host linear offset of the request
    input  logic        [       12:0] req_host_len,    // host bytes of the request
    input  logic        [       32:0] req_total_host,  // host bytes of the command
    input  logic        [       32:0] req_pi_low,      // MPTR low word plus the PI offset
    input  logic        [ XLEN_W-1:0] req_nbytes,
    input  logic        [HADDR_W-1:0] req_prp1,
    input  logic        [HADDR_W-1:0] req_prp2,
    input  unv_layout_t               req_layout,
    input  logic        [  SaveW-1:0] reload_state,    // context RAM word, the cycle after start
    input  logic                      stop,            // the bound context's walk ends
    output logic                      busy,
    output logic                      bound,
    output logic        [  CTX_W-1:0] bound_ctx,
    output logic                      read_pending,
    output logic        [  SaveW-1:0] save_state,

    // LIST READS
    output logic               list_req,
    input  logic               list_grant,
    output logic [HADDR_W-1:0] list_addr,
    output logic [ XLEN_W-1:0] list_len,
    input  logic               list_rsp_valid,
    input  logic [HDATA_W-1:0] list_rsp_data,
    input  logic               list_rsp_last,
    input  logic               list_rsp_err,

    // JOB TO THE SEGMENT GENERATOR
    output logic                             job_valid,
    input  logic                             job_ready,
    output logic        [         CTX_W-1:0] job_ctx,
    output unv_dir_e                         job_dir,
    output logic        [       CHUNK_W-1:0] job_chunk,
    output logic                             job_err,
    output unv_status_t                      job_status,
    output logic        [3*(HADDR_W-12)-1:0] job_frames,
    output logic        [              11:0] job_page_off,
    output logic        [              11:0] job_data_boff,
    output logic        [               5:0] job_pi_boff,
    output logic        [        XLEN_W-1:0] job_nbytes,
    output logic        [               3:0] job_nblocks,
    output logic                             job_lba4k,
    output logic                             job_ext_pi,
    output logic                             job_sep_pi,
    output logic        [       HADDR_W-1:0] job_pi_addr
);

  localparam int unsigned FrameW = HADDR_W - 12;
  localparam int unsigned SlotW = HADDR_W - 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_PREP3,
    ST_WAIT,
    ST_OFFER
  } state_e;

  state_e state;

  // REQUEST REGISTERS
  logic [CTX_W-1:0] ctx;
  unv_dir_e dir;
  logic [CHUNK_W-1:0] chunk;
  logic [11:0] byte_off;
  logic [XLEN_W-1:0] nbytes;
  logic [HADDR_W-1:0] prp1;
  logic [HADDR_W-1:0] prp2;
  logic lba4k;
  logic [31:0] mptr_high;
  logic first_req;
  logic reload_req;

  logic ext_pi;
  logic sep_pi;
  logic [2:0] blk_high;
  logic [32:0] start_lin;  // host linear offset of the request
  logic [32:0] host_last;  // host bytes less one
  logic [32:0] total_host;
  logic [32:0] start_pos;  // with the PRP1 page offset added
  logic [32:0] total_last;  // last host byte of the command, page offset added
  logic [32:0] end_pos;
  logic [32:0] pi_sum_low;
  logic [HADDR_W-1:0] pi_addr;

  logic [PAGE_W-1:0] page_first;
  logic [PAGE_W-1:0] page_last;
  logic [PAGE_W:0] cmd_end_page;  // page after the command's last one
  logic list_mode;
  logic cmd_valid;  // command values known, read-ahead may run

  // ENTRY FIFO
  logic [FrameW-1:0] entry_frame[ENTRIES];
  logic [SlotW-1:0] entry_slot[ENTRIES];
  logic [EntryIdxW-1:0] rd_ptr;
  logic [EntryIdxW:0] count;
  logic [PAGE_W-1:0] head_page;

  // LIST READ STATE
  logic [SlotW-1:0] fetch_slot;
  logic [PAGE_W-1:0] fetch_page;
  logic outstanding;
  logic [1:0] rsp_lane;
  logic [9:0] rsp_left;
  logic rsp_chain;
  logic [SlotW-1:0] rsp_slot;
  logic [EntryIdxW-1:0] wr_ptr;

  // ERRORS
  logic err_valid;
  logic [PAGE_W-1:0] err_page;
  unv_status_t err_status;
  logic sticky_err;
  unv_status_t sticky_status;

  // The PI address's low word comes summed with the request
  logic unused_fields;
  assign unused_fields = ^{req_layout.sgl, req_layout.msgl, req_layout.mptr[31:0],
                           req_blk_first[28:0]};

  assign busy = (state != ST_IDLE);
  assign bound_ctx = ctx;
  logic read_ready;  // a read of read_size fits, from the last cycle's state

  assign read_pending = outstanding || read_ready;

  // POSITION SAVED ON EVICTION
  assign save_state = {
    head_page, (count != 0) ? entry_slot[rd_ptr] : fetch_slot, sticky_err, sticky_status
  };

  // REQUEST CAPTURE AND PREPARATION
  // The request's own sums come with it from the parked list, so a request that goes on with
  // the engine's own position skips the reload cycle.
  logic [4:0] bs_shift;
  logic req_ext_pi;
  assign bs_shift   = lba4k ? 5'd12 : 5'd9;
  assign req_ext_pi = req_layout.ms8 && req_layout.ext && req_layout.pi_xfer;

  always_ff @(posedge clk) begin
    if (start) begin
      ctx <= req_ctx;
      dir <= req_dir;
      chunk <= req_chunk;
      byte_off <= req_byte_off;
      nbytes <= req_nbytes;
      prp1 <= req_prp1;
      prp2 <= req_prp2;
      lba4k <= req_layout.lba4k;
      mptr_high <= req_layout.mptr[63:32];
      first_req <= start_first;
      reload_req <= start_reload;
      ext_pi <= req_ext_pi;
      sep_pi <= req_layout.ms8 && !req_layout.ext && req_layout.pi_xfer;
      blk_high <= req_blk_first[31:29];
      pi_sum_low <= req_pi_low;
      start_lin <= req_lin;
      host_last <= 33'(req_host_len) - 33'd1;
      total_host <= req_total_host;
    end

    if (state == ST_PREP2) begin
      start_pos  <= start_lin + 33'(prp1[11:0]);
      total_last <= total_host + 33'(prp1[11:0]) - 33'd1;
    end

    if (state == ST_PREP3) begin
      end_pos <= start_pos + host_last;
      pi_addr <= {mptr_high + 32'(pi_sum_low[32]) + {29'd0, blk_high}, pi_sum_low[31:0]};
    end
  end

  assign page_first = PAGE_W'(start_pos >> 12);
  assign page_last  = PAGE_W'(end_pos >> 12);

  // LIST PAGES NEEDED
  logic need_list;
  logic [PAGE_W-1:0] list_first;
  logic fail_now;
  unv_status_t fail_status;
  logic entries_ready;
  logic pop;

  assign need_list  = list_mode && (page_last != '0);
  assign list_first = (page_first == '0) ? PAGE_W'(1) : page_first;

  always_comb begin
    fail_now = 1'b0;
    fail_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET);
    if (sticky_err) begin
      fail_now = 1'b1;
      fail_status = sticky_status;
    end else if (prp1[1:0] != 2'b00) begin
      fail_now = 1'b1;
    end else if (!list_mode && (page_last == PAGE_W'(1)) && (prp2[11:0] != '0)) begin
      fail_now = 1'b1;
    end else if (need_list && err_valid && (err_page <= page_last)) begin
      fail_now = 1'b1;
      fail_status = err_status;
    end
  end

  assign pop = (state == ST_WAIT) && need_list && (count != 0) && (head_page < list_first);
  assign entries_ready = !need_list ||
      ((count != 0) && (head_page == list_first) &&
       ({1'b0, count} > (EntryIdxW + 2)'(page_last - list_first)));

  // PAGE FRAMES OF THE REQUEST
  logic [FrameW-1:0] frames[3];
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      logic [PAGE_W-1:0] page;
      logic [EntryIdxW-1:0] index;
      page  = page_first + PAGE_W'(k);
      index = rd_ptr + EntryIdxW'(page - head_page);
      if (page == '0) begin
        frames[k] = prp1[HADDR_W-1:12];
      end else if (!list_mode) begin
        frames[k] = prp2[HADDR_W-1:12];
      end else begin
        frames[k] = entry_frame[index];
      end
    end
  end

  // REQUEST STATE MACHINE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_IDLE;
      job_valid <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start && (start_first || start_reload)) begin
            state <= ST_PREP1;
          end else if (start) begin
            state <= ST_PREP2;
          end
        end
        ST_PREP1: state <= ST_PREP2;
        ST_PREP2: state <= ST_PREP3;
        ST_PREP3: state <= ST_WAIT;
        ST_WAIT: begin
          if (fail_now || (!pop && entries_ready)) begin
            state <= ST_OFFER;
            job_valid <= 1'b1;
          end
        end
        ST_OFFER: begin
          if (job_ready) begin
            state <= ST_IDLE;
            job_valid <= 1'b0;
          end
        end
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // JOB PAYLOAD
  always_ff @(posedge clk) begin
    if (state == ST_WAIT) begin
      job_ctx <= ctx;
      job_dir <= dir;
      job_chunk <= chunk;
      job_err <= fail_now;
      job_status <= fail_status;
      job_frames <= {frames[2], frames[1], frames[0]};
      job_page_off <= start_pos[11:0];
      job_data_boff <= byte_off;
      job_pi_boff <= lba4k ? 6'd0 : {byte_off[11:9], 3'b000};
      job_nbytes <= nbytes;
      job_nblocks <= 4'(nbytes >> bs_shift);
      job_lba4k <= lba4k;
      job_ext_pi <= ext_pi;
      job_sep_pi <= sep_pi;
      job_pi_addr <= pi_addr;
    end
  end

  // BINDING AND COMMAND VALUES
  logic [SaveW-1:0] reload_q;
  assign reload_q = reload_state;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bound <= 1'b0;
      cmd_valid <= 1'b0;
      sticky_err <= 1'b0;
      sticky_status <= STATUS_OK;
      list_mode <= 1'b0;
      cmd_end_page <= '0;
    end else begin
      if (start) begin
        bound <= 1'b1;
        if (start_first || start_reload) begin
          cmd_valid <= 1'b0;
        end
      end
      if (state == ST_PREP1 && first_req) begin
        sticky_err <= 1'b0;
        sticky_status <= STATUS_OK;
      end else if (state == ST_PREP1 && reload_req) begin
        sticky_err <= reload_q[STATUS_W];
        sticky_status <= reload_q[STATUS_W-1:0];
      end
      if (state == ST_PREP3) begin
        cmd_end_page <= (PAGE_W + 1)'(PAGE_W'(total_last >> 12)) + (PAGE_W + 1)'(1);
        list_mode <= (total_last >> 12) >= 33'd2;
        cmd_valid <= 1'b1;
      end
      if (state == ST_OFFER && job_ready && job_err) begin
        sticky_err <= 1'b1;
        sticky_status <= job_status;
      end
    end
  end

  // WALK END
  // No read starts once the command has failed here or its completion is released
  logic halted;
  logic walk_over;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      halted <= 1'b0;
    end else if (stop) begin
      halted <= 1'b1;
    end
  end

  assign walk_over = stop || halted || sticky_err || (prp1[1:0] != 2'b00);

  // LIST READ ISSUE
  logic [9:0] slots_to_end;
  logic [PAGE_W:0] pages_left;
  logic [EntryIdxW:0] room;
  logic chain_read;
  logic [9:0] read_slots;
  logic [9:0] read_data;
  logic cmd_sized;

  // Counted from the page after the command's end, so one subtraction's sign marks a walk past it
  logic [PAGE_W+1:0] end_less_fetch;

  assign end_less_fetch = (PAGE_W + 2)'(cmd_end_page) - (PAGE_W + 2)'(fetch_page);

  // The pages left to read are counted a cycle ahead. fetch_page moves only at a grant, and
  // the read in flight then holds read_ready low for longer than that. A new command's count
  // is used only from the second cycle of cmd_valid.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cmd_sized <= 1'b0;
    end else begin
      cmd_sized <= cmd_valid;
    end
    pages_left <= end_less_fetch[PAGE_W+1] ? '0 : end_less_fetch[PAGE_W:0];
  end

  assign slots_to_end = 10'd512 - 10'(fetch_slot[8:0]);
  assign room = (EntryIdxW + 1)'(ENTRIES) - count;
  assign chain_read = ((PAGE_W + 1)'(slots_to_end) < pages_left) &&
      ((slots_to_end - 10'd1) <= 10'(room));

  always_comb begin
    read_slots = 10'(room);
    if ((PAGE_W + 1)'(read_slots) > pages_left) begin
      read_slots = 10'(pages_left);
    end
    if (read_slots > slots_to_end) begin
      read_slots = slots_to_end;
    end
    read_data = read_slots;
    if (chain_read) begin
      read_slots = slots_to_end;
      read_data  = slots_to_end - 10'd1;
    end
  end

  // SKIP TO THE REQUEST'S ENTRY
  // A new walk whose request starts past the list's first entries moves there by list pages.
  // Only the chain entry of each page before the request's is read, so no entry before the
  // request is read or checked. A jump is planned from registers in one cycle and made in
  // the next, and reads wait a further cycle for pages_left to follow the new position.
  typedef enum logic [1:0] {
    SKIP_IDLE,
    SKIP_PLAN,
    SKIP_JUMP,
    SKIP_SETTLE
  } skip_e;

  skip_e skip_state;
  logic past_fetch;  // the request starts past the fetch position, from the last cycle
  logic at_chain;  // the fetch position is a chain entry, read as usual
  logic skip_want;
  logic skip_busy;
  logic skip_chained;
  logic [PAGE_W-1:0] skip_page_end;  // first page of the next list page
  logic [8:0] skip_entry_qoff;
  logic skip_beyond;

  assign at_chain = (fetch_slot[8:0] == 9'h1FF) && (pages_left > (PAGE_W + 1)'(1));
  assign skip_want = (state == ST_WAIT) && cmd_sized && past_fetch && !at_chain;
  assign skip_busy = (skip_state != SKIP_IDLE);
  assign skip_beyond = skip_chained && (list_first >= skip_page_end);

  always_ff @(posedge clk) begin
    past_fetch <= list_mode && (list_first > fetch_page);
    if (skip_state == SKIP_PLAN) begin
      skip_chained <= (PAGE_W + 1)'(slots_to_end) < pages_left;
      skip_page_end <= fetch_page + PAGE_W'(slots_to_end) - PAGE_W'(1);
      skip_entry_qoff <= fetch_slot[8:0] + 9'(list_first - fetch_page);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      skip_state <= SKIP_IDLE;
    end else begin
      case (skip_state)
        SKIP_IDLE: begin
          if (skip_want && (count == '0) && !outstanding && !read_ready && !err_valid &&
              !sticky_err) begin
            skip_state <= SKIP_PLAN;
          end
        end
        SKIP_PLAN: skip_state <= SKIP_JUMP;
        SKIP_JUMP: skip_state <= SKIP_SETTLE;
        default:   skip_state <= SKIP_IDLE;
      endcase
    end
  end

  // The read is sized a cycle ahead. A start, a grant or a list beat clears it for that
  // cycle, and pops only add room.
  logic [9:0] read_size;
  logic [9:0] read_size_data;
  logic read_chain;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_ready <= 1'b0;
    end else begin
      read_ready <= cmd_valid && cmd_sized && list_mode && !outstanding && !err_valid &&
          !start && !list_grant && !list_rsp_valid && (pages_left != '0) &&
          (read_slots != '0) && (state != ST_PREP1) && !walk_over && !skip_want && !skip_busy;
    end
    read_size <= read_slots;
    read_size_data <= read_data;
    read_chain <= chain_read;
  end

  assign list_req  = read_ready && !outstanding && !err_valid && (state != ST_PREP1) &&
      !stop && !sticky_err;
  assign list_addr = {fetch_slot, 3'b000};
  assign list_len = XLEN_W'({read_size, 3'b000});

  // LIST RESPONSES
  logic [2:0] lane_first;
  logic [2:0] lane_count;
  logic [EntryIdxW:0] pushes;
  logic chain_seen;
  logic [SlotW-1:0] chain_slot;
  logic offset_bad;
  logic [PAGE_W-1:0] offset_page;

  // The page of each entry of this beat is summed from registers alone, so an entry with an
  // offset only selects one of them and the data lanes never reach an adder.
  logic [PAGE_W-1:0] beat_page[4];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      beat_page[k] = head_page + PAGE_W'(count) + PAGE_W'(k);
    end
  end

  always_comb begin
    lane_first = {1'b0, rsp_lane};
    lane_count = 3'd4 - lane_first;
    if (10'(lane_count) > rsp_left) begin
      lane_count = 3'(rsp_left);
    end
    pushes = '0;
    chain_seen = 1'b0;
    chain_slot = '0;
    offset_bad = 1'b0;
    offset_page = '0;
    for (int lane = 0; lane < 4; lane++) begin
      logic [HADDR_W-1:0] value;
      int unsigned k;
      value = list_rsp_data[lane*HADDR_W+:HADDR_W];
      k = lane - int'(lane_first);
      if (lane >= int'(lane_first) && k < int'(lane_count)) begin
        if (rsp_chain && (10'(k) == rsp_left - 10'd1)) begin
          chain_seen = 1'b1;
          chain_slot = value[HADDR_W-1:3];
          if (value[11:0] != '0 && !offset_bad) begin
            offset_bad  = 1'b1;
            offset_page = beat_page[pushes[1:0]];
          end
        end else begin
          if (value[11:0] != '0 && !offset_bad) begin
            offset_bad  = 1'b1;
            offset_page = beat_page[pushes[1:0]];
          end
          pushes = pushes + 1'b1;
        end
      end
    end
  end

  logic [3:0] lane_push;
  logic [EntryIdxW-1:0] lane_offset[4];

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      logic [2:0] offset;
      offset = 3'(lane) - lane_first;
      lane_offset[lane] = EntryIdxW'(offset);
      lane_push[lane] = (3'(lane) >= lane_first) && (offset < lane_count) &&
          !(rsp_chain && (10'(offset) == rsp_left - 10'd1));
    end
  end

  always_ff @(posedge clk) begin
    if (list_rsp_valid) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (lane_push[lane]) begin
          entry_frame[wr_ptr+lane_offset[lane]] <= list_rsp_data[lane*HADDR_W+12+:FrameW];
          entry_slot[wr_ptr+lane_offset[lane]]  <= rsp_slot + SlotW'(lane_offset[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding <= 1'b0;
      count <= '0;
      rd_ptr <= '0;
      wr_ptr <= '0;
      err_valid <= 1'b0;
      err_page <= '0;
      err_status <= STATUS_OK;
      fetch_slot <= '0;
      fetch_page <= '0;
      head_page <= '0;
      rsp_lane <= '0;
      rsp_left <= '0;
      rsp_chain <= 1'b0;
      rsp_slot <= '0;
    end else if (state == ST_PREP1 && (first_req || reload_req)) begin
      // New command or a position reloaded: drop every held entry. A read of the old command
      // may still be out, and its beats are dropped before they reach this engine.
      outstanding <= 1'b0;
      count <= '0;
      rd_ptr <= '0;
      wr_ptr <= '0;
      err_valid <= 1'b0;
      if (first_req) begin
        fetch_slot <= prp2[HADDR_W-1:3];
        fetch_page <= PAGE_W'(1);
        head_page  <= PAGE_W'(1);
        if (prp2[2:0] != '0) begin
          err_valid  <= 1'b1;
          err_page   <= PAGE_W'(1);
          err_status <= mk_status(SCT_GENERIC, SC_PRP_OFFSET);
        end
      end else begin
        fetch_slot <= reload_q[STATUS_W+1+:SlotW];
        fetch_page <= reload_q[SaveW-1-:PAGE_W];
        head_page  <= reload_q[SaveW-1-:PAGE_W];
      end
    end else begin
      // Issue
      if (list_grant) begin
        outstanding <= 1'b1;
        rsp_lane <= fetch_slot[1:0];
        rsp_left <= read_size;
        rsp_chain <= read_chain;
        rsp_slot <= fetch_slot;
        fetch_page <= fetch_page + PAGE_W'(read_size_data);
        if (!read_chain) begin
          fetch_slot <= fetch_slot + SlotW'(read_size);
        end
      end

      // Beats
      if (list_rsp_valid) begin
        rsp_lane <= '0;
        rsp_left <= rsp_left - 10'(lane_count);
        rsp_slot <= rsp_slot + SlotW'(lane_count);
        wr_ptr   <= wr_ptr + EntryIdxW'(pushes);
        if (list_rsp_last) begin
          outstanding <= 1'b0;
        end
        if (chain_seen) begin
          fetch_slot <= chain_slot;
        end
        if (!err_valid && list_rsp_err) begin
          err_valid  <= 1'b1;
          err_page   <= beat_page[0];
          err_status <= mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
        end else if (!err_valid && offset_bad) begin
          err_valid  <= 1'b1;
          err_page   <= offset_page;
          err_status <= mk_status(SCT_GENERIC, SC_PRP_OFFSET);
        end
      end

      // Pops
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
        head_page <= head_page + 1'b1;
      end

      // Skip jumps, made with nothing held or read
      if (skip_state == SKIP_JUMP) begin
        if (skip_beyond) begin
          fetch_slot[8:0] <= 9'h1FF;
          fetch_page <= skip_page_end;
          head_page <= skip_page_end;
        end else begin
          fetch_slot[8:0] <= skip_entry_qoff;
          fetch_page <= list_first;
          head_page <= list_first;
        end
      end
      count <= count + (list_rsp_valid ? pushes : '0) - ((EntryIdxW + 1)'(pop));
    end
  end

endmodule
