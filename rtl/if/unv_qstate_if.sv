// Per-queue state, each field driven by its only writer and read by the others.
interface unv_qstate_if #(
    parameter int unsigned NQ = unv_pkg::NQ_MAX
);
  import unv_pkg::*;

  // STATIC FIELDS AND HOST POINTERS (doorbell)
  logic [   NQ-1:0]            sq_valid;
  logic [   NQ-1:0][QSZ_W-1:0] sq_tail;
  logic [   NQ-1:0][QSZ_W-1:0] sq_size;  // entries minus one
  logic [   NQ-1:0][QID_W-1:0] sq_cqid;
  logic [   NQ-1:0][      1:0] sq_prio;
  logic [   NQ-1:0]            cq_valid;
  logic [   NQ-1:0][QSZ_W-1:0] cq_head;
  logic [   NQ-1:0][QSZ_W-1:0] cq_size;  // entries minus one
  logic [   NQ-1:0]            cq_ien;
  logic [   NQ-1:0][VEC_W-1:0] cq_vector;

  // SQ HEADS (fetch)
  logic [   NQ-1:0][QSZ_W-1:0] sq_fhead;  // next slot to fetch
  logic [   NQ-1:0][QSZ_W-1:0] sq_head;  // next slot to deliver, reported in CQEs
  logic                        grant_valid;  // a fetch of grant_count SQEs was granted
  logic [QID_W-1:0]            grant_sqid;
  logic [QID_W-1:0]            grant_cqid;  // the CQ of grant_sqid
  logic [QSZ_W-1:0]            grant_count;

  // CQ TAILS AND CREDITS (cpl)
  logic [   NQ-1:0][QSZ_W-1:0] cq_tail;
  logic [   NQ-1:0]            cq_phase;
  logic [   NQ-1:0][QSZ_W-1:0] cq_credit;  // free slots not yet promised to a fetched command
  logic [   NQ-1:0]            sq_busy;  // fetched commands of the SQ without a CQE issued

  modport doorbell(
      output sq_valid, sq_tail, sq_size, sq_cqid, sq_prio,
      output cq_valid, cq_head, cq_size, cq_ien, cq_vector,
      input sq_fhead, sq_head, grant_valid, grant_sqid, grant_cqid, grant_count,
      input cq_tail, cq_phase, cq_credit, sq_busy
  );
  modport fetch(
      input sq_valid, sq_tail, sq_size, sq_cqid, sq_prio,
      input cq_valid, cq_head, cq_size, cq_ien, cq_vector,
      output sq_fhead, sq_head, grant_valid, grant_sqid, grant_cqid, grant_count,
      input cq_tail, cq_phase, cq_credit, sq_busy
  );
  modport cpl(
      input sq_valid, sq_tail, sq_size, sq_cqid, sq_prio,
      input cq_valid, cq_head, cq_size, cq_ien, cq_vector,
      input sq_fhead, sq_head, grant_valid, grant_sqid, grant_cqid, grant_count,
      output cq_tail, cq_phase, cq_credit, sq_busy
  );
  modport reader(
      input sq_valid, sq_tail, sq_size, sq_cqid, sq_prio,
      input cq_valid, cq_head, cq_size, cq_ien, cq_vector,
      input sq_fhead, sq_head, grant_valid, grant_sqid, grant_cqid, grant_count,
      input cq_tail, cq_phase, cq_credit, sq_busy
  );
endinterface
