// Reference model of the controller, host memory image and host-side building blocks.
package unv_tb_pkg;
  import unv_pkg::*;

  // CONSTANTS
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned CQE_BYTES = 16;
  localparam longint unsigned HOST_ALLOC_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned MSIX_ADDR_BASE = 64'h0000_0000_FEE0_0000;
  localparam int unsigned MSIX_VECTORS = 129;
  localparam int unsigned MAX_QUEUES = 129;

  // Firmware registers of the error log, events and features
  localparam bit [15:0] TB_FW_FEAT_NQ = 16'h0144;
  localparam bit [15:0] TB_FW_FEAT_AEC = 16'h0148;
  localparam bit [15:0] TB_FW_ERRLOG_STATUS = 16'h0150;
  localparam bit [15:0] TB_FW_ERRLOG_POP = 16'h0154;
  localparam bit [15:0] TB_FW_ERRLOG_ID = 16'h0158;
  localparam bit [15:0] TB_FW_ERRLOG_STATUS_LOC = 16'h015C;
  localparam bit [15:0] TB_FW_ERRLOG_LBA_LO = 16'h0160;
  localparam bit [15:0] TB_FW_ERRLOG_LBA_HI = 16'h0164;
  localparam bit [15:0] TB_FW_ERRLOG_NSID = 16'h0168;
  localparam bit [15:0] TB_FW_ERRLOG_TOTAL = 16'h016C;
  localparam bit [15:0] TB_FW_AEN_PENDING = 16'h0170;
  localparam bit [15:0] TB_FW_AEN_DW0 = 16'h0174;
  localparam bit [15:0] TB_FW_LBAF = 16'h0180;
  localparam int unsigned TB_FW_IRQ_AEN = 5;

  typedef bit [7:0] byte_q_t[$];

  typedef enum int {
    WIN_DATA,
    WIN_CQ,
    WIN_MSIX,
    WIN_MSI
  } unv_tb_win_e;

  // CHECK COUNTER
  int unsigned check_failures = 0;
  longint unsigned cycle = 0;

  function automatic void tb_fail(string message);
    check_failures++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // STATUS FIELDS
  function automatic bit [14:0] status_of(bit [2:0] sct, bit [7:0] sc);
    unv_status_t status;
    status = mk_status(sct, sc);
    return status;
  endfunction

  function automatic string status_text(bit [14:0] status);
    return $sformatf("%0h/%02hh%s", status[10:8], status[7:0], status[14] ? " DNR" : "");
  endfunction

  // CRC-16 T10-DIF, bitwise
  function automatic bit [15:0] crc16_t10dif(byte_q_t data);
    bit [15:0] crc;
    crc = '0;
    foreach (data[i]) begin
      crc ^= {data[i], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[15]) crc = (crc << 1) ^ 16'h8BB7;
        else crc = crc << 1;
      end
    end
    return crc;
  endfunction

  // HOST MEMORY IMAGE
  class unv_tb_memory;
    bit [7:0] bytes[bit [63:0]];

    static function bit [7:0] background(bit [63:0] addr);
      return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'hA5;
    endfunction

    function bit [7:0] read8(bit [63:0] addr);
      if (bytes.exists(addr)) return bytes[addr];
      return background(addr);
    endfunction

    function void write8(bit [63:0] addr, bit [7:0] value);
      bytes[addr] = value;
    endfunction

    function void write32(bit [63:0] addr, bit [31:0] value);
      for (int i = 0; i < 4; i++) bytes[addr+i] = value[8*i+:8];
    endfunction

    function void write64(bit [63:0] addr, bit [63:0] value);
      for (int i = 0; i < 8; i++) bytes[addr+i] = value[8*i+:8];
    endfunction

    function bit [31:0] read32(bit [63:0] addr);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read8(addr + i);
      return value;
    endfunction

    function bit [255:0] read_word(bit [63:0] aligned);
      bit [255:0] value;
      for (int i = 0; i < 32; i++) value[8*i+:8] = read8(aligned + i);
      return value;
    endfunction

    function void fill(bit [63:0] addr, int unsigned length, bit [7:0] value);
      for (int unsigned i = 0; i < length; i++) bytes[addr+i] = value;
    endfunction
  endclass

  // MEDIA: bytes keyed by namespace, block and offset
  class unv_tb_media;
    bit [7:0] bytes[bit [63:0]];

    static function bit [63:0] key(int unsigned nsid, bit [63:0] lba, int unsigned offset);
      return {nsid[4:0], lba[45:0], offset[12:0]};
    endfunction

    static function bit [7:0] background(int unsigned nsid, bit [63:0] lba, int unsigned offset);
      bit [31:0] mix;
      mix = lba[31:0] * 32'h9E37_79B1 + offset * 32'h85EB_CA6B + nsid * 32'hC2B2_AE35;
      return mix[31:24] ^ mix[7:0];
    endfunction

    function bit [7:0] read8(int unsigned nsid, bit [63:0] lba, int unsigned offset);
      bit [63:0] index;
      index = key(nsid, lba, offset);
      if (bytes.exists(index)) return bytes[index];
      return background(nsid, lba, offset);
    endfunction

    function void write8(int unsigned nsid, bit [63:0] lba, int unsigned offset, bit [7:0] value);
      bytes[key(nsid, lba, offset)] = value;
    endfunction
  endclass

  // NAMESPACE FORMAT
  class unv_tb_ns;
    bit active;
    bit lba4k;
    bit ms8;
    bit ext;
    bit [1:0] pit;
    bit [63:0] nsze;

    function int unsigned block_bytes();
      return lba4k ? 4096 : 512;
    endfunction

    function bit [31:0] format_word();
      return {26'd0, pit, ext, ms8, lba4k, active};
    endfunction
  endclass

  // HOST ADDRESS RANGE
  class unv_tb_range;
    bit [63:0] addr;
    int unsigned length;

    function new(bit [63:0] addr_in = 0, int unsigned length_in = 0);
      addr = addr_in;
      length = length_in;
    endfunction
  endclass

  // ONE COMMAND AS THE HOST SUBMITTED IT
  class unv_tb_cmd;
    int unsigned sqid;
    bit [15:0] cid;
    int unsigned slot;
    bit [511:0] sqe;
    bit admin;

    // Expected completion
    bit [14:0] status;
    bit [14:0] status_mask = 15'h7FFF;
    bit [31:0] dw0;
    bit [31:0] dw1;
    bit check_dw0 = 1'b1;

    // Host data buffer in transfer order
    unv_tb_range ranges[$];
    bit to_host;  // data moves controller to host
    bit [7:0] data[$];  // expected host image of the buffer, for to_host
    bit check_data = 1'b1;

    // Media effect of a successful write
    int unsigned nsid;
    bit [63:0] slba;
    int unsigned blocks;

    // PRP list pages and SGL segment pages the host built for it, read-only to the controller
    bit [63:0] list_pages[$];

    bit done;
    bit [15:0] sqhd;  // SQ head its CQE reported
    bit [14:0] cqe_status;  // status its CQE reported
    longint unsigned submit_cycle;
    longint unsigned cqe_cycle;
    longint unsigned cqe_offer_cycle;  // first AWVALID cycle of the write holding its CQE

    function string name();
      return $sformatf("SQ %0d CID %0h (opcode %02h)", sqid, cid, sqe[7:0]);
    endfunction

    function int unsigned length();
      int unsigned total = 0;
      foreach (ranges[i]) total += ranges[i].length;
      return total;
    endfunction
  endclass

  // QUEUE STATE AS THE HOST KNOWS IT
  class unv_tb_queue;
    bit exists;
    bit [63:0] base;
    int unsigned entries;
    int unsigned cqid;  // SQ: its CQ
    int unsigned priority_class;  // SQ: 0 urgent to 3 low
    int unsigned vector;  // CQ
    bit ien;  // CQ
    int unsigned tail;  // SQ: tail of the SQEs placed; CQ: next slot the model expects
    int unsigned rung;  // SQ: tail last written to the doorbell
    int unsigned head;  // SQ: last SQ head reported; CQ: last head the host wrote
    bit phase;  // CQ
    int unsigned slot_bytes[];  // CQ: bytes written per slot since consumed
    int unsigned slot_state[];  // SQ: 0 placed, 1 published by a doorbell, 2 read requested
    int unsigned slot_returned[];  // SQ: bytes of the slot returned to the controller
    bit [15:0] next_cid;  // SQ

    function void setup(bit [63:0] base_in, int unsigned entries_in);
      exists = 1'b1;
      base = base_in;
      entries = entries_in;
      tail = 0;
      rung = 0;
      head = 0;
      phase = 1'b1;
      slot_bytes = new[entries_in];
      slot_state = new[entries_in];
      slot_returned = new[entries_in];
    endfunction

    function int unsigned used();
      return (tail + entries - head) % entries;
    endfunction

    function bit full();
      return ((tail + 1) % entries) == head;
    endfunction
  endclass

  // WRITE WINDOW: where a host write may land
  class unv_tb_window;
    unv_tb_win_e kind;
    bit [63:0] addr;
    bit [63:0] length;
    unv_tb_cmd owner;
    int unsigned index;  // CQ id or vector

    function bit covers(bit [63:0] address);
      return address >= addr && address < addr + length;
    endfunction
  endclass

  // MSI-X TABLE AS PROGRAMMED BY THE HOST
  typedef struct {
    bit [63:0] addr;
    bit [31:0] data;
    bit masked;
    bit valid;
  } unv_tb_msix_t;

  // REFERENCE MODEL
  class unv_tb_model;
    unv_tb_memory host;
    unv_tb_media expected_media;
    unv_tb_media ftl_media;
    unv_tb_queue sq[MAX_QUEUES];
    unv_tb_queue cq[MAX_QUEUES];
    unv_tb_ns ns[NS_MAX + 1];
    unv_tb_cmd outstanding[bit [31:0]];
    unv_tb_cmd media_writers[$];  // commands predicted to change the media
    unv_tb_window windows[$];
    unv_tb_msix_t msix[MSIX_VECTORS];
    int unsigned irq_pending[MSIX_VECTORS];
    int unsigned irq_count[MSIX_VECTORS];
    bit [127:0] reaped[MAX_QUEUES][$];  // CQEs checked and waiting for the host
    bit msix_enabled;
    bit msi_enabled;
    bit [63:0] msi_addr;
    bit [15:0] msi_data;
    int unsigned mdts_bytes = 128 * 1024;
    int unsigned dstrd = 0;
    bit [63:0] next_page = HOST_ALLOC_BASE;
    int unsigned completed = 0;
    int unsigned data_writes = 0;

    // LIST READS AFTER THE CQE
    // Once a command's CQE address has been offered, the host may free its PRP list and SGL
    // segment pages, so no new read of them may be offered. A read offered earlier may still
    // return. The pages of a command are closed when its CQE is checked, and the reads
    // offered between its CQE address and that check are looked up in a log of recent reads.
    longint unsigned write_offer;  // first AWVALID cycle of the write whose beats land now
    bit [63:0] read_log_addr[$];  // reads offered since the oldest write still in flight
    longint unsigned read_log_cycle[$];
    longint unsigned closed_cycle[bit [51:0]];  // page number to the CQE address cycle
    string closed_name[bit [51:0]];
    int unsigned late_list_reads = 0;

    // FTL error injection by block range, predicted as the FTL returns it
    bit [63:0] ftl_error_first[$];
    bit [63:0] ftl_error_last[$];
    int unsigned ftl_error_nsid[$];
    bit [14:0] ftl_error_status[$];

    function new();
      byte_q_t check_value;
      check_value = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
      if (crc16_t10dif(check_value) != 16'hD0DB)
        tb_fail($sformatf("model CRC-16 of \"123456789\" is %h, expected D0DB", crc16_t10dif(check_value)));
      host = new();
      expected_media = new();
      ftl_media = new();
      reset();
      for (int i = 0; i <= NS_MAX; i++) ns[i] = new();
    endfunction

    // Controller reset: queues and commands are gone, memory stays
    function void reset();
      for (int i = 0; i < MAX_QUEUES; i++) begin
        sq[i] = new();
        cq[i] = new();
        reaped[i].delete();
      end
      outstanding.delete();
      windows.delete();
      for (int i = 0; i < MSIX_VECTORS; i++) begin
        irq_pending[i] = 0;
        irq_count[i] = 0;
      end
      for (int i = 0; i < MSIX_VECTORS; i++) begin
        msix[i].addr = MSIX_ADDR_BASE + 16 * i;
        msix[i].data = 32'h0000_4000 + i;
        msix[i].masked = 1'b1;  // vector control resets to masked
        msix[i].valid = 1'b0;
      end
      windows_for_msi();
      read_log_addr.delete();
      read_log_cycle.delete();
    endfunction

    function void windows_for_msi();
      unv_tb_window window;
      window = new();
      window.kind = WIN_MSIX;
      window.addr = MSIX_ADDR_BASE;
      window.length = 16 * MSIX_VECTORS;
      windows.push_back(window);
    endfunction

    // HOST ALLOCATION
    function bit [63:0] alloc_pages(int unsigned pages, bit scatter = 1'b1);
      bit [63:0] addr;
      if (scatter) next_page += PAGE_BYTES * ($urandom_range(0, 3));
      addr = next_page;
      next_page += PAGE_BYTES * pages;
      return addr;
    endfunction

    // QUEUES
    function void create_cq(int unsigned qid, bit [63:0] base, int unsigned entries,
                            int unsigned vector, bit ien);
      unv_tb_window window;
      cq[qid].setup(base, entries);
      cq[qid].vector = vector;
      cq[qid].ien = ien;
      host.fill(base, entries * CQE_BYTES, 8'h00);
      window = new();
      window.kind = WIN_CQ;
      window.addr = base;
      window.length = entries * CQE_BYTES;
      window.index = qid;
      windows.push_front(window);
    endfunction

    function void create_sq(int unsigned qid, bit [63:0] base, int unsigned entries,
                            int unsigned cqid, int unsigned priority_class);
      sq[qid].setup(base, entries);
      sq[qid].cqid = cqid;
      sq[qid].priority_class = priority_class;
      sq[qid].next_cid = 16'h0100 * qid[7:0];
    endfunction

    function void delete_sq(int unsigned qid);
      sq[qid].exists = 1'b0;
    endfunction

    function void delete_cq(int unsigned qid);
      cq[qid].exists = 1'b0;
      foreach (windows[i]) begin
        if (windows[i].kind == WIN_CQ && windows[i].index == qid) begin
          windows.delete(i);
          break;
        end
      end
    endfunction

    // NAMESPACES
    function void set_ns(int unsigned nsid, bit [63:0] nsze, bit lba4k = 1'b0, bit ms8 = 1'b0,
                         bit ext = 1'b0, bit [1:0] pit = 2'd0);
      ns[nsid].active = 1'b1;
      ns[nsid].nsze = nsze;
      ns[nsid].lba4k = lba4k;
      ns[nsid].ms8 = ms8;
      ns[nsid].ext = ext;
      ns[nsid].pit = pit;
    endfunction

    // PRP BUILDING
    // Places a buffer of the given length at a first-page offset, scattering pages,
    // and returns PRP1 and PRP2. list_offset places the first list page entry.
    function void build_prp(unv_tb_cmd cmd, int unsigned length, int unsigned first_offset,
                            int unsigned list_offset, output bit [63:0] prp1,
                            output bit [63:0] prp2);
      int unsigned pages;
      bit [63:0] page_addr[$];
      int unsigned remaining;
      int unsigned piece;
      bit [63:0] list_page;
      unv_tb_range range;
      int unsigned slot;
      int unsigned slots;

      pages = (first_offset + length + PAGE_BYTES - 1) / PAGE_BYTES;
      for (int unsigned i = 0; i < pages; i++) page_addr.push_back(alloc_pages(1));

      // data ranges in transfer order
      remaining = length;
      for (int unsigned i = 0; i < pages; i++) begin
        int unsigned offset = (i == 0) ? first_offset : 0;
        piece = PAGE_BYTES - offset;
        if (piece > remaining) piece = remaining;
        range = new(page_addr[i] + offset, piece);
        cmd.ranges.push_back(range);
        remaining -= piece;
      end

      prp1 = page_addr[0] + first_offset;
      prp2 = '0;
      if (pages == 2) prp2 = page_addr[1];
      if (pages > 2) begin
        list_page = alloc_pages(1);
        cmd.list_pages.push_back(list_page);
        prp2 = list_page + list_offset;
        slot = list_offset / 8;
        for (int unsigned i = 1; i < pages; i++) begin
          slots = PAGE_BYTES / 8;
          // the last slot of a list page chains only when more than one entry remains
          if (slot == slots - 1 && i != pages - 1) begin
            bit [63:0] next_list;
            next_list = alloc_pages(1);
            cmd.list_pages.push_back(next_list);
            host.write64(list_page + 8 * slot, next_list);
            list_page = next_list;
            slot = 0;
          end
          host.write64(list_page + 8 * slot, page_addr[i]);
          slot++;
        end
      end
    endfunction

    // Gives the buffer a poison fill so that missing data shows
    function void poison(unv_tb_cmd cmd);
      foreach (cmd.ranges[i]) host.fill(cmd.ranges[i].addr, cmd.ranges[i].length, 8'hDB);
    endfunction

    // SQE BUILDING
    static function bit [511:0] sqe_io(bit [7:0] opcode, bit [15:0] cid, bit [31:0] nsid,
                                       bit [63:0] prp1, bit [63:0] prp2, bit [63:0] slba,
                                       bit [15:0] nlb);
      bit [511:0] sqe;
      sqe = '0;
      sqe[7:0] = opcode;
      sqe[31:16] = cid;
      sqe[63:32] = nsid;
      sqe[255:192] = prp1;
      sqe[319:256] = prp2;
      sqe[383:320] = slba;
      sqe[399:384] = nlb;
      return sqe;
    endfunction

    static function bit [511:0] sqe_admin(bit [7:0] opcode, bit [15:0] cid, bit [31:0] nsid,
                                          bit [63:0] prp1, bit [63:0] prp2, bit [31:0] cdw10,
                                          bit [31:0] cdw11);
      bit [511:0] sqe;
      sqe = '0;
      sqe[7:0] = opcode;
      sqe[31:16] = cid;
      sqe[63:32] = nsid;
      sqe[255:192] = prp1;
      sqe[319:256] = prp2;
      sqe[351:320] = cdw10;
      sqe[383:352] = cdw11;
      return sqe;
    endfunction

    // Identify data as firmware returns it
    static function bit [7:0] identify_byte(int unsigned cns, int unsigned nsid,
                                            int unsigned offset);
      bit [31:0] mix;
      mix = (offset + 1) * 32'h0101_0321 ^ (cns << 24) ^ (nsid << 16);
      return mix[23:16] ^ mix[7:0];
    endfunction

    // FIRMWARE ANSWERS
    // Number of Queues: 128 SQs and 128 CQs, zero-based
    function bit [31:0] queue_reply();
      return 32'h007F_007F;
    endfunction

    // Error status event: invalid doorbell register or invalid doorbell value, error log page
    function bit [31:0] aer_reply(bit [7:0] kind);
      bit [7:0] info;
      info = (kind == EVT_DB_NO_QUEUE) ? 8'h00 : 8'h01;
      return {8'h00, 8'h01, info, 8'h00};
    endfunction

    // An error the controller finds itself carries DNR, with M and CRD clear
    function void controller_error(unv_tb_cmd cmd, bit [2:0] sct, bit [7:0] sc);
      cmd.status = {1'b1, 1'b0, 2'b00, sct, sc};
      cmd.status_mask = 15'h7FFF;
    endfunction

    // PREDICTION OF AN I/O COMMAND
    function void predict_io(unv_tb_cmd cmd);
      bit [7:0] opcode;
      int unsigned nsid;
      int unsigned block_bytes;
      bit [63:0] last_lba;
      opcode = cmd.sqe[7:0];
      nsid = cmd.sqe[63:32];
      cmd.nsid = nsid;
      cmd.slba = cmd.sqe[383:320];
      cmd.blocks = cmd.sqe[399:384] + 1;
      cmd.dw0 = '0;
      cmd.dw1 = '0;
      cmd.status = '0;
      cmd.to_host = (opcode == OPC_READ);
      cmd.data.delete();

      if (!(opcode inside {OPC_READ, OPC_WRITE, OPC_WRITE_ZEROES, OPC_FLUSH, OPC_COMPARE})) begin
        cmd.status = status_of(SCT_GENERIC, SC_INVALID_OPCODE);
        return;
      end
      if (opcode == OPC_FLUSH) begin
        if (nsid != 32'hFFFF_FFFF && (nsid == 0 || nsid > NS_MAX || !ns[nsid].active))
          controller_error(cmd, SCT_GENERIC, SC_INVALID_NS);
        return;
      end
      if (nsid == 0 || nsid > NS_MAX || !ns[nsid].active) begin
        controller_error(cmd, SCT_GENERIC, SC_INVALID_NS);
        return;
      end
      block_bytes = ns[nsid].block_bytes();
      last_lba = cmd.slba + cmd.blocks - 1;
      if (opcode != OPC_WRITE_ZEROES && mdts_bytes != 0 && cmd.blocks * block_bytes > mdts_bytes) begin
        controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
        return;
      end
      if (last_lba >= ns[nsid].nsze || last_lba < cmd.slba) begin
        controller_error(cmd, SCT_GENERIC, SC_LBA_RANGE);
        return;
      end
      if (opcode != OPC_WRITE_ZEROES && cmd.sqe[193:192] != 2'b00) begin
        controller_error(cmd, SCT_GENERIC, SC_PRP_OFFSET);
        return;
      end
      foreach (ftl_error_first[i]) begin
        if (ftl_error_nsid[i] == nsid && cmd.slba <= ftl_error_last[i] &&
            last_lba >= ftl_error_first[i]) begin
          cmd.status = ftl_error_status[i];
          return;
        end
      end

      if (opcode inside {OPC_WRITE, OPC_WRITE_ZEROES}) media_writers.push_back(cmd);
      case (opcode)
        OPC_READ: begin
          for (int unsigned block = 0; block < cmd.blocks; block++)
            for (int unsigned offset = 0; offset < block_bytes; offset++)
              cmd.data.push_back(expected_media.read8(nsid, cmd.slba + block, offset));
        end
        OPC_WRITE: begin
          int unsigned index = 0;
          foreach (cmd.ranges[i])
            for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
              expected_media.write8(nsid, cmd.slba + index / block_bytes, index % block_bytes,
                                    host.read8(cmd.ranges[i].addr + offset));
              index++;
            end
        end
        OPC_WRITE_ZEROES: begin
          for (int unsigned block = 0; block < cmd.blocks; block++)
            for (int unsigned offset = 0; offset < block_bytes; offset++)
              expected_media.write8(nsid, cmd.slba + block, offset, 8'h00);
        end
        OPC_COMPARE: begin
          int unsigned index = 0;
          bit differs = 1'b0;
          foreach (cmd.ranges[i])
            for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
              if (expected_media.read8(nsid, cmd.slba + index / block_bytes,
                                       index % block_bytes) !=
                  host.read8(cmd.ranges[i].addr + offset))
                differs = 1'b1;
              index++;
            end
          if (differs) cmd.status = status_of(SCT_MEDIA, SC_COMPARE_FAIL);
        end
        default: ;
      endcase
    endfunction

    // SUBMISSION
    static function bit [31:0] key(int unsigned sqid, bit [15:0] cid);
      return {sqid[15:0], cid};
    endfunction

    function void submitted(unv_tb_cmd cmd);
      unv_tb_window window;
      if (outstanding.exists(key(cmd.sqid, cmd.cid)))
        tb_fail($sformatf("testbench: %s submitted twice", cmd.name()));
      outstanding[key(cmd.sqid, cmd.cid)] = cmd;
      cmd.submit_cycle = cycle;
      if (cmd.to_host) begin
        foreach (cmd.ranges[i]) begin
          window = new();
          window.kind = WIN_DATA;
          window.addr = cmd.ranges[i].addr;
          window.length = cmd.ranges[i].length;
          window.owner = cmd;
          windows.push_back(window);
        end
      end
    endfunction

    // SQ SLOT OWNERSHIP
    function void placed(int unsigned qid, int unsigned slot);
      sq[qid].slot_state[slot] = 0;
      sq[qid].slot_returned[slot] = 0;
    endfunction

    function void published(int unsigned qid, int unsigned tail);
      unv_tb_queue queue;
      queue = sq[qid];
      for (int unsigned slot = queue.rung; slot != tail; slot = (slot + 1) % queue.entries)
        queue.slot_state[slot] = 1;
      queue.rung = tail;
    endfunction

    function int find_sq(bit [63:0] addr);
      for (int q = 0; q < MAX_QUEUES; q++)
        if (sq[q].exists && addr >= sq[q].base && addr < sq[q].base + sq[q].entries * SQE_BYTES)
          return q;
      return -1;
    endfunction

    // A fetch may read only published slots, each once
    function void fetch_request(bit [63:0] addr, int unsigned bytes);
      int q;
      int unsigned first;
      int unsigned last;
      q = find_sq(addr);
      if (q < 0) begin
        tb_fail($sformatf("SQE fetch at %h lies in no SQ", addr));
        return;
      end
      first = (addr - sq[q].base) / SQE_BYTES;
      last = (addr + bytes - 1 - sq[q].base) / SQE_BYTES;
      if (last >= sq[q].entries) tb_fail($sformatf("SQE fetch at %h runs past the end of SQ %0d", addr, q));
      for (int unsigned slot = first; slot <= last && slot < sq[q].entries; slot++) begin
        if (sq[q].slot_state[slot] == 0)
          tb_fail($sformatf("SQ %0d slot %0d fetched beyond the written tail %0d", q, slot, sq[q].rung));
        else if (sq[q].slot_state[slot] == 2)
          tb_fail($sformatf("SQ %0d slot %0d fetched a second time", q, slot));
        sq[q].slot_state[slot] = 2;
        sq[q].slot_returned[slot] = 0;
      end
    endfunction

    function void fetch_returned(bit [63:0] aligned);
      int q;
      q = find_sq(aligned);
      if (q >= 0) sq[q].slot_returned[(aligned - sq[q].base) / SQE_BYTES] += 32;
    endfunction

    function bit idle();
      return outstanding.num() == 0;
    endfunction

    // HOST WRITE STREAM
    // Called for every beat in write order with the bytes the strobes select.
    function void host_write(bit [63:0] aligned, bit [255:0] data, bit [31:0] strobe);
      unv_tb_window window;
      bit [63:0] addr;
      for (int lane = 0; lane < 32; lane++) begin
        if (!strobe[lane]) continue;
        addr = aligned + lane;
        window = find_window(addr);
        if (window == null) begin
          tb_fail($sformatf("host write to %h lies in no buffer, CQ or interrupt address", addr));
          host.write8(addr, data[8*lane+:8]);
          continue;
        end
        host.write8(addr, data[8*lane+:8]);
        case (window.kind)
          WIN_DATA: data_writes++;
          WIN_CQ: cq_byte(window.index, addr);
          WIN_MSIX: if (addr[1:0] == 2'd3) msix_write(addr);
          WIN_MSI: if (addr == msi_addr + 1) msi_write(addr);
          default: ;
        endcase
      end
    endfunction

    function unv_tb_window find_window(bit [63:0] addr);
      foreach (windows[i]) if (windows[i].covers(addr)) return windows[i];
      return null;
    endfunction

    function void cq_byte(int unsigned cqid, bit [63:0] addr);
      unv_tb_queue queue;
      int unsigned slot;
      queue = cq[cqid];
      slot = (addr - queue.base) / CQE_BYTES;
      queue.slot_bytes[slot]++;
      if (queue.slot_bytes[slot] == CQE_BYTES) begin
        queue.slot_bytes[slot] = 0;
        check_cqe(cqid, slot);
      end
    endfunction

    // CQE CHECK
    function void check_cqe(int unsigned cqid, int unsigned slot);
      unv_tb_queue queue;
      unv_tb_queue squeue;
      unv_tb_cmd cmd;
      bit [127:0] bits;
      bit [15:0] sqhd;
      bit [15:0] sqid;
      bit [15:0] cid;
      bit [14:0] status;
      bit phase;
      int unsigned span;
      int unsigned limit;

      queue = cq[cqid];
      for (int i = 0; i < CQE_BYTES; i++) bits[8*i+:8] = host.read8(queue.base + slot * CQE_BYTES + i);
      sqhd = bits[79:64];
      sqid = bits[95:80];
      cid = bits[111:96];
      phase = bits[112];
      status = bits[127:113];

      // slot and phase follow from the CQ tail
      if (slot != queue.tail)
        tb_fail($sformatf("CQ %0d: CQE in slot %0d, expected slot %0d", cqid, slot, queue.tail));
      if (phase != queue.phase)
        tb_fail($sformatf("CQ %0d slot %0d: phase %0d, expected %0d", cqid, slot, phase,
                          queue.phase));
      if (queue.full())
        tb_fail($sformatf("CQ %0d: CQE written to slot %0d while full (head %0d)", cqid, slot,
                          queue.head));
      queue.tail = (slot + 1) % queue.entries;
      if (queue.tail == 0) queue.phase = !queue.phase;
      reaped[cqid].push_back(bits);

      if (!outstanding.exists(key(sqid, cid))) begin
        tb_fail($sformatf("CQ %0d slot %0d: CQE for SQ %0d CID %h, which is not outstanding",
                          cqid, slot, sqid, cid));
        return;
      end
      cmd = outstanding[key(sqid, cid)];
      outstanding.delete(key(sqid, cid));
      cmd.done = 1'b1;
      cmd.sqhd = sqhd;
      cmd.cqe_status = status;
      cmd.cqe_cycle = cycle;
      close_lists(cmd);
      completed++;
      squeue = sq[sqid];

      if (squeue.cqid != cqid)
        tb_fail($sformatf("%s: CQE on CQ %0d, its SQ is bound to CQ %0d", cmd.name(), cqid,
                          squeue.cqid));
      if ((status & cmd.status_mask) != (cmd.status & cmd.status_mask))
        tb_fail($sformatf("%s: status %s, expected %s", cmd.name(), status_text(status),
                          status_text(cmd.status)));
      if (cmd.check_dw0 && bits[31:0] != cmd.dw0)
        tb_fail($sformatf("%s: DW0 %h, expected %h", cmd.name(), bits[31:0], cmd.dw0));
      if (cmd.check_dw0 && bits[63:32] != cmd.dw1)
        tb_fail($sformatf("%s: DW1 %h, expected %h", cmd.name(), bits[63:32], cmd.dw1));

      // The SQ head moves forward from the last one reported, passes only SQEs already read and
      // never passes the written tail. Its position against the command's own slot is not
      // checked, because the host may already have reused that slot.
      if (squeue.entries != 0) begin
        int unsigned count;
        count = squeue.entries;
        span = (sqhd + count - squeue.head) % count;
        limit = (squeue.rung + count - squeue.head) % count;
        if (sqhd >= count || span > limit)
          tb_fail($sformatf("%s: SQ head %0d is behind the last one reported (%0d) or past the tail %0d",
                            cmd.name(), sqhd, squeue.head, squeue.rung));
        else begin
          for (int unsigned slot = squeue.head; slot != sqhd; slot = (slot + 1) % count)
            if (squeue.slot_returned[slot] < SQE_BYTES) begin
              tb_fail($sformatf("%s: SQ head %0d passes slot %0d, whose SQE read has not returned",
                                cmd.name(), sqhd, slot));
              break;
            end
          squeue.head = sqhd;
        end
      end

      // data before the CQE: the image must hold it now
      if (cmd.to_host && cmd.status == 0 && cmd.check_data) check_buffer(cmd);

      // no data write may follow the CQE
      for (int i = windows.size() - 1; i >= 0; i--)
        if (windows[i].kind == WIN_DATA && windows[i].owner == cmd) windows.delete(i);

      if (queue.ien) irq_pending[queue.vector]++;
    endfunction

    function void check_buffer(unv_tb_cmd cmd);
      int unsigned index = 0;
      int unsigned wrong = 0;
      bit [63:0] first_wrong;
      foreach (cmd.ranges[i])
        for (int unsigned offset = 0; offset < cmd.ranges[i].length; offset++) begin
          if (index < cmd.data.size() &&
              host.read8(cmd.ranges[i].addr + offset) != cmd.data[index]) begin
            if (wrong == 0) first_wrong = cmd.ranges[i].addr + offset;
            wrong++;
          end
          index++;
        end
      if (wrong != 0)
        tb_fail($sformatf("%s: %0d of %0d buffer bytes wrong or not yet written at its CQE (first at %h)",
                          cmd.name(), wrong, index, first_wrong));
    endfunction

    // INTERRUPTS
    function void msix_write(bit [63:0] addr);
      int unsigned vector;
      bit [31:0] value;
      vector = (addr - MSIX_ADDR_BASE) / 16;
      value = host.read32({addr[63:2], 2'b00});
      if (!msix_enabled) tb_fail($sformatf("MSI-X write to vector %0d with MSI-X off", vector));
      if (addr[3:2] != 2'b00 || vector >= MSIX_VECTORS || !msix[vector].valid)
        tb_fail($sformatf("MSI-X write at %h matches no programmed table entry", addr));
      else begin
        if (value != msix[vector].data)
          tb_fail($sformatf("MSI-X vector %0d: data %h, expected %h", vector, value,
                            msix[vector].data));
        if (msix[vector].masked)
          tb_fail($sformatf("MSI-X vector %0d: message sent while masked", vector));
        // coalescing is off in these tests, so every CQE has its own message
        if (irq_pending[vector] == 0)
          tb_fail($sformatf("MSI-X vector %0d: message with no CQE before it", vector));
        else irq_pending[vector]--;
        irq_count[vector]++;
      end
    endfunction

    function void msi_write(bit [63:0] addr);
      int unsigned vector;
      bit [15:0] value;
      value = {host.read8(msi_addr + 1), host.read8(msi_addr)};
      vector = value ^ msi_data;
      if (vector >= MSIX_VECTORS || irq_pending[vector] == 0)
        tb_fail($sformatf("MSI write %h with no CQE before it", value));
      else begin
        irq_pending[vector]--;
        irq_count[vector]++;
      end
    endfunction

    // HOST READS AS OFFERED
    // Called in the first cycle of each ARVALID, with the first AWVALID cycle of the oldest
    // write not yet written (all ones when there is none)
    function void read_offered(bit [63:0] addr, bit [7:0] len, bit [2:0] size,
                               longint unsigned oldest);
      bit [63:0] last;
      last = (addr & ~((64'd1 << size) - 1)) + (len + 1) * (64'd1 << size) - 1;
      for (bit [63:0] page = addr >> 12; page <= last >> 12; page++)
        if (closed_cycle.exists(page[51:0]) && cycle > closed_cycle[page[51:0]])
          late_list_read(addr, cycle, closed_name[page[51:0]], closed_cycle[page[51:0]]);
      while (read_log_cycle.size() != 0 && read_log_cycle[0] < oldest) begin
        void'(read_log_addr.pop_front());
        void'(read_log_cycle.pop_front());
      end
      read_log_addr.push_back(addr);
      read_log_cycle.push_back(cycle);
    endfunction

    function void late_list_read(bit [63:0] addr, longint unsigned offered, string owner,
                                 longint unsigned cqe_offer);
      late_list_reads++;
      if (late_list_reads <= 8)
        tb_fail($sformatf("host read at %h offered at cycle %0d, in a list or segment page of %s, whose CQE address was offered at cycle %0d",
                          addr, offered, owner, cqe_offer));
      else check_failures++;
    endfunction

    // At a command's CQE: the reads offered since its CQE address, then its pages closed
    function void close_lists(unv_tb_cmd cmd);
      cmd.cqe_offer_cycle = write_offer;
      foreach (cmd.list_pages[i]) begin
        bit [51:0] page;
        page = cmd.list_pages[i] >> 12;
        foreach (read_log_addr[k])
          if (read_log_cycle[k] > cmd.cqe_offer_cycle && read_log_addr[k][63:12] == page)
            late_list_read(read_log_addr[k], read_log_cycle[k], cmd.name(), cmd.cqe_offer_cycle);
        closed_cycle[page] = cmd.cqe_offer_cycle;
        closed_name[page] = cmd.name();
      end
    endfunction

    // FINAL CHECKS
    function void check_media();
      int unsigned wrong = 0;
      bit [63:0] first_key;
      foreach (expected_media.bytes[index]) begin
        bit [7:0] seen;
        seen = ftl_media.bytes.exists(index) ? ftl_media.bytes[index] :
            unv_tb_media::background(index[63:59], index[58:13], index[12:0]);
        if (seen != expected_media.bytes[index]) begin
          if (wrong == 0) first_key = index;
          wrong++;
        end
      end
      if (wrong != 0)
        tb_fail($sformatf("media: %0d bytes differ from the model (first NS %0d LBA %0d byte %0d)",
                          wrong, first_key[63:59], first_key[58:13], first_key[12:0]));
    endfunction

    function void check_quiet(bit interrupts = 1'b1);
      foreach (outstanding[index])
        tb_fail($sformatf("%s never completed", outstanding[index].name()));
      if (interrupts)
        for (int i = 0; i < MSIX_VECTORS; i++)
          if (irq_pending[i] != 0 && !msix[i].masked)
            tb_fail($sformatf("vector %0d: %0d CQEs with no interrupt after them", i,
                              irq_pending[i]));
    endfunction
  endclass

  unv_tb_model model;

endpackage
