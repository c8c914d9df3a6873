// qd_fifo_2w test case

module qd_fifo_2w_tb_case #(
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

  logic                          clk;
  // The bound checkers sample the reset on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic                          rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                          flush;
  logic [        1:0]            in_valid;
  logic                          in_ready;
  logic [        1:0][WIDTH-1:0] in_data;
  logic [        1:0]            out_valid;
  logic [        1:0][WIDTH-1:0] out_data;
  logic [        1:0]            out_pop;
  logic [COUNT_W-1:0]            count;

  qd_fifo_2w #(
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
      .out_data (out_data),
      .out_pop  (out_pop),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic logic [WIDTH-1:0] random_data(qd_tb_rng rng);
    logic [WIDTH-1:0] data;
    logic [31:0] word;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) word = rng.next();
      data[i] = word[i%32];
    end
    return data;
  endfunction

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
    tally = new($sformatf("qd_fifo_2w W%0d D%0d", WIDTH, DEPTH));
    done = 1'b0;
    pushes = 0;
    quiet = 0;
    in_percent = 50;
    out_percent = 50;

    // Start in reset from a random state
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in_data = '0;
    out_pop = '0;
    ready_expected = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset once in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        tally.check(!in_ready && out_valid == '0 && count == '0, "closed at once in reset");
        model.delete();
        ready_expected = 1'b0;
        quiet = 0;
        @(negedge clk);
      end
      rst_n = 1'b1;

      // Compare with the model
      tally.check(out_valid == {model.size() > 1, model.size() > 0}, "out_valid lanes");
      if (out_valid[0] && model.size() > 0) begin
        tally.check(out_data[0] == model[0], "head entry");
      end
      if (out_valid[1] && model.size() > 1) begin
        tally.check(out_data[1] == model[1], "next entry");
      end
      tally.check(count == COUNT_W'(unsigned'(model.size())), "count");
      tally.check(in_ready == ready_expected, "in_ready one cycle after two free");

      // Full rate must move two entries a cycle each way
      if (in_percent == 100 && out_percent == 100 && cycle % PHASE > 4 && quiet > 3) begin
        tally.check(in_ready && out_valid == 2'b11, "two transfers a cycle at full rate");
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

      // Drive lanes by the rules: lane 1 only with lane 0, pop only valid lanes
      flush = rng.chance(1);
      in_valid[0] = rng.chance(in_percent);
      in_valid[1] = in_valid[0] && rng.chance(in_percent);
      in_data[0] = random_data(rng);
      in_data[1] = random_data(rng);
      out_pop[0] = out_valid[0] && rng.chance(out_percent);
      out_pop[1] = out_pop[0] && out_valid[1] && rng.chance(out_percent);

      // Step the model through the coming edge
      quiet++;
      if (flush) begin
        model.delete();
        ready_expected = 1'b1;
        quiet = 0;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          if (out_pop[lane] && model.size() != 0) void'(model.pop_front());
        end
        if (ready_expected) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (in_valid[lane]) begin
              model.push_back(in_data[lane]);
              pushes++;
            end
          end
        end
        ready_expected = (unsigned'(model.size()) + 2 <= DEPTH);
      end
    end

    $display("qd_fifo_2w W%0d D%0d: %0d pushes, %0d passed, %0d failed", WIDTH, DEPTH, pushes,
             tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
