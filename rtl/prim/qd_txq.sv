// Two-lane transmit queue with a registered pop

module qd_txq #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned IN_LANES = 2,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic [        1:0]            in_valid,
    output logic                          in_ready,
    input  logic [        1:0][WIDTH-1:0] in_data,
    output logic [        1:0]            out_valid,
    output logic [        1:0][WIDTH-1:0] out_data,
    input  logic [        1:0]            out_pop,
    input  logic                          out_drop,
    output logic [COUNT_W-1:0]            count
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned MAX_BITS = 4096;
  localparam int unsigned VIEWS = 4;
  localparam logic [COUNT_W-1:0] READY_LIMIT = COUNT_W'(DEPTH - IN_LANES);

  // Check the parameters
  if (DEPTH < VIEWS) begin : g_depth_check
    $error("qd_txq needs a DEPTH of at least 4");
  end
  if (IN_LANES < 1 || IN_LANES > 2) begin : g_lanes_check
    $error("qd_txq takes one or two lanes in");
  end
  if (WIDTH * DEPTH > MAX_BITS) begin : g_size_check
    $error("qd_txq holds at most 4096 bits, use a RAM wrapper");
  end

  // Step a pointer, wrapping at DEPTH
  function automatic logic [PTR_W-1:0] wrap(logic [PTR_W-1:0] pointer, logic [1:0] step);
    logic [PTR_W:0] sum;
    sum  = {1'b0, pointer} + (PTR_W + 1)'(step);
    wrap = (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  logic [        1:0] push;
  logic [        1:0] pop_live;
  logic [        1:0] leave;
  logic [COUNT_W-1:0] count_case   [    3];
  logic               ready_case   [    3];
  logic [  VIEWS-1:0] above_case   [    3];
  logic [COUNT_W-1:0] count_d;
  logic               ready_d;
  logic [  VIEWS-1:0] above_d;
  logic [  PTR_W-1:0] wr_d;
  logic [  PTR_W-1:0] rd_d         [VIEWS];
  logic [  WIDTH-1:0] view         [VIEWS];

  logic               ready_q;
  logic               flush_late_q;
  logic [COUNT_W-1:0] count_q;
  logic [  VIEWS-1:0] above_q;
  logic [  PTR_W-1:0] wr_q;
  logic [  PTR_W-1:0] wr_next_q;
  logic [  PTR_W-1:0] rd_q         [VIEWS];
  logic [  WIDTH-1:0] entry_q      [DEPTH];

  // Take pushes, lane 1 only with lane 0
  assign push[0]  = in_valid[0] && ready_q;
  assign push[1]  = in_valid[1] && push[0];

  // Drop the pop that follows a flush, because the entries it took went with the flush
  assign pop_live = flush_late_q ? 2'b00 : out_pop;

  // Count the entries that leave, 0 to 2: the pops and a dropped head shown behind them
  assign leave[1] = pop_live[1] || (pop_live[0] && out_drop);
  assign leave[0] = !leave[1] && (pop_live[0] || out_drop);

  // Prepare the count and flags for every push count, so the pushes only select
  for (genvar p = 0; p < 3; p++) begin : g_push_case
    assign count_case[p] = count_q + COUNT_W'(unsigned'(p)) - COUNT_W'(leave);
    assign ready_case[p] = count_case[p] <= READY_LIMIT;
    for (genvar k = 0; k < VIEWS; k++) begin : g_above
      assign above_case[p][k] = count_case[p] > COUNT_W'(unsigned'(k));
    end
  end

  always_comb begin
    if (push[1]) begin
      count_d = count_case[2];
      ready_d = ready_case[2];
      above_d = above_case[2];
    end else if (push[0]) begin
      count_d = count_case[1];
      ready_d = ready_case[1];
      above_d = above_case[1];
    end else begin
      count_d = count_case[0];
      ready_d = ready_case[0];
      above_d = above_case[0];
    end
  end

  // Advance the pointers, wrapping at DEPTH
  assign wr_d = wrap(wr_q, {push[1], push[0] && !push[1]});
  for (genvar k = 0; k < VIEWS; k++) begin : g_rd
    assign rd_d[k] = wrap(rd_q[k], leave);
  end

  // Update the control state. A flush drops a push of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      flush_late_q <= 1'b0;
      count_q      <= '0;
      above_q      <= '0;
      wr_q         <= '0;
      wr_next_q    <= PTR_W'(1);
      for (int unsigned k = 0; k < VIEWS; k++) begin
        rd_q[k] <= PTR_W'(k);
      end
    end else if (flush) begin
      ready_q      <= 1'b1;
      flush_late_q <= 1'b1;
      count_q      <= '0;
      above_q      <= '0;
      wr_q         <= '0;
      wr_next_q    <= PTR_W'(1);
      for (int unsigned k = 0; k < VIEWS; k++) begin
        rd_q[k] <= PTR_W'(k);
      end
    end else begin
      ready_q      <= ready_d;
      flush_late_q <= 1'b0;
      count_q      <= count_d;
      above_q      <= above_d;
      wr_q         <= wr_d;
      wr_next_q    <= wrap(wr_d, 2'd1);
      for (int unsigned k = 0; k < VIEWS; k++) begin
        rd_q[k] <= rd_d[k];
      end
    end
  end

  // Write the entries
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    localparam logic [PTR_W-1:0] INDEX = PTR_W'(i);

    logic write_lane0;
    logic write_lane1;

    assign write_lane0 = push[0] && (wr_q == INDEX);
    assign write_lane1 = push[1] && (wr_next_q == INDEX);

    // Choose the lane by the write pointer alone, so the push only enables the write
    always_ff @(posedge clk) begin
      if (write_lane0 || write_lane1) begin
        entry_q[i] <= (wr_q == INDEX) ? in_data[0] : in_data[1];
      end
    end
  end

  // Read the four oldest entries. A depth that is not a power of two leaves pointer codes that never occur, and
  // they read zero.
  for (genvar k = 0; k < VIEWS; k++) begin : g_view
    always_comb begin
      view[k] = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_q[k] == PTR_W'(i)) begin
          view[k] = entry_q[i];
        end
      end
    end
  end

  // Show the heads after the pop. The pop only selects among views read from flops, and a pop after a flush
  // selects among empty views.
  always_comb begin
    if (out_pop[1]) begin
      out_valid   = above_q[3:2];
      out_data[0] = view[2];
      out_data[1] = view[3];
    end else if (out_pop[0]) begin
      out_valid   = above_q[2:1];
      out_data[0] = view[1];
      out_data[1] = view[2];
    end else begin
      out_valid   = above_q[1:0];
      out_data[0] = view[0];
      out_data[1] = view[1];
    end
  end

  assign in_ready = ready_q;
  assign count = count_q;

endmodule
