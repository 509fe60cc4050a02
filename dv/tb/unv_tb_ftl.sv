// FTL model: media, out-of-order completions, interleaved read packets, read pauses, abandon and abort.
module unv_tb_ftl
  import unv_pkg::*;
  import unv_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  logic [CTX_W-1:0]        cmd_tag,
    input  logic [NSID_W-1:0]       cmd_nsid,
    input  logic [LBA_W-1:0]        cmd_slba,
    input  logic [NLB_W-1:0]        cmd_nlb,
    input  logic [FTL_OPC_W-1:0]    cmd_opc,
    input  logic                    cmd_fua,
    input  logic                    cmd_pi,

    output logic                    cpl_valid,
    input  logic                    cpl_ready,
    output logic [CTX_W-1:0]        cpl_tag,
    output logic [STATUS_W-1:0]     cpl_status,

    input  logic                    wr_tvalid,
    output logic                    wr_tready,
    input  logic [HDATA_W-1:0]      wr_tdata,
    input  logic [CTX_W-1:0]        wr_tid,
    input  logic [FTL_TUSER_W-1:0]  wr_tuser,
    input  logic                    wr_tlast,

    output logic                    rd_tvalid,
    input  logic                    rd_tready,
    output logic [HDATA_W-1:0]      rd_tdata,
    output logic [CTX_W-1:0]        rd_tid,
    output logic [FTL_TUSER_W-1:0]  rd_tuser,
    output logic                    rd_tlast,

    input  logic                    pause_valid,
    output logic                    pause_ready,
    input  logic [CTX_W-1:0]        pause_tag,
    input  logic                    pause_on,

    input  logic                    abort_req,
    output logic                    abort_ack
);

  // KNOBS
  int unsigned cmd_ready_pct = 100;
  int unsigned wr_ready_pct = 100;
  int unsigned rd_valid_pct = 100;
  int unsigned cpl_latency_min = 1;
  int unsigned cpl_latency_max = 1;
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 1;
  bit out_of_order = 1'b0;  // completions and read packets of different tags
  int abandon_reply = 0;  // status returned for an abandoned command
  int unsigned cpl_batch = 0;  // hold completions until this many are ready, then send back to back
  bit hold_writes = 1'b0;  // Write completions wait until this is cleared
  // The read packet whose first block is cut_lba loses cut_beats beats at its end (negative)
  // or gets that many extra beats after its last one (positive)
  bit [63:0] cut_lba = '1;
  int cut_beats = 0;
  bit hold_range = 1'b0;  // as hold_writes, for Writes that touch the blocks below
  int unsigned hold_nsid = 1;
  bit [63:0] hold_first = '0;
  bit [63:0] hold_last = '0;
  int unsigned pause_ready_pct = 100;
  // When pause_take_max is not 0, a pause is taken pause_take_min to pause_take_max cycles
  // after its offer and a resume in the cycle after it, in place of pause_ready_pct
  int unsigned pause_take_min = 0;
  int unsigned pause_take_max = 0;
  longint unsigned pause_due = 0;
  int unsigned resume_delay = 0;  // cycles from taking a resume to its effect
  int unsigned prefer_blocks = 0;  // when not 0, a read of at least this many blocks goes first
  bit hold_cpl = 1'b0;  // no completion is offered while set
  bit hold_rd = 1'b0;  // no read beat is offered while set
  bit hold_flush = 1'b0;  // as hold_cpl, for flushes alone
  bit hold_abort_ack = 1'b0;  // the abort is acknowledged only once this is cleared

  // Counters for the tests
  int unsigned commands = 0;
  int unsigned completions = 0;
  int unsigned abandons = 0;
  int unsigned cut_packets = 0;
  int unsigned aborts = 0;
  int unsigned active = 0;
  int unsigned pauses = 0;
  int unsigned resumes = 0;

  // TAG STATE
  bit tag_active[CTX_MAX];
  unv_ftl_op_e tag_opc[CTX_MAX];
  int unsigned tag_nsid[CTX_MAX];
  bit [63:0] tag_slba[CTX_MAX];
  int unsigned tag_blocks[CTX_MAX];
  bit tag_pi[CTX_MAX];
  int unsigned tag_moved[CTX_MAX];  // blocks sent or taken
  int unsigned tag_offset[CTX_MAX];  // byte within the block being taken
  int unsigned tag_in_packet[CTX_MAX];  // blocks taken in the current write packet
  bit tag_abandoned[CTX_MAX];
  bit tag_paused[CTX_MAX];
  bit tag_mismatch[CTX_MAX];
  bit [14:0] tag_status[CTX_MAX];
  longint unsigned tag_ready[CTX_MAX];
  bit [7:0] tag_pending[CTX_MAX][bit [63:0]];  // media bytes of a write, by media key

  int read_tags[$];
  int held_tags[$];
  int cpl_tags[$];
  longint unsigned cpl_ready_cycle[$];
  int resume_tags[$];
  longint unsigned resume_cycles[$];

  // Read packet being sent
  int packet_tag;
  int unsigned packet_block;
  int unsigned packet_blocks;
  int unsigned packet_offset;
  bit beat_ends_command;
  int beat_tag;
  int unsigned packet_beats_left;  // of a packet that is cut short, beats still to send
  int unsigned packet_extra;  // of a packet that runs long, beats to add after its end
  bit packet_cut;
  bit aborting;
  bit batch_open = 1'b0;

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(0, 99) < percent;
  endfunction

  function automatic int unsigned block_bytes(int unsigned nsid);
    if (nsid == 0 || nsid > NS_MAX) return 512;
    return model.ns[nsid].block_bytes();
  endfunction

  function automatic int unsigned unit_blocks(int unsigned nsid);
    return block_bytes(nsid) == 4096 ? 1 : 8;
  endfunction

  function automatic bit [63:0] pi_tuple(int unsigned nsid, bit [63:0] lba);
    bit [63:0] tuple;
    int unsigned size;
    size = block_bytes(nsid);
    for (int i = 0; i < 8; i++) tuple[8*i+:8] = model.ftl_media.read8(nsid, lba, size + i);
    return tuple;
  endfunction

  function automatic bit [14:0] injected(int unsigned nsid, bit [63:0] slba, int unsigned blocks);
    foreach (model.ftl_error_first[i])
      if (model.ftl_error_nsid[i] == nsid && slba <= model.ftl_error_last[i] &&
          slba + blocks - 1 >= model.ftl_error_first[i])
        return model.ftl_error_status[i];
    return '0;
  endfunction

  function automatic bit held(int tag);
    if (tag_opc[tag] != FTL_WRITE) return 1'b0;
    if (hold_writes) return 1'b1;
    return hold_range && tag_nsid[tag] == hold_nsid && tag_slba[tag] <= hold_last &&
        tag_slba[tag] + tag_blocks[tag] - 1 >= hold_first;
  endfunction

  function automatic void schedule_completion(int tag);
    cpl_tags.push_back(tag);
    cpl_ready_cycle.push_back(cycle + $urandom_range(cpl_latency_min, cpl_latency_max));
  endfunction

  // A write reaches the media when the FTL completes it, so a command issued before that
  // completion still sees the old data. Data taken before an abort or reset is kept.
  function automatic void apply_writes(int tag);
    bit [63:0] index;
    if (tag_pending[tag].first(index))
      do model.ftl_media.bytes[index] = tag_pending[tag][index];
      while (tag_pending[tag].next(index));
    tag_pending[tag].delete();
  endfunction

  function automatic void pend8(int tag, bit [63:0] lba, int unsigned offset, bit [7:0] value);
    tag_pending[tag][unv_tb_media::key(tag_nsid[tag], lba, offset)] = value;
  endfunction

  function automatic void clear_all();
    for (int i = 0; i < CTX_MAX; i++) begin
      apply_writes(i);
      tag_active[i] = 1'b0;
      tag_paused[i] = 1'b0;
    end
    resume_tags.delete();
    resume_cycles.delete();
    read_tags.delete();
    held_tags.delete();
    cpl_tags.delete();
    cpl_ready_cycle.delete();
    packet_tag = -1;
    beat_tag = -1;
    active = 0;
  endfunction

  // COMMANDS
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        int tag;
        tag = cmd_tag;
        commands++;
        if (tag_active[tag])
          tb_fail($sformatf("FTL: command for tag %0d while that tag is still active", tag));
        if (!(cmd_opc inside {FTL_READ, FTL_WRITE, FTL_WZEROES, FTL_FLUSH, FTL_COMPARE}))
          tb_fail($sformatf("FTL: unknown opcode %0d on tag %0d", cmd_opc, tag));
        tag_active[tag] = 1'b1;
        active++;
        tag_opc[tag] = unv_ftl_op_e'(cmd_opc);
        tag_nsid[tag] = cmd_nsid;
        tag_slba[tag] = cmd_slba;
        tag_blocks[tag] = cmd_nlb + 1;
        tag_pi[tag] = cmd_pi;
        tag_moved[tag] = 0;
        tag_offset[tag] = 0;
        tag_in_packet[tag] = 0;
        tag_abandoned[tag] = 1'b0;
        tag_mismatch[tag] = 1'b0;
        tag_status[tag] = injected(cmd_nsid, cmd_slba, cmd_nlb + 1);
        // a format with metadata carries it in TUSER
        if (cmd_opc inside {FTL_READ, FTL_WRITE, FTL_COMPARE} && cmd_nsid >= 1 &&
            cmd_nsid <= NS_MAX && cmd_pi != model.ns[cmd_nsid].ms8)
          tb_fail($sformatf("FTL: tag %0d on namespace %0d has ftl_cmd_pi %0d", tag, cmd_nsid,
                            cmd_pi));
        tag_ready[tag] = cycle + $urandom_range(read_latency_min, read_latency_max);
        case (cmd_opc)
          FTL_READ: read_tags.push_back(tag);
          FTL_WZEROES: begin
            for (int unsigned block = 0; block < tag_blocks[tag]; block++)
              for (int unsigned offset = 0; offset < block_bytes(cmd_nsid); offset++)
                pend8(tag, cmd_slba + block, offset, 8'h00);
            schedule_completion(tag);
          end
          FTL_FLUSH: schedule_completion(tag);
          default: ;
        endcase
      end
      cmd_ready <= chance(cmd_ready_pct);
    end
  end

  // WRITE DATA
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_tready <= 1'b0;
    end else begin
      if (wr_tvalid && wr_tready && !abort_ack) begin
        int tag;
        int unsigned size;
        bit block_end;
        bit packet_end;
        tag = wr_tid;
        size = block_bytes(tag_nsid[tag]);
        if (!tag_active[tag] || !(tag_opc[tag] inside {FTL_WRITE, FTL_COMPARE}))
          tb_fail($sformatf("FTL: write beat for tag %0d, which has no write or compare", tag));
        else if (tag_abandoned[tag] || tag_moved[tag] >= tag_blocks[tag])
          tb_fail($sformatf("FTL: write beat for tag %0d after its last block or abandon", tag));
        else if (wr_tuser[TUSER_ABANDON]) begin
          if (!wr_tlast) tb_fail($sformatf("FTL: abandon on tag %0d without TLAST", tag));
          tag_abandoned[tag] = 1'b1;
          abandons++;
          schedule_completion(tag);
        end else begin
          bit [63:0] lba;
          lba = tag_slba[tag] + tag_moved[tag];
          for (int i = 0; i < 32; i++) begin
            if (tag_opc[tag] == FTL_WRITE)
              pend8(tag, lba, tag_offset[tag] + i, wr_tdata[8*i+:8]);
            else if (model.ftl_media.read8(tag_nsid[tag], lba, tag_offset[tag] + i) !=
                     wr_tdata[8*i+:8])
              tag_mismatch[tag] = 1'b1;
          end
          tag_offset[tag] += 32;
          block_end = tag_offset[tag] >= size;
          if (!block_end && wr_tuser[PI_W-1:0] != 0)
            tb_fail($sformatf("FTL: tag %0d LBA %0d: TUSER %h inside a block", tag, lba,
                              wr_tuser[PI_W-1:0]));
          if (wr_tuser[TUSER_BLK_END] != block_end)
            tb_fail($sformatf("FTL: tag %0d LBA %0d: block end flag %0d at byte %0d", tag, lba,
                              wr_tuser[TUSER_BLK_END], tag_offset[tag]));
          if (block_end) begin
            if (tag_pi[tag])
              for (int i = 0; i < 8; i++)
                if (tag_opc[tag] == FTL_WRITE)
                  pend8(tag, lba, size + i, wr_tuser[8*i+:8]);
            tag_offset[tag] = 0;
            tag_moved[tag]++;
            tag_in_packet[tag]++;
          end
          packet_end = block_end && (tag_in_packet[tag] == unit_blocks(tag_nsid[tag]) ||
                                     tag_moved[tag] == tag_blocks[tag]);
          if (wr_tlast != packet_end)
            tb_fail($sformatf("FTL: tag %0d: TLAST %0d where the unit %s", tag, wr_tlast,
                              packet_end ? "ends" : "goes on"));
          if (packet_end) tag_in_packet[tag] = 0;
          if (tag_moved[tag] == tag_blocks[tag]) begin
            if (tag_mismatch[tag] && tag_status[tag] == 0)
              tag_status[tag] = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
            if (held(tag)) held_tags.push_back(tag);
            else schedule_completion(tag);
          end
        end
      end
      wr_tready <= chance(wr_ready_pct);
    end
  end

  // READ DATA AND COMPLETIONS
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_tvalid <= 1'b0;
      rd_tlast <= 1'b0;
      rd_tdata <= '0;
      rd_tid <= '0;
      rd_tuser <= '0;
      cpl_valid <= 1'b0;
      cpl_tag <= '0;
      cpl_status <= '0;
      pause_ready <= 1'b0;
      pause_due = 0;
      abort_ack <= 1'b0;
      aborting = 1'b0;
      clear_all();
    end else begin
      bit read_busy;
      bit completion_busy;
      read_busy = rd_tvalid && !rd_tready;
      completion_busy = cpl_valid && !cpl_ready;

      // Pauses and resumes take effect before the next packet is chosen, so no packet of a
      // paused tag starts after the pause is taken. Messages taken during an abort are dropped.
      if (pause_valid && pause_ready && !abort_req) begin
        int tag;
        tag = pause_tag;
        for (int i = resume_tags.size() - 1; i >= 0; i--)
          if (resume_tags[i] == tag) begin
            resume_tags.delete(i);
            resume_cycles.delete(i);
          end
        if (pause_on) begin
          tag_paused[tag] = 1'b1;
          pauses++;
        end else begin
          resumes++;
          if (resume_delay == 0) tag_paused[tag] = 1'b0;
          else begin
            resume_tags.push_back(tag);
            resume_cycles.push_back(cycle + resume_delay);
          end
        end
      end
      while (resume_tags.size() != 0 && resume_cycles[0] <= cycle) begin
        tag_paused[resume_tags[0]] = 1'b0;
        void'(resume_tags.pop_front());
        void'(resume_cycles.pop_front());
      end
      if (pause_take_max != 0) begin
        if (!pause_valid || pause_ready) pause_due = 0;
        else if (pause_due == 0)
          pause_due = cycle + (pause_on ? $urandom_range(pause_take_min, pause_take_max) : 1);
        pause_ready <= pause_due != 0 && cycle + 1 >= pause_due;
      end else pause_ready <= chance(pause_ready_pct);

      // a read completes after its last beat is taken
      if (rd_tvalid && rd_tready) begin
        if (beat_ends_command && !aborting) schedule_completion(beat_tag);
        beat_ends_command = 1'b0;
      end

      if (!rd_tvalid || rd_tready) begin
        rd_tvalid <= 1'b0;
        if (packet_tag < 0 && !aborting) begin
          int candidates[$];
          candidates.delete();
          foreach (read_tags[i]) begin
            if (tag_paused[read_tags[i]]) continue;
            if (tag_ready[read_tags[i]] <= cycle) candidates.push_back(i);
            if (!out_of_order) break;
          end
          if (prefer_blocks != 0)
            foreach (read_tags[i])
              if (!tag_paused[read_tags[i]] && tag_ready[read_tags[i]] <= cycle &&
                  tag_blocks[read_tags[i]] >= prefer_blocks) begin
                candidates = '{i};
                break;
              end
          if (candidates.size() != 0) begin
            int pick;
            pick = candidates[$urandom_range(0, candidates.size() - 1)];
            packet_tag = read_tags[pick];
            packet_block = tag_moved[packet_tag];
            packet_blocks = tag_blocks[packet_tag] - packet_block;
            if (packet_blocks > unit_blocks(tag_nsid[packet_tag]))
              packet_blocks = unit_blocks(tag_nsid[packet_tag]);
            packet_offset = 0;
            packet_cut = tag_slba[packet_tag] + packet_block == cut_lba && cut_beats != 0;
            packet_beats_left = packet_blocks * block_bytes(tag_nsid[packet_tag]) / 32;
            packet_extra = 0;
            if (packet_cut) begin
              cut_packets++;
              if (cut_beats < 0) packet_beats_left = packet_beats_left - (-cut_beats);
              else packet_extra = cut_beats;
            end
            tag_moved[packet_tag] += packet_blocks;
            if (tag_moved[packet_tag] == tag_blocks[packet_tag]) read_tags.delete(pick);
          end
        end
        if (!hold_rd && packet_tag >= 0 && packet_beats_left == 0 && chance(rd_valid_pct)) begin
          // beats past the end of a long packet
          read_busy = 1'b1;
          rd_tvalid <= 1'b1;
          rd_tid <= packet_tag;
          rd_tdata <= {8{32'hBAD0_0000 + packet_extra}};
          rd_tuser <= '0;
          rd_tlast <= packet_extra == 1;
          beat_tag = packet_tag;
          beat_ends_command = packet_extra == 1 && tag_moved[packet_tag] == tag_blocks[packet_tag];
          packet_extra--;
          if (packet_extra == 0) packet_tag = -1;
        end else if (!hold_rd && packet_tag >= 0 && chance(rd_valid_pct)) begin
          int unsigned size;
          bit [63:0] lba;
          bit [255:0] data;
          bit block_end;
          bit last;
          size = block_bytes(tag_nsid[packet_tag]);
          lba = tag_slba[packet_tag] + packet_block;
          for (int i = 0; i < 32; i++)
            data[8*i+:8] = model.ftl_media.read8(tag_nsid[packet_tag], lba, packet_offset + i);
          block_end = packet_offset + 32 >= size;
          last = (block_end && packet_block + 1 == tag_moved[packet_tag]) || packet_beats_left == 1;
          packet_beats_left--;
          read_busy = 1'b1;
          rd_tvalid <= 1'b1;
          rd_tid <= packet_tag;
          rd_tdata <= data;
          rd_tuser <= '0;
          rd_tuser[TUSER_BLK_END] <= block_end;
          if (block_end && tag_pi[packet_tag]) rd_tuser[PI_W-1:0] <= pi_tuple(tag_nsid[packet_tag], lba);
          rd_tlast <= last && packet_extra == 0;
          beat_tag = packet_tag;
          beat_ends_command = last && packet_extra == 0 &&
              tag_moved[packet_tag] == tag_blocks[packet_tag];
          packet_offset += 32;
          if (block_end) begin
            packet_offset = 0;
            packet_block++;
          end
          if (last && packet_extra == 0) packet_tag = -1;
        end
      end

      // completions
      for (int i = 0; i < held_tags.size(); i++)
        if (!held(held_tags[i])) begin
          schedule_completion(held_tags[i]);
          held_tags.delete(i);
          i--;
        end
      if (cpl_valid && cpl_ready) begin
        cpl_valid <= 1'b0;
        completions++;
      end
      // a batch that cannot fill (the controller holds back the rest) opens after 500 cycles
      if (cpl_batch != 0 && (cpl_tags.size() >= cpl_batch ||
                             (cpl_tags.size() != 0 && cpl_ready_cycle[0] + 500 <= cycle)))
        batch_open = 1'b1;
      if (cpl_tags.size() == 0) batch_open = 1'b0;
      if ((!cpl_valid || cpl_ready) && !aborting && !hold_cpl && (cpl_batch == 0 || batch_open)) begin
        int candidates[$];
        candidates.delete();
        foreach (cpl_tags[i]) begin
          if (hold_flush && tag_opc[cpl_tags[i]] == FTL_FLUSH) continue;
          if (cpl_ready_cycle[i] <= cycle) candidates.push_back(i);
          if (!out_of_order) break;
        end
        if (candidates.size() != 0) begin
          int pick;
          int tag;
          pick = candidates[$urandom_range(0, candidates.size() - 1)];
          tag = cpl_tags[pick];
          cpl_tags.delete(pick);
          cpl_ready_cycle.delete(pick);
          completion_busy = 1'b1;
          cpl_valid <= 1'b1;
          cpl_tag <= tag;
          cpl_status <= tag_abandoned[tag] ? 15'(abandon_reply) : tag_status[tag];
          apply_writes(tag);
          tag_active[tag] = 1'b0;
          active--;
        end
      end

      // abort: finish the packet and completion in flight, then acknowledge
      if (abort_req && !aborting && !abort_ack) aborting = 1'b1;
      if (aborting && packet_tag < 0 && !read_busy && !completion_busy && !hold_abort_ack) begin
        if (!abort_ack) aborts++;
        abort_ack <= 1'b1;
        rd_tvalid <= 1'b0;
        cpl_valid <= 1'b0;
        clear_all();
      end
      if (abort_ack && !abort_req) begin
        abort_ack <= 1'b0;
        aborting = 1'b0;
      end
    end
  end

endmodule
