// Completions released by the per-context gate, and CQE writes issued.
interface unv_cplreq_if;
  import unv_pkg::*;

  logic                    valid;
  logic                    ready;
  unv_cplreq_t             req;
  logic                    done_valid;  // pulse, the CQE write was issued
  logic        [CTX_W-1:0] done_ctx;
  logic                    pre_valid;  // pulse, a completion for this SQ will follow, a hint only
  logic        [QID_W-1:0] pre_sqid;
  logic                    busy;  // a taken completion's CQE beat has not left, parked ones aside

  modport cmd(output valid, req, pre_valid, pre_sqid, input ready, done_valid, done_ctx, busy);
  modport cpl(input valid, req, pre_valid, pre_sqid, output ready, done_valid, done_ctx, busy);
endinterface
