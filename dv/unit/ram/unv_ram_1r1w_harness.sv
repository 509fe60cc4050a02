// Random same-cycle reads and writes on one 1R1W RAM against a reference array.
module unv_ram_1r1w_harness #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter bit MACROS = 1'b0,
    parameter int OPERATIONS = 3000,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata;
  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;

  unv_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MACROS(MACROS)
  ) dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] reference      [DEPTH];
  bit               written        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid;
  int               checks;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom_range(1));
    end
    return word;
  endfunction

  task automatic check_read();
    if (expected_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end
  endtask

  // The read samples the reference before this cycle's write lands
  task automatic apply(input bit read, input int read_address, input bit write,
                       input int write_address);
    re = read;
    raddr = ADDR_WIDTH'(read_address);
    we = write;
    waddr = ADDR_WIDTH'(write_address);
    wdata = random_word();
    if (read) begin
      expected = reference[read_address];
      expected_valid = written[read_address];
      if (write && read_address == write_address && written[read_address]) begin
        collisions++;
      end
    end
    if (write) begin
      reference[write_address] = wdata;
      written[write_address]   = 1'b1;
    end
  endtask

  initial begin
    int read_address;
    int write_address;
    done = 1'b0;
    errors = 0;
    checks = 0;
    collisions = 0;
    expected_valid = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    // FILL
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      apply(1'b0, 0, 1'b1, address);
    end

    // RANDOM TRAFFIC
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      check_read();
      write_address = $urandom_range(DEPTH - 1);
      read_address  = ($urandom_range(3) == 0) ? write_address : $urandom_range(DEPTH - 1);
      apply($urandom_range(9) < 7, read_address, $urandom_range(9) < 6, write_address);
    end

    @(negedge clk);
    check_read();
    re = 1'b0;
    we = 1'b0;
    if (checks < OPERATIONS / 4 || collisions < OPERATIONS / 20) begin
      errors++;
      $error("%m: only %0d reads and %0d same-address collisions were checked", checks, collisions);
    end
    $display("%m: %0dx%0d macros=%0d, %0d reads checked, %0d read-during-write, %0d errors", DEPTH,
             WIDTH, MACROS, checks, collisions, errors);
    done = 1'b1;
  end

endmodule
