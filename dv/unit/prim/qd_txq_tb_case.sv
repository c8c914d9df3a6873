// qd_txq test case

module qd_txq_tb_case #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned DEPTH    = 4,
    parameter int unsigned IN_LANES = 2,
    parameter int unsigned SEED     = 1,
    parameter int unsigned CYCLES   = 20000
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
  logic                          out_drop;
  logic [COUNT_W-1:0]            count;

  qd_txq #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .IN_LANES(IN_LANES)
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
      .out_drop (out_drop),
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
    logic        [      1:0] take;
    logic                    flush_late;
    logic                    ready_expected;
    int unsigned             shown;
    int unsigned             held;
    int unsigned             in_percent;
    int unsigned             out_percent;
    int unsigned             quiet;
    int unsigned             pushes;
    int unsigned             moved;
    int unsigned             busy;

    rng = new(64'(SEED));
    tally = new($sformatf("qd_txq W%0d D%0d L%0d", WIDTH, DEPTH, IN_LANES));
    done = 1'b0;
    pushes = 0;
    quiet = 0;
    moved = 0;
    busy = 0;
    in_percent = 50;
    out_percent = 50;
    take = '0;
    flush_late = 1'b0;

    // Start in reset from a random state
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in_data = '0;
    out_pop = '0;
    out_drop = 1'b0;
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
        take = '0;
        flush_late = 1'b0;
        quiet = 0;
        @(negedge clk);
      end
      rst_n = 1'b1;

      // Pop what was taken in the last cycle; a pop after a flush takes nothing
      out_pop = take;
      out_drop = 1'b0;
      #1;
      shown = flush_late ? 32'd0 : 32'(take[0]) + 32'(take[1]);
      held  = unsigned'(model.size());

      // Compare the heads behind the pop with the model
      tally.check(out_valid == {held > shown + 1, held > shown}, "out_valid lanes behind the pop");
      if (out_valid[0] && held > shown) begin
        tally.check(out_data[0] == model[shown], "head entry behind the pop");
      end
      if (out_valid[1] && held > shown + 1) begin
        tally.check(out_data[1] == model[shown+1], "next entry behind the pop");
      end
      tally.check(count == COUNT_W'(held), "count before the pop");
      tally.check(in_ready == ready_expected, "in_ready from the count a cycle late");

      // At full rate a deep enough queue moves its input rate with the pops a cycle late
      if (in_percent == 100 && out_percent == 100 && cycle % PHASE > 8 && quiet > 8) begin
        busy++;
        if (in_ready) moved++;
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

      // Drop the head now and then, or take valid lanes, lane 1 only with lane 0
      take = '0;
      if (out_valid[0] && !out_pop[1] && out_percent < 100 && rng.chance(5)) begin
        out_drop = 1'b1;
      end else begin
        take[0] = out_valid[0] && rng.chance(out_percent);
        take[1] = take[0] && out_valid[1] && rng.chance(out_percent);
      end
      flush = rng.chance(1);
      in_valid[0] = rng.chance(in_percent);
      in_valid[1] = (IN_LANES == 2) && in_valid[0] && rng.chance(in_percent);
      in_data[0] = random_data(rng);
      in_data[1] = random_data(rng);

      // Step the model through the coming edge
      quiet++;
      if (flush) begin
        model.delete();
        ready_expected = 1'b1;
        quiet = 0;
      end else begin
        for (int unsigned n = 0; n < shown + 32'(out_drop); n++) begin
          if (model.size() != 0) void'(model.pop_front());
        end
        if (ready_expected) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (in_valid[lane]) begin
              model.push_back(in_data[lane]);
              pushes++;
            end
          end
        end
        ready_expected = (unsigned'(model.size()) + IN_LANES <= DEPTH);
      end
      flush_late = flush;
    end

    // Pop the last take, then leave the queue idle
    @(negedge clk);
    out_pop = take;
    out_drop = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    @(negedge clk);
    out_pop = '0;

    // Queues of six or more keep taking input at full rate with the pops a cycle late
    if (DEPTH >= 6 || IN_LANES == 1) begin
      tally.check(busy > 0 && moved == busy, $sformatf("input ready %0d of %0d full-rate cycles", moved, busy));
    end

    $display("qd_txq W%0d D%0d L%0d: %0d pushes, %0d passed, %0d failed", WIDTH, DEPTH, IN_LANES, pushes, tally.passed,
             tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
