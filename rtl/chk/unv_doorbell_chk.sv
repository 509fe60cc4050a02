// Assertions on doorbell capture, the queue context and the base address reads.
module unv_doorbell_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        db_valid,
    input logic                        db_ready,
    input logic [QID_W-1:0]            db_qid,
    input logic                        db_is_cq,
    input logic [QSZ_W-1:0]            db_value,
    input logic                        qcfg_valid,
    input logic                        qcfg_ready,
    input logic                        sq_req_valid,
    input logic                        sq_req_ready,
    input logic                        sq_rsp_valid,
    input logic                        cq_req_valid,
    input logic                        cq_req_ready,
    input logic                        cq_rsp_valid,
    input logic                        evt_valid,
    input logic                        evt_ready,
    input logic [     31:0]            evt_data,
    input logic [QID_W-1:0]            evt_qid,
    input logic [   NQ-1:0]            sq_valid,
    input logic [   NQ-1:0][QSZ_W-1:0] sq_tail,
    input logic [   NQ-1:0][QSZ_W-1:0] sq_size,
    input logic [   NQ-1:0]            cq_valid,
    input logic [   NQ-1:0][QSZ_W-1:0] cq_head,
    input logic [   NQ-1:0][QSZ_W-1:0] cq_size
);

  localparam int unsigned QindexWidth = (NQ > 1) ? $clog2(NQ) : 1;

  logic [QindexWidth-1:0] db_index;
  assign db_index = QindexWidth'(db_qid);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  a_db_hold :
  assert property (db_valid && !db_ready |=> db_valid && $stable({db_qid, db_is_cq, db_value}))
  else $error("doorbell transfer changed before it was taken");

  a_evt_hold :
  assert property (disable iff (!rst_n || clear) evt_valid && !evt_ready |=> evt_valid && $stable(
      {evt_qid, evt_data}
  ))
  else $error("doorbell event changed before it was taken");

  a_nothing_in_clear :
  assert property (clear |-> !db_ready && !qcfg_ready && !sq_req_ready && !cq_req_ready &&
                   !evt_valid)
  else $error("doorbell unit accepted or issued during clear");

  a_qcfg_spacing :
  assert property (qcfg_valid && qcfg_ready |=> !qcfg_ready)
  else $error("queue command accepted while the last one is applied");

  // A request in a cycle with rst_n low is no transfer. The sampled rst_n is used because
  // disable iff sees a reset released in the time step of the edge as already high.
  a_sq_base_latency :
  assert property (rst_n && sq_req_valid && sq_req_ready |-> ##2 sq_rsp_valid)
  else $error("SQ base answer not two cycles after the request");

  a_cq_base_latency :
  assert property (rst_n && cq_req_valid && cq_req_ready |-> ##2 cq_rsp_valid)
  else $error("CQ base answer not two cycles after the request");

  // A valid doorbell is visible in the pointer four cycles after its transfer
  // verilog_format: off
  property p_tail_capture;
    logic [QindexWidth-1:0] qid;
    logic [QSZ_W-1:0] value;
    (rst_n && db_valid && db_ready && !db_is_cq && int'(db_qid) < NQ && sq_valid[db_index] &&
     db_value <= sq_size[db_index], qid = db_index, value = db_value)
        |-> ##4 (clear || !sq_valid[qid] || sq_tail[qid] == value);
  endproperty
  // verilog_format: on

  a_tail_capture :
  assert property (p_tail_capture)
  else $error("SQ tail not updated four cycles after its doorbell");

  // POINTER RANGE
  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_tail_range :
    assert property (sq_valid[q] |-> sq_tail[q] <= sq_size[q])
    else $error("SQ %0d tail beyond its size", q);

    a_head_range :
    assert property (cq_valid[q] |-> cq_head[q] <= cq_size[q])
    else $error("CQ %0d head beyond its size", q);
  end

endmodule
