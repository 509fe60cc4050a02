// Static queue context writes; firmware is their only writer.
interface unv_qcfg_if;
  import unv_pkg::*;

  logic                   valid;
  logic                   ready;
  unv_qop_e               op;
  logic     [  QID_W-1:0] qid;
  logic     [HADDR_W-1:0] base;
  logic     [  QSZ_W-1:0] qsize;  // entries minus one
  logic     [  QID_W-1:0] cqid;  // CQ of an SQ
  logic     [        1:0] prio;  // SQ priority class
  logic     [  VEC_W-1:0] vector;  // CQ interrupt vector
  logic                   ien;  // CQ interrupts enabled

  modport fw(output valid, op, qid, base, qsize, cqid, prio, vector, ien, input ready);
  modport doorbell(input valid, op, qid, base, qsize, cqid, prio, vector, ien, output ready);
endinterface
