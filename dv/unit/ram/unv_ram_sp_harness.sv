// Random reads and writes on one one-port RAM against a reference array.
module unv_ram_sp_harness #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit MACROS = 1'b0,
    parameter int OPERATIONS = 3000,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic                  ce;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  unv_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MACROS(MACROS)
  ) dut (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] reference      [DEPTH];
  bit               written        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid;
  int               checks;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom_range(1));
    end
    return word;
  endfunction

  // Compare the word read in the previous cycle, or still held since then
  task automatic check_read();
    if (expected_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end
  endtask

  task automatic apply(input bit enable, input bit write, input int address);
    ce = enable;
    we = write;
    addr = ADDR_WIDTH'(address);
    wdata = random_word();
    if (enable && write) begin
      reference[address] = wdata;
      written[address]   = 1'b1;
    end else if (enable) begin
      expected = reference[address];
      expected_valid = written[address];
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    expected_valid = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // FILL
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      apply(1'b1, 1'b1, address);
    end

    // RANDOM TRAFFIC
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      check_read();
      apply($urandom_range(9) < 7, 1'($urandom_range(1)), $urandom_range(DEPTH - 1));
    end

    @(negedge clk);
    check_read();
    ce = 1'b0;
    if (checks < OPERATIONS / 4) begin
      errors++;
      $error("%m: only %0d reads were checked", checks);
    end
    $display("%m: %0dx%0d macros=%0d, %0d reads checked, %0d errors", DEPTH, WIDTH, MACROS, checks,
             errors);
    done = 1'b1;
  end

endmodule
