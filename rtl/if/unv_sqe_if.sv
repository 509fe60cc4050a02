// SQEs delivered in SQ order, and context credits returned.
interface unv_sqe_if;
  import unv_pkg::*;

  logic                 valid;
  logic                 ready;
  logic     [QID_W-1:0] sqid;
  unv_sqe_t             entry;
  logic                 ctx_free;  // pulse, one context returned to the free list
  logic                 pending;  // SQEs granted and not yet delivered

  modport fetch(output valid, sqid, entry, pending, input ready, ctx_free);
  modport cmd(input valid, sqid, entry, pending, output ready, ctx_free);
endinterface
