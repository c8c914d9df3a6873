// qd_fifo test case

module qd_fifo_tb_case #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned PHASE = 400;

  logic               clk;
  // The bound checkers sample the reset on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic               rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic               flush;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  qd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    qd_tb_rng                rng;
    qd_tb_tally              tally;
    logic        [WIDTH-1:0] model          [$];
    logic                    ready_expected;
    int unsigned             in_percent;
    int unsigned             out_percent;
    int unsigned             quiet;
    int unsigned             pushes;

    rng = new(64'(SEED));
    tally = new($sformatf("qd_fifo W%0d D%0d", WIDTH, DEPTH));
    done = 1'b0;
    pushes = 0;
    quiet = 0;
    in_percent = 50;
    out_percent = 50;

    // Start in reset from a random state
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    ready_expected = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset once in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        tally.check(!in_ready && !out_valid && count == '0, "closed at once in reset");
        model.delete();
        ready_expected = 1'b0;
        quiet = 0;
        @(negedge clk);
      end
      rst_n = 1'b1;

      // Compare with the model
      tally.check(out_valid == (model.size() != 0), "out_valid");
      if (out_valid && model.size() != 0) begin
        tally.check(out_data == model[0], "out_data is the oldest entry");
      end
      tally.check(count == COUNT_W'(unsigned'(model.size())), "count");
      tally.check(in_ready == ready_expected, "in_ready one cycle after room");

      // Full rate must move one entry a cycle each way
      if (in_percent == 100 && out_percent == 100 && cycle % PHASE > 4 && quiet > 2) begin
        tally.check(in_ready && out_valid, "one transfer a cycle at full rate");
      end

      // Choose rates for this phase
      if (cycle % PHASE == 0) begin
        case (rng.below(
            5
        ))
          0: begin
            in_percent  = 90;
            out_percent = 10;
          end
          1: begin
            in_percent  = 10;
            out_percent = 90;
          end
          2: begin
            in_percent  = 100;
            out_percent = 100;
          end
          default: begin
            in_percent  = 20 + rng.below(80);
            out_percent = 20 + rng.below(80);
          end
        endcase
      end

      // Drive
      flush = rng.chance(1);
      in_valid = rng.chance(in_percent);
      in_data = WIDTH'({rng.next(), rng.next()});
      out_ready = rng.chance(out_percent);

      // Step the model through the coming edge
      quiet++;
      if (flush) begin
        model.delete();
        ready_expected = 1'b1;
        quiet = 0;
      end else begin
        if (out_ready && model.size() != 0) begin
          void'(model.pop_front());
        end
        if (in_valid && ready_expected) begin
          model.push_back(in_data);
          pushes++;
        end
        ready_expected = (unsigned'(model.size()) < DEPTH);
      end
    end

    $display("qd_fifo W%0d D%0d: %0d pushes, %0d passed, %0d failed", WIDTH, DEPTH, pushes,
             tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
