// Both RAM wrappers at several sizes, behavioral and macro-tiled.
module unv_ram_tb;

  // SIZES
  // One size per macro kind, plus flop-sized arrays and depths that are not a power of two
  localparam int SpSizes = 10;
  localparam int SpDepth[SpSizes] = '{64, 1024, 64, 1000, 512, 256, 300, 2048, 4096, 129};
  localparam int SpWidth[SpSizes] = '{32, 256, 256, 100, 300, 30, 40, 39, 16, 200};

  localparam int RfSizes = 5;
  localparam int RfDepth[RfSizes] = '{32, 128, 200, 64, 32};
  localparam int RfWidth[RfSizes] = '{64, 256, 70, 100, 140};

  localparam int Harnesses = 2 * (SpSizes + RfSizes);

  logic clk = 1'b0;
  logic [Harnesses-1:0] done;
  int errors[Harnesses];

  always #1 clk = ~clk;

  // HARNESSES
  for (genvar size = 0; size < SpSizes; size++) begin : g_sp
    for (genvar macros = 0; macros < 2; macros++) begin : g_build
      unv_ram_sp_harness #(
          .DEPTH (SpDepth[size]),
          .WIDTH (SpWidth[size]),
          .MACROS(macros[0])
      ) harness (
          .clk(clk),
          .done(done[2*size+macros]),
          .errors(errors[2*size+macros])
      );
    end
  end

  for (genvar size = 0; size < RfSizes; size++) begin : g_rf
    for (genvar macros = 0; macros < 2; macros++) begin : g_build
      unv_ram_1r1w_harness #(
          .DEPTH (RfDepth[size]),
          .WIDTH (RfWidth[size]),
          .MACROS(macros[0])
      ) harness (
          .clk(clk),
          .done(done[2*SpSizes+2*size+macros]),
          .errors(errors[2*SpSizes+2*size+macros])
      );
    end
  end

  // RESULT AND WATCHDOG
  initial begin
    int seed;
    int max_cycles;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    void'($urandom(seed));

    fork
      wait (&done);
      begin
        repeat (max_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "ram test failed");
    end
    $finish;
  end

endmodule
