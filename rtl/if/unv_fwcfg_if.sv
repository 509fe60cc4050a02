// Settings firmware owns: features, quotas and namespace formats.
interface unv_fwcfg_if #(
    parameter int unsigned NQ = unv_pkg::NQ_MAX
);
  import unv_pkg::*;

  logic       [       2:0] arb_burst;  // log2 of the arbitration burst
  logic       [       7:0] arb_lpw;
  logic       [       7:0] arb_mpw;
  logic       [       7:0] arb_hpw;
  logic       [       3:0] mdts;  // log2 of the transfer limit in 4 KiB pages, 0 for none
  logic       [       7:0] coal_thr;  // aggregation threshold, 0's based
  logic       [       7:0] coal_time;  // aggregation time in 100 us units
  logic       [    NQ-1:0] coal_dis;  // coalescing disabled by vector
  logic       [ CHUNK_W:0] wr_quota;
  logic       [ CHUNK_W:0] rd_quota;
  unv_nsfmt_t [NS_MAX-1:0] ns;  // namespace 1 is entry 0

  modport fw(
      output arb_burst, arb_lpw, arb_mpw, arb_hpw, mdts, coal_thr, coal_time, coal_dis,
             wr_quota, rd_quota, ns
  );
  modport unit(
      input arb_burst, arb_lpw, arb_mpw, arb_hpw, mdts, coal_thr, coal_time, coal_dis,
               wr_quota, rd_quota, ns
  );
endinterface
