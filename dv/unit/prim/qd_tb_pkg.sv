// Testbench helpers

package qd_tb_pkg;

  /* verilator lint_off DECLFILENAME */

  // Seeded generator, so that every simulator draws the same sequence
  class qd_tb_rng;
    local logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h1;
    endfunction

    function logic [31:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function logic chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Pass and fail counts of one test case
  class qd_tb_tally;
    string name;
    int unsigned passed;
    int unsigned failed;

    function new(string case_name);
      name   = case_name;
      passed = 0;
      failed = 0;
    endfunction

    function void check(logic ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10) $display("FAIL %s at %0t: %s", name, $time, what);
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
