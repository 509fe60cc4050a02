// Commands handed to firmware, each holding its context.
interface unv_mbox_if;
  import unv_pkg::*;

  logic                 valid;
  logic                 ready;
  logic     [CTX_W-1:0] ctx;
  logic     [QID_W-1:0] sqid;
  unv_sqe_t             sqe;

  modport cmd(output valid, ctx, sqid, sqe, input ready);
  modport fw(input valid, ctx, sqid, sqe, output ready);
endinterface
