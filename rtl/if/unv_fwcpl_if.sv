// Completions posted by firmware; the generation is checked before they leave unv_fw.
interface unv_fwcpl_if;
  import unv_pkg::*;

  logic                    valid;
  logic                    ready;
  logic        [CTX_W-1:0] ctx;
  unv_status_t             status;
  logic        [     31:0] dw0;
  logic        [     31:0] dw1;

  modport fw(output valid, ctx, status, dw0, dw1, input ready);
  modport cmd(input valid, ctx, status, dw0, dw1, output ready);
endinterface
