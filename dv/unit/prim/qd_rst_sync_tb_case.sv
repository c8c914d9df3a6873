// qd_rst_sync test case

module qd_rst_sync_tb_case (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic rst_n_sync;

  qd_rst_sync u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    qd_tb_rng   rng;
    qd_tb_tally tally;

    rng   = new(64'd61);
    tally = new("qd_rst_sync");
    done  = 1'b0;
    rst_n = 1'b1;
    #2;

    for (int unsigned round = 0; round < 50; round++) begin
      // Assert between edges: the output falls at once
      repeat (1 + rng.below(7)) #1;
      rst_n = 1'b0;
      #1;
      tally.check(!rst_n_sync, "asserts without a clock edge");
      repeat (1 + rng.below(3)) @(posedge clk);
      #1;
      tally.check(!rst_n_sync, "held while in reset");

      // Release between edges: low after the first edge, high after the second
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      tally.check(!rst_n_sync, "still low after one edge");
      @(posedge clk);
      #1;
      tally.check(rst_n_sync, "released after two edges");
      repeat (rng.below(4)) @(posedge clk);
      #1;
      tally.check(rst_n_sync, "stays released");
    end

    $display("qd_rst_sync: %0d passed, %0d failed", tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
