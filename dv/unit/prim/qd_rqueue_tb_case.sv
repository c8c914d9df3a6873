// qd_rqueue test case

module qd_rqueue_tb_case #(
    parameter int unsigned WIDTH        = 16,
    parameter int unsigned DEPTH        = 64,
    parameter int          EXPECT_ROWS  = -1,
    parameter int unsigned SEED         = 1,
    parameter int unsigned CYCLES       = 30000
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned PHASE = 500;
  localparam int unsigned AGE_LIMIT = 3;

  logic                          clk;
  // The bound checkers sample the reset on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic                          rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                          flush;
  logic [        1:0]            in_valid;
  logic [        1:0][WIDTH-1:0] in_data;
  logic [        1:0]            out_valid;
  logic [        1:0][WIDTH-1:0] out_data;
  logic [        1:0]            out_pop;
  logic [COUNT_W-1:0]            free;
  logic                          overflow;

  qd_rqueue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_pop  (out_pop),
      .free     (free),
      .overflow (overflow)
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

  // Make sure the banks really are macros where they should be
  logic shape_ok;
  if (EXPECT_ROWS >= 0) begin : g_shape
    assign shape_ok = (int'(u_dut.g_bank[0].u_ram.ROWS) == EXPECT_ROWS);
  end else begin : g_flops
    assign shape_ok = 1'b1;
  end

  initial begin
    qd_tb_rng                rng;
    qd_tb_tally              tally;
    logic        [WIDTH-1:0] model             [$];
    int unsigned             pushed_at         [$];
    logic                    overflow_mode;
    logic                    overflow_expected;
    logic                    ignore_credit;
    logic                    fill_empty;
    logic        [      1:0] fill_lanes;
    int unsigned             in_percent;
    int unsigned             out_percent;
    int unsigned             pushes;
    int unsigned             pops;
    int unsigned             drops;
    int unsigned             room;

    overflow_mode = $test$plusargs("qd_rqueue_overflow_ok");
    rng = new(64'(SEED) + (overflow_mode ? 64'd1000 : 64'd0));
    tally = new($sformatf("qd_rqueue W%0d D%0d", WIDTH, DEPTH));
    done = 1'b0;
    pushes = 0;
    pops = 0;
    drops = 0;
    in_percent = 50;
    out_percent = 50;
    ignore_credit = 1'b0;
    fill_empty = 1'b0;
    fill_lanes = '0;
    overflow_expected = 1'b0;

    // Start in reset from a random state
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in_data = '0;
    out_pop = '0;
    repeat (3) @(posedge clk);
    tally.check(shape_ok, "RAM banks use the expected macro");

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset once in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        tally.check(out_valid == '0 && !overflow && free == COUNT_W'(DEPTH),
                    "empty at once in reset");
        model.delete();
        pushed_at.delete();
        overflow_expected = 1'b0;
        fill_empty = 1'b0;
        @(negedge clk);
      end
      rst_n = 1'b1;

      // Compare with the model
      tally.check(free == COUNT_W'(DEPTH - unsigned'(model.size())), "free");
      tally.check(overflow == overflow_expected, "overflow pulse");
      tally.check(!out_valid[1] || out_valid[0], "lane 1 valid only with lane 0");
      tally.check(!out_valid[0] || model.size() > 0, "no valid head when empty");
      tally.check(!out_valid[1] || model.size() > 1, "no valid next entry with one held");
      if (out_valid[0] && model.size() > 0) begin
        tally.check(out_data[0] == model[0], "head entry");
      end
      if (out_valid[1] && model.size() > 1) begin
        tally.check(out_data[1] == model[1], "next entry");
      end

      // A push into an empty queue shows on the next cycle
      if (fill_empty) begin
        tally.check(out_valid[0] == fill_lanes[0] && (out_valid[1] || !fill_lanes[1]),
                    "push into an empty queue visible next cycle");
      end

      // An entry reaches the first two positions' lanes at most AGE_LIMIT cycles after its
      // push, which also makes a deep queue offer two entries every cycle
      for (int lane = 0; lane < 2; lane++) begin
        if (model.size() > lane && cycle - pushed_at[lane] >= AGE_LIMIT) begin
          tally.check(out_valid[lane], $sformatf("lane %0d offered in time", lane));
        end
      end

      // Choose rates for this phase
      if (cycle % PHASE == 0) begin
        ignore_credit = 1'b0;
        case (rng.below(
            6
        ))
          0: begin
            in_percent  = 95;
            out_percent = 5;
          end
          1: begin
            in_percent  = 0;
            out_percent = 100;
          end
          2: begin
            in_percent  = 100;
            out_percent = 100;
          end
          3: begin
            in_percent = 100;
            out_percent = 0;
            ignore_credit = overflow_mode;
          end
          default: begin
            in_percent  = 10 + rng.below(90);
            out_percent = 10 + rng.below(90);
          end
        endcase
      end

      // Drive: the sender holds credits unless this phase overflows on purpose
      room = DEPTH - unsigned'(model.size());
      flush = rng.chance(1) && rng.chance(20);
      in_valid[0] = rng.chance(in_percent) && (ignore_credit || room >= 1);
      in_valid[1] = in_valid[0] && rng.chance(in_percent) && (ignore_credit || room >= 2);
      in_data[0] = random_data(rng);
      in_data[1] = random_data(rng);
      out_pop[0] = out_valid[0] && rng.chance(out_percent);
      out_pop[1] = out_pop[0] && out_valid[1] && rng.chance(out_percent);

      // Step the model through the coming edge
      fill_empty = 1'b0;
      overflow_expected = 1'b0;
      if (flush) begin
        model.delete();
        pushed_at.delete();
      end else begin
        fill_empty = (model.size() == 0) && in_valid[0];
        fill_lanes = in_valid;
        for (int lane = 0; lane < 2; lane++) begin
          if (in_valid[lane]) begin
            if (room > unsigned'(lane)) begin
              model.push_back(in_data[lane]);
              pushed_at.push_back(cycle);
              pushes++;
            end else begin
              overflow_expected = 1'b1;
              drops++;
            end
          end
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (out_pop[lane]) begin
            void'(model.pop_front());
            void'(pushed_at.pop_front());
            pops++;
          end
        end
      end

      if (cycle % 10000 == 9999) begin
        $display("qd_rqueue W%0d D%0d: cycle %0d, %0d pushes, %0d pops", WIDTH, DEPTH, cycle + 1,
                 pushes, pops);
      end
    end

    if (overflow_mode) tally.check(drops > 0, "overflow run dropped pushes");
    $display("qd_rqueue W%0d D%0d: %0d pushes, %0d pops, %0d dropped, %0d passed, %0d failed",
             WIDTH, DEPTH, pushes, pops, drops, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
