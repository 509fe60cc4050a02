// A unit's own copy of the controller clear, taken from the sequencer's announcement.
module unv_clear_stage (
    input  logic clk,
    input  logic rst_n,
    input  logic clear_next,
    input  logic clear_start_next,
    input  logic clear_func_next,
    output logic clear,
    output logic clear_start,
    output logic clear_func
);

  // The clear walk follows rst_n, so the copies reset active
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear       <= 1'b1;
      clear_start <= 1'b1;
      clear_func  <= 1'b1;
    end else begin
      clear       <= clear_next;
      clear_start <= clear_start_next;
      clear_func  <= clear_func_next;
    end
  end

endmodule
