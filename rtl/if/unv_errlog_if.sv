// Errors the hardware completed itself, recorded for the Error Information log.
interface unv_errlog_if;
  import unv_pkg::*;

  logic                     valid;  // pulse, no backpressure; firmware counts what it drops
  logic        [ QID_W-1:0] sqid;
  logic        [      15:0] cid;
  unv_status_t              status;
  logic        [      15:0] location;  // parameter error location
  logic        [NSID_W-1:0] nsid;
  logic        [ LBA_W-1:0] slba;

  modport cmd(output valid, sqid, cid, status, location, nsid, slba);
  modport fw(input valid, sqid, cid, status, location, nsid, slba);
endinterface
