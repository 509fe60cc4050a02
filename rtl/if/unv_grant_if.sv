// Arbitration grants to the fetch unit, and the fetch unit's feedback.
interface unv_grant_if;
  import unv_pkg::*;

  logic             valid;
  logic             ready;
  logic [QID_W-1:0] qid;
  logic             reserve;  // admin or urgent grant, may use the reserve
  logic             done_valid;  // the SQ's new fetch head is visible
  logic [QID_W-1:0] done_qid;
  logic             res_normal;  // room for a maximal burst outside the reserve
  logic             res_reserve;  // room for a maximal burst from the reserve

  modport arb(output valid, qid, reserve, input ready, done_valid, done_qid, res_normal,
              res_reserve);
  modport fetch(input valid, qid, reserve, output ready, done_valid, done_qid, res_normal,
                res_reserve);
endinterface
