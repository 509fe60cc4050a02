// One word of a per-CQ array, read by CQ number.
module unv_cpl_select #(
    parameter  int unsigned NQ    = 129,
    parameter  int unsigned WIDTH = 1,
    localparam int unsigned CqW   = (NQ > 1) ? $clog2(NQ) : 1
) (
    input  logic [   NQ-1:0][WIDTH-1:0] words,
    input  logic [  CqW-1:0]            cq,
    output logic [WIDTH-1:0]            word
);

  // An AND-OR tree, which reads zero past the last CQ
  always_comb begin
    word = '0;
    for (int c = 0; c < NQ; c++) begin
      word = word | (words[c] & {WIDTH{int'(cq) == c}});
    end
  end

endmodule
