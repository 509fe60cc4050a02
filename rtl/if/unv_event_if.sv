// Events raised to firmware.
interface unv_event_if;
  import unv_pkg::*;

  logic                 valid;
  logic                 ready;
  unv_evt_e             kind;
  logic     [QID_W-1:0] qid;
  logic     [     31:0] data;
  logic     [     31:0] data_hi;  // upper word of a host write error's address

  modport src(output valid, kind, qid, data, data_hi, input ready);
  modport fw(input valid, kind, qid, data, data_hi, output ready);
endinterface
