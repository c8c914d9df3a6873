// qd_txq test case

module qd_txq_tb_case #(
    parameter int unsigned WIDTH      = 24,
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned IN_LANES   = 2,
    parameter int unsigned PATCH_W    = 0,
    parameter bit          LATE_CHECK = 1'b1,
    parameter int unsigned SEED       = 1,
    parameter int unsigned CYCLES     = 20000
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned FIT_W = 2;
  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned PATCH_PORT_W = (PATCH_W > 0) ? PATCH_W : 1;
  localparam logic [WIDTH-1:0] PATCH_MASK = ~({WIDTH{1'b1}} << PATCH_W);
  localparam int unsigned SERIAL_W = (WIDTH - PATCH_W < 16) ? WIDTH - PATCH_W : 16;
  localparam int unsigned PHASE = 400;

  // One message as the source sees it
  typedef struct {
    int unsigned      serial;
    logic [WIDTH-1:0] data;
    logic [FIT_W-1:0] fit;
    logic             refused;
    logic             checked;
    logic             fresh;
    logic             patched;
    int unsigned      lane;
  } qd_txq_msg_t;

  logic                                 clk;
  // The bound checkers sample the reset on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic                                 rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                                 flush;
  logic [        1:0]                   in_valid;
  logic                                 in_ready;
  logic [        1:0][       WIDTH-1:0] in_data;
  logic [        1:0][       FIT_W-1:0] in_fit;
  logic [        1:0]                   in_refuse;
  logic [        1:0]                   in_check;
  logic [        1:0]                   late_refuse;
  logic [        1:0]                   late_pass;
  logic [        1:0]                   late_patch_valid;
  logic [        1:0][PATCH_PORT_W-1:0] late_patch;
  logic [        3:0]                   out_valid;
  logic [        3:0][       FIT_W-1:0] out_fit;
  logic [        1:0][       WIDTH-1:0] out_data;
  logic [        1:0]                   out_pop;
  logic [COUNT_W-1:0]                   count;

  qd_txq #(
      .WIDTH     (WIDTH),
      .FIT_W     (FIT_W),
      .DEPTH     (DEPTH),
      .IN_LANES  (IN_LANES),
      .PATCH_W   (PATCH_W),
      .LATE_CHECK(LATE_CHECK)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_data         (in_data),
      .in_fit          (in_fit),
      .in_refuse       (in_refuse),
      .in_check        (in_check),
      .late_refuse     (late_refuse),
      .late_pass       (late_pass),
      .late_patch_valid(late_patch_valid),
      .late_patch      (late_patch),
      .out_valid       (out_valid),
      .out_fit         (out_fit),
      .out_data        (out_data),
      .out_pop         (out_pop),
      .count           (count)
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
    qd_tb_rng          rng;
    qd_tb_tally        tally;
    string             name;
    qd_txq_msg_t       queue           [$];
    qd_txq_msg_t       expected        [$];
    qd_txq_msg_t       message;
    logic        [1:0] last_pushed;
    logic        [1:0] last_checked;
    logic        [1:0] take;
    logic              flush_late;
    logic              ready_expected;
    int unsigned       popped;
    int unsigned       leave;
    int unsigned       serial;
    int unsigned       in_percent;
    int unsigned       out_percent;
    int unsigned       refuse_percent;
    int unsigned       quiet;
    int unsigned       moved;
    int unsigned       busy;
    int unsigned       delivered;
    int unsigned       lost;
    int unsigned       refused;
    logic        [1:0] last_popped;
    int unsigned       push_pop        [3] [3];
    int unsigned       pop_pop         [3] [3];
    int unsigned       drop_behind     [3];
    int unsigned       at_full;
    int unsigned       at_empty;
    int unsigned       late_refusals;
    int unsigned       late_at_head;
    int unsigned       pass_refusals;
    int unsigned       pass_ignored;
    int unsigned       patched_taken;
    int unsigned       pop_after_flush;

    rng = new(64'(SEED));
    name = $sformatf("qd_txq W%0d D%0d L%0d P%0d C%0d", WIDTH, DEPTH, IN_LANES, PATCH_W, LATE_CHECK);
    tally = new(name);
    done = 1'b0;
    serial = 0;
    quiet = 0;
    moved = 0;
    busy = 0;
    delivered = 0;
    lost = 0;
    refused = 0;
    last_popped = '0;
    at_full = 0;
    at_empty = 0;
    late_refusals = 0;
    late_at_head = 0;
    pass_refusals = 0;
    pass_ignored = 0;
    patched_taken = 0;
    pop_after_flush = 0;
    push_pop = '{default: 0};
    pop_pop = '{default: 0};
    drop_behind = '{default: 0};
    in_percent = 50;
    out_percent = 50;
    refuse_percent = 10;
    take = '0;
    flush_late = 1'b0;
    last_pushed = '0;
    last_checked = '0;

    // Start in reset
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in_data = '0;
    in_fit = '0;
    in_refuse = '0;
    in_check = '0;
    late_refuse = '0;
    late_pass = '0;
    late_patch_valid = '0;
    late_patch = '0;
    out_pop = '0;
    ready_expected = 1'b0;
    repeat (3) @(posedge clk);
    $display("%s: %0d cycles", name, CYCLES);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset once in mid-traffic, which loses what is queued
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        tally.check(!in_ready && out_valid == '0 && count == '0, "closed at once in reset");
        lost += unsigned'(expected.size());
        queue.delete();
        expected.delete();
        ready_expected = 1'b0;
        take = '0;
        flush_late = 1'b0;
        last_pushed = '0;
        last_checked = '0;
        quiet = 0;
        @(negedge clk);
        $display("%s: reset at cycle %0d", name, cycle);
      end
      rst_n = 1'b1;

      // Choose rates for this phase. The full-rate phase refuses nothing, so that it can measure the input rate.
      if (cycle % PHASE == 0) begin
        refuse_percent = 10;
        case (rng.below(
            6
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
            in_percent = 100;
            out_percent = 100;
            refuse_percent = 0;
          end
          3: begin
            in_percent = 70;
            out_percent = 70;
            refuse_percent = 40;
          end
          default: begin
            in_percent  = 20 + rng.below(80);
            out_percent = 20 + rng.below(80);
          end
        endcase
      end

      // Pop what was taken in the last cycle, refuse or patch the last pushes, and flush now and then. The pass flag
      // is drawn on every lane, so that a low flag on a lane pushed without a check is met too.
      out_pop = take;
      flush = rng.chance(1);
      late_refuse = '0;
      late_patch_valid = '0;
      for (int lane = 0; lane < 2; lane++) begin
        late_refuse[lane] = last_pushed[lane] && rng.chance(refuse_percent);
        late_pass[lane] = last_checked[lane] ? !rng.chance(refuse_percent) : rng.chance(50);
        late_patch_valid[lane] = PATCH_W > 0 && last_pushed[lane] && rng.chance(50);
        late_patch[lane] = PATCH_PORT_W'(rng.next());
      end
      #1;

      // Apply the late refusals and patches to the model and to the messages still to be sent
      for (int unsigned place = 0; place < unsigned'(queue.size()); place++) begin
        if (queue[place].fresh) begin
          int unsigned lane;
          lane = queue[place].lane;
          if (!queue[place].checked && !late_pass[lane] && !late_refuse[lane] && !queue[place].refused) begin
            pass_ignored++;
          end
          if ((late_refuse[lane] || (queue[place].checked && !late_pass[lane])) && !queue[place].refused) begin
            queue[place].refused = 1'b1;
            late_refusals++;
            if (!late_refuse[lane]) pass_refusals++;
            if (place == 0) late_at_head++;
            foreach (expected[index]) begin
              if (expected[index].serial == queue[place].serial) begin
                expected.delete(index);
                break;
              end
            end
          end
          if (late_patch_valid[lane]) begin
            queue[place].data = (queue[place].data & ~PATCH_MASK) | (WIDTH'(late_patch[lane]) & PATCH_MASK);
            queue[place].patched = 1'b1;
            foreach (expected[index]) begin
              if (expected[index].serial == queue[place].serial) begin
                expected[index] = queue[place];
              end
            end
          end
        end
      end

      // Compare the views and the count with the model, before the pop
      for (int unsigned view = 0; view < 4; view++) begin
        logic shown;
        shown = (unsigned'(queue.size()) > view) && !queue[view].refused;
        tally.check(out_valid[view] == shown, $sformatf("view %0d shown", view));
        if (shown && out_valid[view]) begin
          tally.check(out_fit[view] == queue[view].fit, $sformatf("view %0d fit fields", view));
        end
      end
      tally.check(count == COUNT_W'(unsigned'(queue.size())), "count before the pop");
      tally.check(in_ready == ready_expected, "in_ready from the count a cycle late");

      // Read the payload of the last take, and send it in order unless a flush throws it away
      popped = flush_late ? 0 : 32'(take[0]) + 32'(take[1]);
      for (int unsigned lane = 0; lane < popped; lane++) begin
        tally.check(unsigned'(queue.size()) > lane && !queue[lane].fresh && !queue[lane].refused,
                    "pop of a shown entry");
        if (unsigned'(queue.size()) > lane) begin
          tally.check(out_data[lane] == queue[lane].data, $sformatf("payload of lane %0d", lane));
        end
        if (!flush) begin
          if (expected.size() == 0) begin
            tally.check(1'b0, "a message sent that was never pushed");
          end else begin
            message = expected.pop_front();
            tally.check(message.serial == queue[lane].serial && out_data[lane] == message.data,
                        "messages sent once and in order");
            if (message.patched) patched_taken++;
            delivered++;
          end
        end
      end

      // Count the cases met
      if (flush_late && take != '0) pop_after_flush++;
      if (!flush) begin
        push_pop[32'(in_valid[0]&&ready_expected)+32'(in_valid[1]&&ready_expected)][popped]++;
        pop_pop[last_popped][popped]++;
      end
      last_popped = 2'(popped);
      if (unsigned'(queue.size()) == DEPTH && popped != 0) at_full++;
      if (unsigned'(queue.size()) == 0 && in_valid[0] && ready_expected) at_empty++;

      // At full rate a deep enough queue keeps its input ready with the pops a cycle late
      if (in_percent == 100 && out_percent == 100 && cycle % PHASE > 8 && quiet > 8) begin
        busy++;
        if (in_ready) moved++;
      end

      // Take the heads behind the pop, lane 1 only with lane 0. Now and then take in a flush cycle too, so that
      // the queue meets a pop in the cycle after its flush.
      take = '0;
      take[0] = out_valid[popped] && rng.chance(out_percent);
      take[1] = take[0] && out_valid[popped+1] && rng.chance(out_percent);
      if (flush && !rng.chance(30)) take = '0;

      // Offer new messages
      for (int lane = 0; lane < 2; lane++) begin
        in_valid[lane] = (lane == 0 || (IN_LANES == 2 && in_valid[0])) && rng.chance(in_percent);
        in_data[lane] = random_data(rng);
        in_data[lane][WIDTH-1-:SERIAL_W] = SERIAL_W'(serial + unsigned'(lane));
        in_fit[lane] = FIT_W'(rng.next());
        in_refuse[lane] = rng.chance(refuse_percent);
        in_check[lane] = LATE_CHECK && rng.chance(50);
      end

      // Step the model through the coming edge
      quiet++;
      last_pushed = '0;
      last_checked = '0;
      if (flush) begin
        lost += unsigned'(expected.size());
        queue.delete();
        expected.delete();
        ready_expected = 1'b1;
        quiet = 0;
      end else begin
        leave = popped;
        if (unsigned'(queue.size()) > popped && queue[popped].refused) begin
          leave++;
          drop_behind[popped]++;
        end
        for (int unsigned n = 0; n < leave; n++) begin
          if (unsigned'(queue.size()) != 0) void'(queue.pop_front());
        end
        foreach (queue[place]) queue[place].fresh = 1'b0;
        if (ready_expected) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (in_valid[lane]) begin
              message.serial = serial;
              message.data = in_data[lane];
              message.fit = in_fit[lane];
              message.refused = in_refuse[lane];
              message.checked = in_check[lane];
              message.fresh = 1'b1;
              message.patched = 1'b0;
              message.lane = unsigned'(lane);
              queue.push_back(message);
              if (in_refuse[lane]) begin
                refused++;
              end else begin
                expected.push_back(message);
              end
              last_pushed[lane] = 1'b1;
              last_checked[lane] = in_check[lane];
              serial++;
            end
          end
        end
        ready_expected = (unsigned'(queue.size()) + IN_LANES <= DEPTH);
      end
      flush_late = flush;
    end

    // Pop the last take, then leave the queue idle and send what is left. Clear the pop a cycle later, because the
    // queue keeps running while the other cases finish.
    @(negedge clk);
    out_pop = flush_late ? 2'b00 : take;
    flush = 1'b0;
    in_valid = '0;
    in_check = '0;
    late_refuse = '0;
    late_pass = '0;
    late_patch_valid = '0;
    @(negedge clk);
    out_pop = '0;
    $display("%s: %0d pushed, %0d sent, %0d refused, %0d lost to flushes, %0d left", name, serial, delivered, refused,
             lost, expected.size());

    // Queues of six or more keep taking input at full rate with the pops a cycle late
    if (DEPTH >= 6 || IN_LANES == 1) begin
      tally.check(busy > 0 && moved == busy, $sformatf("input ready %0d of %0d full-rate cycles", moved, busy));
    end

    // Every case must have been met
    for (int unsigned pushes = 0; pushes < 3; pushes++) begin
      for (int unsigned pops = 0; pops < 3; pops++) begin
        if (pushes < 2 || IN_LANES == 2) begin
          tally.check(push_pop[pushes][pops] > 0, $sformatf("met %0d pushes with %0d pops", pushes, pops));
        end
        tally.check(pop_pop[pushes][pops] > 0, $sformatf("met %0d pops after %0d pops", pops, pushes));
      end
      tally.check(drop_behind[pushes] > 0, $sformatf("met a refused entry dropped behind %0d pops", pushes));
    end
    tally.check(at_full > 0, "met pops of a full queue");
    tally.check(at_empty > 0, "met pushes into an empty queue");
    tally.check(late_refusals > 0 && late_at_head > 0, "met late refusals, at the head too");
    if (LATE_CHECK) begin
      tally.check(pass_refusals > 0, "met late refusals by a low pass flag alone");
    end
    tally.check(pass_ignored > 0, "met low pass flags on lanes without a check");
    tally.check(pop_after_flush > 0, "met a pop in the cycle after a flush");
    if (PATCH_W > 0) begin
      tally.check(patched_taken > 0, "met patched messages sent");
    end
    tally.check(delivered + lost + unsigned'(expected.size()) + refused + late_refusals == serial,
                "every message sent once, refused or lost to a flush or reset");

    $display("%s: %0d passed, %0d failed", name, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
