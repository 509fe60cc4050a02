// Firmware data transfers between the firmware chunk and a context's host buffer.
interface unv_fwxfer_if;
  import unv_pkg::*;

  logic                     valid;
  logic                     ready;
  logic        [ CTX_W-1:0] ctx;
  unv_dir_e                 dir;
  logic        [      31:0] offset;  // byte offset in the command's data, 4 KiB aligned
  logic        [XLEN_W-1:0] len;  // bytes, 4 to 4096
  logic        [      31:0] total;  // bytes of the command's whole data
  logic                     done_valid;  // pulse, host writes issued or data landed
  logic        [ CTX_W-1:0] done_ctx;
  unv_status_t              done_status;

  modport fw(
      output valid, ctx, dir, offset, len, total,
      input ready, done_valid, done_ctx, done_status
  );
  modport cmd(
      input valid, ctx, dir, offset, len, total,
      output ready, done_valid, done_ctx, done_status
  );
endinterface
