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
  logic                          in_commit;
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
      .in_commit(in_commit),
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
    int unsigned             committed_at      [$];
    logic        [WIDTH-1:0] shown             [$];
    logic        [WIDTH-1:0] pending           [$];
    logic                    overflow_mode;
    logic                    overflow_expected;
    logic                    ignore_credit;
    logic                    pending_commit;
    logic                    pending_dropped;
    int unsigned             in_percent;
    int unsigned             out_percent;
    int unsigned             accept_percent;
    int unsigned             writes;
    int unsigned             commits;
    int unsigned             rejects;
    int unsigned             window_flushes;
    int unsigned             full_writes;
    int unsigned             pops;
    int unsigned             drops;
    int unsigned             room;
    int unsigned             lanes;

    overflow_mode = $test$plusargs("qd_rqueue_overflow_ok");
    rng = new(64'(SEED) + (overflow_mode ? 64'd1000 : 64'd0));
    tally = new($sformatf("qd_rqueue W%0d D%0d", WIDTH, DEPTH));
    done = 1'b0;
    writes = 0;
    commits = 0;
    rejects = 0;
    window_flushes = 0;
    full_writes = 0;
    pops = 0;
    drops = 0;
    in_percent = 50;
    out_percent = 50;
    accept_percent = 80;
    ignore_credit = 1'b0;
    pending_commit = 1'b0;
    pending_dropped = 1'b0;
    overflow_expected = 1'b0;

    // Start in reset from a random state
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in_data = '0;
    in_commit = 1'b0;
    out_pop = '0;
    repeat (3) @(posedge clk);
    tally.check(shape_ok, "RAM banks use the expected macro");

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset once in mid-traffic, with a pair waiting for its commit
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        tally.check(out_valid == '0 && !overflow && free == COUNT_W'(DEPTH),
                    "empty at once in reset");
        model.delete();
        committed_at.delete();
        pending.delete();
        pending_commit = 1'b0;
        pending_dropped = 1'b0;
        overflow_expected = 1'b0;
        @(negedge clk);
      end
      rst_n = 1'b1;

      // Decide last cycle's writes, and now and then flush in the cycle of that decision
      flush = rng.chance(1) && rng.chance(pending.size() != 0 ? 50 : 10);
      in_commit = pending_commit;
      if (pending.size() != 0 && flush) window_flushes++;
      #1;

      // What the queue may show is the committed entries and, on a commit, last cycle's writes behind them
      shown = model;
      if (in_commit) begin
        foreach (pending[i]) shown.push_back(pending[i]);
      end

      // Compare with the model
      tally.check(free == COUNT_W'(DEPTH - unsigned'(shown.size())), "free after the commit");
      tally.check(overflow == overflow_expected, "overflow pulse");
      tally.check(!out_valid[1] || out_valid[0], "lane 1 valid only with lane 0");
      tally.check(!out_valid[0] || shown.size() > 0, "nothing shown before its commit");
      tally.check(!out_valid[1] || shown.size() > 1, "no second entry shown before its commit");
      if (out_valid[0] && shown.size() > 0) begin
        tally.check(out_data[0] == shown[0], "head entry");
      end
      if (out_valid[1] && shown.size() > 1) begin
        tally.check(out_data[1] == shown[1], "next entry");
      end

      // A pair written into an empty queue shows in the cycle of its commit
      if (in_commit && model.size() == 0 && pending.size() != 0) begin
        tally.check(out_valid[0] && (out_valid[1] || pending.size() < 2),
                    "commit into an empty queue shows at once");
      end

      // An entry reaches the two lanes at most AGE_LIMIT cycles after its commit, which also makes a deep queue
      // offer two entries every cycle
      for (int lane = 0; lane < 2; lane++) begin
        if (model.size() > lane && cycle - committed_at[lane] >= AGE_LIMIT) begin
          tally.check(out_valid[lane], $sformatf("lane %0d offered in time", lane));
        end
      end

      // Choose rates for this phase
      if (cycle % PHASE == 0) begin
        ignore_credit  = 1'b0;
        accept_percent = 50 + rng.below(51);
        case (rng.below(
            7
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
          4: begin
            in_percent = 100;
            out_percent = 30;
            accept_percent = 20;
          end
          default: begin
            in_percent  = 10 + rng.below(90);
            out_percent = 10 + rng.below(90);
          end
        endcase
      end

      // Pop 0 to 2 of what shows
      out_pop[0] = out_valid[0] && rng.chance(out_percent);
      out_pop[1] = out_pop[0] && out_valid[1] && rng.chance(out_percent);

      // Write ahead of the decision. A pair that will be committed keeps to the rows that the free count shows,
      // unless this phase overflows on purpose, and a pair that will not may run past them. Most pairs that follow
      // a rejected one are empty, as at the unpacker, but some are not.
      room = DEPTH - unsigned'(shown.size());
      pending_commit = rng.chance(accept_percent);
      lanes = rng.chance(in_percent) ? 1 + rng.below(2) : 0;
      if (!in_commit && pending.size() != 0 && rng.chance(80)) lanes = 0;
      if (pending_commit && !ignore_credit && lanes > room) lanes = room;
      in_valid = (lanes == 0) ? 2'b00 : ((lanes == 1) ? 2'b01 : 2'b11);
      in_data[0] = random_data(rng);
      in_data[1] = random_data(rng);
      if (lanes > room) full_writes++;

      // Step the model through the coming edge
      overflow_expected = 1'b0;
      if (flush) begin
        model.delete();
        committed_at.delete();
        pending.delete();
        pending_dropped = 1'b0;
      end else begin
        if (in_commit && pending.size() != 0) commits++;
        if (!in_commit && pending.size() != 0) rejects++;
        if (in_commit) begin
          overflow_expected = pending_dropped;
          foreach (pending[i]) begin
            model.push_back(pending[i]);
            committed_at.push_back(cycle);
          end
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (out_pop[lane]) begin
            void'(model.pop_front());
            void'(committed_at.pop_front());
            pops++;
          end
        end
        pending.delete();
        pending_dropped = 1'b0;
        for (int lane = 0; lane < 2; lane++) begin
          if (in_valid[lane]) begin
            writes++;
            if (room > unsigned'(lane)) begin
              pending.push_back(in_data[lane]);
            end else begin
              pending_dropped = 1'b1;
              if (pending_commit) drops++;
            end
          end
        end
      end

      if (cycle % 10000 == 9999) begin
        $display("qd_rqueue W%0d D%0d: cycle %0d, %0d writes, %0d commits, %0d rejects, %0d pops", WIDTH,
                 DEPTH, cycle + 1, writes, commits, rejects, pops);
      end
    end

    // Every kind of cycle must have come up
    tally.check(commits > 100 && rejects > 100, "pairs committed and rejected");
    tally.check(window_flushes > 0, "flush between a write and its decision");
    tally.check(full_writes > 0, "writes past the free rows");
    if (overflow_mode) tally.check(drops > 0, "overflow run dropped committed writes");
    $display("qd_rqueue W%0d D%0d: %0d writes, %0d commits, %0d rejects, %0d flushes in the window, %0d pops, %0d dropped, %0d passed, %0d failed",
             WIDTH, DEPTH, writes, commits, rejects, window_flushes, pops, drops, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
