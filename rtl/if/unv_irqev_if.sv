// CQE events for interrupt generation.
interface unv_irqev_if;
  import unv_pkg::*;

  logic             valid;
  logic             ready;
  logic [QID_W-1:0] cqid;
  logic [VEC_W-1:0] vector;
  logic             ien;

  modport cpl(output valid, cqid, vector, ien, input ready);
  modport irq(input valid, cqid, vector, ien, output ready);
endinterface
