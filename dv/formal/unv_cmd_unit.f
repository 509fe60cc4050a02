// Command unit
-f dv/formal/unv_queue_formal.f
rtl/cmd/unv_cmd_pkg.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/cmd/unv_cmd_free.sv
rtl/cmd/unv_cmd_fields.sv
rtl/cmd/unv_cmd_pair.sv
rtl/cmd/unv_cmd_abort.sv
rtl/cmd/unv_cmd_lock.sv
rtl/cmd/unv_cmd_wait.sv
rtl/cmd/unv_cmd_errlog.sv
rtl/cmd/unv_cmd_issue.sv
rtl/cmd/unv_cmd_range.sv
rtl/cmd/unv_cmd_decode.sv
rtl/cmd/unv_cmd_gate.sv
rtl/cmd/unv_cmd_xreq.sv
rtl/cmd/unv_cmd_runit.sv
rtl/cmd/unv_cmd_wunit.sv
rtl/cmd/unv_cmd_order.sv
rtl/cmd/unv_cmd_data.sv
rtl/cmd/unv_cmd_pause.sv
rtl/cmd/unv_cmd.sv
