// Helpers shared by the funnel's unit and system testbenches.
package tb_funnel_unit_pkg;

  // BENCH SIZES
  // The input port and merge testbenches run one bench at each of these input counts.
  localparam int Benches = 3;
  localparam int unsigned BenchInputs[Benches] = '{16, 3, 2};

  // VERDICT
  task automatic finish_test(int errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // ERRORS OF ONE BENCH
  // Every error is counted and the first ones are printed with the bench's name.
  class bench_log #(
      parameter int unsigned Width = 128
  );
    string name;
    int errors;
    int reports;
    int limit = 20;

    function new(string bench);
      name = bench;
    endfunction

    function void fail(string what);
      errors++;
      if (reports < limit) begin
        $error("%s: %s", name, what);
        reports++;
      end
    endfunction

    function void check(string what, logic [Width-1:0] got, logic [Width-1:0] expected);
      if (got !== expected) fail($sformatf("%s: got %0h, expected %0h", what, got, expected));
    endfunction
  endclass

endpackage
