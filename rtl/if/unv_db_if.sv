// Doorbell writes decoded from BAR0, one doorbell a transfer.
interface unv_db_if;
  import unv_pkg::*;

  logic             valid;
  logic             ready;
  logic [QID_W-1:0] qid;
  logic             is_cq;  // CQ head, else SQ tail
  logic [QSZ_W-1:0] value;

  modport regs(output valid, qid, is_cq, value, input ready);
  modport doorbell(input valid, qid, is_cq, value, output ready);
endinterface
