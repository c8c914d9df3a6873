// Two-lane transmit queue with its views in flops

module qd_txq #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned FIT_W = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned IN_LANES = 2,
    parameter int unsigned PATCH_W = 0,
    parameter int unsigned CLEAR_W = 0,
    parameter bit          LATE_CHECK = 1'b0,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1)),
    localparam int unsigned PATCH_PORT_W = (PATCH_W > 0) ? PATCH_W : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,
    input  logic [        1:0]                   in_valid,
    output logic                                 in_ready,
    input  logic [        1:0][       WIDTH-1:0] in_data,
    input  logic [        1:0][       FIT_W-1:0] in_fit,
    input  logic [        1:0]                   in_refuse,
    /* verilator lint_off UNUSEDSIGNAL */
    // A queue without late checks leaves the check and pass flags unused
    input  logic [        1:0]                   in_check,
    input  logic [        1:0]                   late_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        1:0]                   late_refuse,
    input  logic [        1:0]                   late_patch_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A queue without patches leaves the patch unused
    input  logic [        1:0][PATCH_PORT_W-1:0] late_patch,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        3:0]                   out_valid,
    output logic [        3:0][       FIT_W-1:0] out_fit,
    output logic [        1:0][       WIDTH-1:0] out_data,
    input  logic [        1:0]                   out_pop,
    output logic [COUNT_W-1:0]                   count
);

  localparam int unsigned MAX_BITS = 4096;
  localparam int unsigned VIEWS = 4;
  localparam int unsigned HEADS = 2;
  localparam int unsigned LEAVES = 4;
  localparam int unsigned SPAN = VIEWS + LEAVES - 1;
  localparam int unsigned DATA_SPAN = HEADS + LEAVES - 1;
  localparam int unsigned LANE_SPAN = SPAN + LEAVES - 1;
  localparam logic [COUNT_W-1:0] READY_LIMIT = COUNT_W'(DEPTH - IN_LANES);
  localparam logic [WIDTH-1:0] CLEAR_MASK = ~({WIDTH{1'b1}} << CLEAR_W) << PATCH_W;

  // Check the parameters
  if (DEPTH < VIEWS) begin : g_depth_check
    $error("qd_txq needs a DEPTH of at least 4");
  end
  if (IN_LANES < 1 || IN_LANES > 2) begin : g_lanes_check
    $error("qd_txq takes one or two lanes in");
  end
  if ((WIDTH + FIT_W) * DEPTH > MAX_BITS) begin : g_size_check
    $error("qd_txq holds at most 4096 bits, use a RAM wrapper");
  end
  if (PATCH_W > WIDTH) begin : g_patch_check
    $error("qd_txq patches at most WIDTH bits");
  end
  if (CLEAR_W > 0 && (PATCH_W == 0 || PATCH_W + CLEAR_W > WIDTH)) begin : g_clear_check
    $error("qd_txq clears bits above a patch and within WIDTH");
  end

  // Move a one-hot pointer up by a fixed number of entries
  function automatic logic [DEPTH-1:0] rotate(logic [DEPTH-1:0] pointer, int unsigned step);
    for (int unsigned i = 0; i < DEPTH; i++) begin
      rotate[(i+step)%DEPTH] = pointer[i];
    end
  endfunction

  logic [          1:0]                             push;
  logic [          1:0]                             late_refuse_all;
  logic [          1:0]                             late_kill_lane;
  logic [          2:0][   LEAVES-1:0]              leave_case;
  logic [   LEAVES-1:0]                             leave;
  logic [   LEAVES-1:0][          2:0][COUNT_W-1:0] count_case;
  logic [   LEAVES-1:0][          2:0]              ready_case;
  logic [  COUNT_W-1:0]                             count_d;
  logic                                             ready_d;
  logic [    DEPTH-1:0]                             read_d;
  logic [    DEPTH-1:0]                             write_d;

  // State of the entries at each place behind the head, before the pop
  logic [     SPAN-1:0]                             old_held;
  logic [     SPAN-1:0]                             old_refused;
  logic [     SPAN-1:0][    FIT_W-1:0]              old_fit;
  logic [DATA_SPAN-1:0][    WIDTH-1:0]              old_data;
  logic [LANE_SPAN-1:0][          1:0]              lane_at;

  // The same places after the pushes of this cycle
  logic [     SPAN-1:0]                             new_held;
  logic [     SPAN-1:0]                             new_refused;
  logic [     SPAN-1:0][    FIT_W-1:0]              new_fit;

  // Views after the leave
  logic [    VIEWS-1:0]                             show_d;
  logic [    VIEWS-1:0][    FIT_W-1:0]              fit_d;
  logic [     SPAN-1:0][          1:0]              late_d;
  logic [    HEADS-1:0][DATA_SPAN-1:0]              pick_old;
  logic [    HEADS-1:0][          1:0]              pick_lane;
  logic [    HEADS-1:0]                             head_load;
  logic [    HEADS-1:0][    WIDTH-1:0]              held_d;
  logic [    HEADS-1:0][    WIDTH-1:0]              head_d;

  logic                                             ready_q;
  logic                                             flush_late_q;
  logic [  COUNT_W-1:0]                             count_q;
  logic [    DEPTH-1:0]                             read_q;
  logic [    DEPTH-1:0]                             write_q;
  logic [    DEPTH-1:0]                             write_next_q;
  logic [          1:0][    DEPTH-1:0]              last_write_q;
  logic [          1:0]                             last_push_q;
  logic [          1:0]                             check_q;
  logic [    VIEWS-1:0]                             show_q;
  logic [    VIEWS-1:0][    FIT_W-1:0]              fit_q;
  logic [     SPAN-1:0][          1:0]              late_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // A queue without late checks ties its wait marks to 0 and reads none
  logic [    VIEWS-1:0][          1:0]              wait_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    HEADS-1:0][    WIDTH-1:0]              head_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // A queue of four entries reads every held entry from its views
  logic [    DEPTH-1:0]                             refuse_q;
  logic [    DEPTH-1:0][    FIT_W-1:0]              entry_fit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    WIDTH-1:0]                             entry_q        [DEPTH];
  logic [    WIDTH-1:0]                             entry_word     [DEPTH];

  // Take pushes, lane 1 only with lane 0
  assign push[0] = in_valid[0] && ready_q;
  assign push[1] = in_valid[1] && push[0];

  // Mark each place by what fills it: an entry held now, or a lane pushed behind them
  for (genvar place = 0; place < SPAN; place++) begin : g_old_held
    assign old_held[place] = 32'(count_q) > place;
  end

  for (genvar place = 0; place < LANE_SPAN; place++) begin : g_lane_at
    assign lane_at[place][0] = 32'(count_q) == place;
    assign lane_at[place][1] = 32'(count_q) + 1 == place;
  end

  // Mark the entries of the last cycle's pushes that the source refuses now, from its flops or by a low pass flag
  // on a lane pushed with its check set. The places of those entries carry their own marks in late_q.
  assign late_refuse_all = late_refuse | (check_q & ~late_pass);
  assign late_kill_lane = late_refuse_all & last_push_q;

  // Read the held entries: the views from their flops, the places past them from the entries
  for (genvar place = 0; place < SPAN; place++) begin : g_old
    if (place < VIEWS) begin : g_view
      assign old_refused[place] = !show_q[place] || (late_q[place] & late_refuse_all) != '0;
      assign old_fit[place] = fit_q[place];
    end else if (place < DEPTH) begin : g_read
      logic [DEPTH-1:0] at;

      assign at = rotate(read_q, place);

      always_comb begin
        old_refused[place] = (late_q[place] & late_refuse_all) != '0;
        old_fit[place] = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (at[i]) begin
            old_refused[place] = old_refused[place] || refuse_q[i];
            old_fit[place] = old_fit[place] | entry_fit_q[i];
          end
        end
      end
    end else begin : g_beyond
      // A place past the depth is never held
      assign old_refused[place] = 1'b0;
      assign old_fit[place] = '0;
    end
  end

  // Read the payload of the places that can reach the heads, with the patches of the last cycle applied
  for (genvar place = 0; place < DATA_SPAN; place++) begin : g_old_data
    logic [WIDTH-1:0] stored;

    if (place < HEADS) begin : g_flop
      assign stored = head_q[place];
    end else if (place < DEPTH) begin : g_read
      logic [DEPTH-1:0] at;

      assign at = rotate(read_q, place);

      always_comb begin
        stored = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (at[i]) begin
            stored = stored | entry_word[i];
          end
        end
      end
    end else begin : g_beyond
      assign stored = '0;
    end

    if (PATCH_W > 0) begin : g_patch
      always_comb begin
        old_data[place] = stored;
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (late_q[place][lane] && late_patch_valid[lane]) begin
            old_data[place][PATCH_W-1:0] = late_patch[lane][PATCH_W-1:0];
            if (CLEAR_W > 0 && late_patch[lane][PATCH_W-1]) begin
              old_data[place] = old_data[place] & ~CLEAR_MASK;
            end
          end
        end
      end
    end else begin : g_plain
      assign old_data[place] = stored;
    end
  end

  // Fill the places behind the held entries with this cycle's pushes
  always_comb begin
    for (int unsigned place = 0; place < SPAN; place++) begin
      new_held[place] = old_held[place];
      new_refused[place] = old_refused[place];
      new_fit[place] = old_fit[place];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (lane_at[place][lane]) begin
          new_held[place] = push[lane];
          new_refused[place] = in_refuse[lane];
          new_fit[place] = in_fit[lane];
        end
      end
    end
  end

  // Prepare the leave for each pop: the entries popped, and a refused entry at the head behind them. A pop that
  // follows a flush takes nothing, because the entries it took went with the flush.
  for (genvar popped = 0; popped < 3; popped++) begin : g_leave_case
    logic drop;

    assign drop = old_held[popped] && old_refused[popped];

    always_comb begin
      leave_case[popped] = '0;
      if (flush_late_q) begin
        leave_case[popped][0] = 1'b1;
      end else begin
        leave_case[popped][popped+32'(drop)] = 1'b1;
      end
    end
  end

  // Select the leave by the pop. The pop reaches only these few gates, and the leave drives the wide selects.
  always_comb begin
    if (out_pop[1]) begin
      leave = leave_case[2];
    end else if (out_pop[0]) begin
      leave = leave_case[1];
    end else begin
      leave = leave_case[0];
    end
  end

  // Prepare the count for every leave and push count
  for (genvar gone = 0; gone < LEAVES; gone++) begin : g_count_case
    for (genvar added = 0; added < 3; added++) begin : g_added
      assign count_case[gone][added] = count_q - COUNT_W'(unsigned'(gone)) + COUNT_W'(unsigned'(added));
      assign ready_case[gone][added] = count_case[gone][added] <= READY_LIMIT;
    end
  end

  always_comb begin
    count_d = '0;
    ready_d = 1'b0;
    for (int unsigned gone = 0; gone < LEAVES; gone++) begin
      if (leave[gone]) begin
        count_d = push[1] ? count_case[gone][2] : push[0] ? count_case[gone][1] : count_case[gone][0];
        ready_d = push[1] ? ready_case[gone][2] : push[0] ? ready_case[gone][1] : ready_case[gone][0];
      end
    end
  end

  // Advance the pointers
  always_comb begin
    read_d = '0;
    for (int unsigned gone = 0; gone < LEAVES; gone++) begin
      if (leave[gone]) begin
        read_d = rotate(read_q, gone);
      end
    end
  end

  assign write_d = push[1] ? rotate(write_q, 2) : push[0] ? rotate(write_q, 1) : write_q;

  // Move the views and the marks of this cycle's pushes up by the leave
  always_comb begin
    show_d = '0;
    fit_d  = '0;
    late_d = '0;
    for (int unsigned gone = 0; gone < LEAVES; gone++) begin
      if (leave[gone]) begin
        for (int unsigned view = 0; view < VIEWS; view++) begin
          show_d[view] = new_held[view+gone] && !new_refused[view+gone];
          fit_d[view]  = new_fit[view+gone];
        end
        for (int unsigned place = 0; place < SPAN; place++) begin
          late_d[place] = lane_at[place+gone] & push;
        end
      end
    end
  end

  // Decode the head payload selects from the leave, so the wide selects hang off these few nets
  always_comb begin
    pick_old  = '0;
    pick_lane = '0;
    for (int unsigned head = 0; head < HEADS; head++) begin
      for (int unsigned gone = 0; gone < LEAVES; gone++) begin
        if (leave[gone]) begin
          pick_old[head][head+gone] = old_held[head+gone];
          pick_lane[head] = lane_at[head+gone];
        end
      end
      head_load[head] = !leave[0] || !old_held[head] || ((late_q[head] & late_patch_valid) != '0 && PATCH_W > 0);
    end
  end

  // Select a pushed lane last, so that in_data passes two selects on its way to a head
  always_comb begin
    for (int unsigned head = 0; head < HEADS; head++) begin
      held_d[head] = '0;
      for (int unsigned place = 0; place < DATA_SPAN; place++) begin
        if (pick_old[head][place]) begin
          held_d[head] = held_d[head] | old_data[place];
        end
      end
      head_d[head] = pick_lane[head][0] ? in_data[0] : pick_lane[head][1] ? in_data[1] : held_d[head];
    end
  end

  // Update the control state. A flush drops a push of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      flush_late_q <= 1'b0;
      count_q      <= '0;
      read_q       <= DEPTH'(1);
      write_q      <= DEPTH'(1);
      write_next_q <= DEPTH'(2);
      last_write_q <= '0;
      last_push_q  <= '0;
      show_q       <= '0;
      fit_q        <= '0;
      late_q       <= '0;
    end else if (flush) begin
      ready_q      <= 1'b1;
      flush_late_q <= 1'b1;
      count_q      <= '0;
      read_q       <= DEPTH'(1);
      write_q      <= DEPTH'(1);
      write_next_q <= DEPTH'(2);
      last_write_q <= '0;
      last_push_q  <= '0;
      show_q       <= '0;
      fit_q        <= '0;
      late_q       <= '0;
    end else begin
      ready_q      <= ready_d;
      flush_late_q <= 1'b0;
      count_q      <= count_d;
      read_q       <= read_d;
      write_q      <= write_d;
      write_next_q <= rotate(write_d, 1);
      last_write_q <= {write_next_q, write_q};
      last_push_q  <= push;
      show_q       <= show_d;
      fit_q        <= fit_d;
      late_q       <= late_d;
    end
  end

  // Load the head payload
  for (genvar head = 0; head < HEADS; head++) begin : g_head
    always_ff @(posedge clk) begin
      if (head_load[head]) begin
        head_q[head] <= head_d[head];
      end
    end
  end

  // Write the entries. The lane is chosen by the write pointer alone, so the push only enables the write.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic write_lane0;
    logic write_lane1;
    logic late_kill;

    assign write_lane0 = push[0] && write_q[i];
    assign write_lane1 = push[1] && write_next_q[i];
    assign late_kill   = (late_kill_lane[0] && last_write_q[0][i]) || (late_kill_lane[1] && last_write_q[1][i]);

    always_ff @(posedge clk) begin
      if (write_lane0 || write_lane1) begin
        entry_q[i] <= write_q[i] ? in_data[0] : in_data[1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refuse_q[i]    <= 1'b0;
        entry_fit_q[i] <= '0;
      end else if (write_lane0 || write_lane1) begin
        refuse_q[i]    <= write_q[i] ? in_refuse[0] : in_refuse[1];
        entry_fit_q[i] <= write_q[i] ? in_fit[0] : in_fit[1];
      end else if (late_kill) begin
        refuse_q[i] <= 1'b1;
      end
    end

    // Keep a late patch beside the entry, so that nothing is added in front of the write
    if (PATCH_W > 0) begin : g_patch
      logic               patch_lane0;
      logic               patch_lane1;
      logic               patched_q;
      logic [PATCH_W-1:0] patch_q;

      assign patch_lane0 = last_push_q[0] && late_patch_valid[0] && last_write_q[0][i];
      assign patch_lane1 = last_push_q[1] && late_patch_valid[1] && last_write_q[1][i];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          patched_q <= 1'b0;
        end else if (write_lane0 || write_lane1) begin
          patched_q <= 1'b0;
        end else if (patch_lane0 || patch_lane1) begin
          patched_q <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (patch_lane0 || patch_lane1) begin
          patch_q <= patch_lane0 ? late_patch[0][PATCH_W-1:0] : late_patch[1][PATCH_W-1:0];
        end
      end

      always_comb begin
        entry_word[i] = entry_q[i];
        if (patched_q) begin
          entry_word[i][PATCH_W-1:0] = patch_q;
          if (CLEAR_W > 0 && patch_q[PATCH_W-1]) begin
            entry_word[i] = entry_word[i] & ~CLEAR_MASK;
          end
        end
      end
    end else begin : g_plain
      assign entry_word[i] = entry_q[i];
    end
  end

  assign in_ready = ready_q;
  assign count = count_q;
  assign out_fit = fit_q;
  assign out_data = head_q;

  // Hide an entry that its source refuses a cycle late
  if (LATE_CHECK) begin : g_check
    logic [VIEWS-1:0][1:0] wait_d;

    // Mark the views that wait for a pass flag in the next cycle. These marks equal late_q & check_q, but they are
    // flops of their own, so that synthesis cannot merge them with other terms in front of the pass flag's gate.
    for (genvar view = 0; view < VIEWS; view++) begin : g_wait
      assign wait_d[view] = late_d[view] & in_check;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_q <= '0;
        wait_q  <= '0;
      end else if (flush) begin
        check_q <= '0;
        wait_q  <= '0;
      end else begin
        check_q <= push & in_check;
        wait_q  <= wait_d;
      end
    end

    // Gate the pass flags in last. They arrive late in the cycle, so they meet only the wait flops. Keep show_early
    // as a net, because without it synthesis merges the pass flags with show_q ahead of the late refusal terms when
    // the path has slack.
    for (genvar view = 0; view < VIEWS; view++) begin : g_out_valid
      (* keep *) logic show_early;

      assign show_early = show_q[view] && (late_q[view] & late_refuse) == '0;
      assign out_valid[view] = show_early && (late_pass[0] || !wait_q[view][0]) && (late_pass[1] || !wait_q[view][1]);
    end
  end else begin : g_plain_valid
    assign check_q = '0;
    assign wait_q  = '0;

    for (genvar view = 0; view < VIEWS; view++) begin : g_out_valid
      assign out_valid[view] = show_q[view] && (late_q[view] & late_refuse) == '0;
    end
  end

endmodule
