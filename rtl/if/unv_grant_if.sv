// Arbitration grants to the fetch unit, and the fetch unit's feedback.
interface unv_grant_if;
  import unv_pkg::*;

  logic             valid;
  logic             ready;
  logic [QID_W-1:0] qid;
  logic             reserve;  // admin or urgent grant, may use the reserve
  logic [      6:0] count;  // SQEs of tags, landing and contexts taken for the grant
  logic             done_valid;  // the SQ's new fetch head is visible
  logic [QID_W-1:0] done_qid;

  // Fetch side, all registered
  logic [      6:0] burst;  // largest burst of a grant, 1 to 64 SQEs
  logic [      1:0] free_tags;  // tags returned this cycle
  logic [      7:0] free_land;  // SQEs of landing space returned this cycle
  logic [      7:0] free_ctx;  // contexts returned this cycle

  modport arb(
      output valid, qid, reserve, count,
      input ready, done_valid, done_qid, burst, free_tags, free_land, free_ctx
  );
  modport fetch(
      input valid, qid, reserve, count,
      output ready, done_valid, done_qid, burst, free_tags, free_land, free_ctx
  );
endinterface
