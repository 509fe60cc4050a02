// Arbitration grants to the fetch unit, and the fetch unit's feedback.
interface unv_grant_if;
  import unv_pkg::*;

  logic             valid;
  logic             ready;
  logic [QID_W-1:0] qid;
  logic             reserve;  // admin or urgent grant, may use the reserve
  logic             done_valid;  // the SQ's new fetch head is visible
  logic [QID_W-1:0] done_qid;
  // Room for at least one SQE once every grant taken so far has had a full burst
  logic             res_normal;  // outside the admin and urgent reserve
  logic             res_reserve;  // for an urgent grant
  logic             res_admin;  // for an admin grant

  modport arb(output valid, qid, reserve, input ready, done_valid, done_qid, res_normal,
              res_reserve, res_admin);
  modport fetch(input valid, qid, reserve, output ready, done_valid, done_qid, res_normal,
                res_reserve, res_admin);
endinterface
