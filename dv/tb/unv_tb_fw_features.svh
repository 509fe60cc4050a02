// FEATURES FROM THEIR REGISTERS
// Number of Queues allocates what the host asks for, up to 128 of each
task automatic feature(input bit set, input bit [7:0] fid, input bit [31:0] cdw11,
                       output bit [31:0] dw0, output bit [14:0] status);
  bit [31:0] value;
  dw0 = '0;
  status = '0;
  case (fid)
    8'h01: if (set) write(FW_FEAT_ARB, cdw11); else read(FW_FEAT_ARB, dw0);
    8'h07: begin
      if (set) begin
        value = {cdw11[31:16] > 16'd127 ? 16'd127 : cdw11[31:16],
                 cdw11[15:0] > 16'd127 ? 16'd127 : cdw11[15:0]};
        write(TB_FW_FEAT_NQ, value);
      end
      read(TB_FW_FEAT_NQ, dw0);
    end
    8'h08: if (set) write(FW_FEAT_COAL, {16'd0, cdw11[15:0]}); else read(FW_FEAT_COAL, dw0);
    8'h09: begin
      read(FW_FEAT_CD + 4 * (cdw11[15:0] / 32), value);
      if (cdw11[15:0] > 16'd128) status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
      else if (set) begin
        value[cdw11[4:0]] = cdw11[16];
        write(FW_FEAT_CD + 4 * (cdw11[15:0] / 32), value);
      end else dw0 = {15'd0, value[cdw11[4:0]], cdw11[15:0]};
    end
    8'h0B: if (set) write(TB_FW_FEAT_AEC, cdw11); else read(TB_FW_FEAT_AEC, dw0);
    default: status = status_of(SCT_GENERIC, SC_INVALID_FIELD);
  endcase
endtask

// Error Information log page: one 64-byte entry for each error log register entry, newest
// first, then zero entries up to the length asked for
bit [31:0] error_count = 0;

task automatic error_log_page(input bit [31:0] handle, input int unsigned length);
  bit [31:0] count;
  bit [31:0] entry[16];
  bit [31:0] fields[$];
  bit [31:0] total;
  int unsigned entries;
  wait_transfer_idle();
  read(TB_FW_ERRLOG_TOTAL, total);
  read(TB_FW_ERRLOG_STATUS, count);
  entries = 0;
  fields.delete();
  while (count[4:0] != 0) begin
    bit [31:0] id;
    write(TB_FW_ERRLOG_POP, 32'd1);
    for (int poll = 0; poll < 64; poll++) begin
      read(TB_FW_ERRLOG_ID, id);
      if (id[31]) break;
    end
    if (!id[31]) tb_fail("firmware: error log entry popped with its valid bit clear");
    fields.push_back(id);
    read(TB_FW_ERRLOG_STATUS_LOC, entry[0]);
    fields.push_back(entry[0]);
    read(TB_FW_ERRLOG_LBA_LO, entry[0]);
    fields.push_back(entry[0]);
    read(TB_FW_ERRLOG_LBA_HI, entry[0]);
    fields.push_back(entry[0]);
    read(TB_FW_ERRLOG_NSID, entry[0]);
    fields.push_back(entry[0]);
    entries++;
    read(TB_FW_ERRLOG_STATUS, count);
  end
  for (int unsigned word = 0; word < length / 4 && word < 1024; word++) begin
    int unsigned index;
    int unsigned slot;
    bit [31:0] value;
    index = word / 16;
    slot = entries - 1 - index;
    value = '0;
    if (index < entries)
      case (word % 16)
        0: value = total - index;
        2: value = {fields[5*slot][15:0], 8'd0, fields[5*slot][23:16]};
        3: value = {fields[5*slot+1][31:16], fields[5*slot+1][14:0], 1'b0};
        4: value = fields[5*slot+2];
        5: value = fields[5*slot+3];
        6: value = fields[5*slot+4];
        default: value = '0;
      endcase
    write(FW_WINDOW + 4 * word, value);
  end
  transfer_to_host(handle, length);
  complete(handle, 32'd0, 32'd0, '0);
endtask

// An AER takes the lowest pending hardware event and clears its bit
task automatic answer_aen();
  bit [31:0] pending;
  bit [31:0] dw0;
  read(TB_FW_AEN_PENDING, pending);
  while (aer_handles.size() != 0 && pending != 0) begin
    read(TB_FW_AEN_DW0, dw0);
    for (int i = 0; i < 32; i++)
      if (pending[i]) begin
        write(TB_FW_AEN_PENDING, 32'd1 << i);
        break;
      end
    complete(aer_handles.pop_front(), dw0, 32'd0, '0);
    read(TB_FW_AEN_PENDING, pending);
  end
endtask
