// Two-lane flop FIFO

module qd_fifo_2w #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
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
    output logic [COUNT_W-1:0]            count
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned MAX_BITS = 4096;
  localparam logic [COUNT_W-1:0] READY_LIMIT = COUNT_W'(DEPTH - 2);
  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);
  localparam int unsigned STEPS = 5;

  // Check the parameters
  if (DEPTH != 4 && DEPTH != 8) begin : g_depth_check
    $error("qd_fifo_2w supports DEPTH 4 or 8");
  end
  if (WIDTH * DEPTH > MAX_BITS) begin : g_size_check
    $error("qd_fifo_2w holds at most 4096 bits, use a RAM wrapper");
  end

  logic [        1:0] push;
  logic [  PTR_W-1:0] push_count;
  logic [COUNT_W-1:0] count_d;
  logic [  PTR_W-1:0] wr_d;
  logic [  PTR_W-1:0] rd_d;
  logic [COUNT_W-1:0] count_step  [STEPS];
  logic               ready_step  [STEPS];
  logic [        1:0] valid_step  [STEPS];
  logic [COUNT_W-1:0] count_case  [    3];
  logic               ready_case  [    3];
  logic [        1:0] valid_case  [    3];
  logic [  PTR_W-1:0] rd_case     [    3];
  logic [  PTR_W-1:0] rd_next_case[    3];
  logic [  PTR_W-1:0] rd_next_d;
  logic               ready_d;
  logic [        1:0] valid_d;

  logic               ready_q;
  logic [        1:0] valid_q;
  logic [COUNT_W-1:0] count_q;
  logic [  PTR_W-1:0] wr_q;
  logic [  PTR_W-1:0] wr_next_q;
  logic [  PTR_W-1:0] rd_q;
  logic [  PTR_W-1:0] rd_next_q;
  logic [  WIDTH-1:0] entry_q     [DEPTH];

  // Take pushes and pops, lane 1 only with lane 0
  assign push[0] = in_valid[0] && ready_q;
  assign push[1] = in_valid[1] && push[0];
  assign push_count = PTR_W'(push[0]) + PTR_W'(push[1]);

  assign wr_d = wr_q + push_count;

  // Prepare the count and flags for every change of the count from -2 to +2 from flops alone. Step s is a
  // change of s - 2.
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    assign count_step[s] = count_q + COUNT_W'(s) - COUNT_W'(2);
    assign ready_step[s] = count_step[s] <= READY_LIMIT;
    assign valid_step[s] = {count_step[s] > ONE, count_step[s] != '0};
  end

  // Prepare the count, flags and read pointers for every pop count. The pushes only choose a step, and the
  // pops come late from the packer, so they only select among these.
  for (genvar p = 0; p < 3; p++) begin : g_pop_case
    always_comb begin
      if (push[1]) begin
        count_case[p] = count_step[4-p];
        ready_case[p] = ready_step[4-p];
        valid_case[p] = valid_step[4-p];
      end else if (push[0]) begin
        count_case[p] = count_step[3-p];
        ready_case[p] = ready_step[3-p];
        valid_case[p] = valid_step[3-p];
      end else begin
        count_case[p] = count_step[2-p];
        ready_case[p] = ready_step[2-p];
        valid_case[p] = valid_step[2-p];
      end
    end
    assign rd_case[p] = rd_q + PTR_W'(p);
    assign rd_next_case[p] = rd_next_q + PTR_W'(p);
  end

  // Select by the pops themselves, with lane 1 last, because lane 1 is popped only with lane 0
  always_comb begin
    if (out_pop[1]) begin
      count_d   = count_case[2];
      ready_d   = ready_case[2];
      valid_d   = valid_case[2];
      rd_d      = rd_case[2];
      rd_next_d = rd_next_case[2];
    end else if (out_pop[0]) begin
      count_d   = count_case[1];
      ready_d   = ready_case[1];
      valid_d   = valid_case[1];
      rd_d      = rd_case[1];
      rd_next_d = rd_next_case[1];
    end else begin
      count_d   = count_case[0];
      ready_d   = ready_case[0];
      valid_d   = valid_case[0];
      rd_d      = rd_case[0];
      rd_next_d = rd_next_case[0];
    end
  end

  // Update the control state. A flush drops a push of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      valid_q   <= '0;
      count_q   <= '0;
      wr_q      <= '0;
      wr_next_q <= PTR_W'(1);
      rd_q      <= '0;
      rd_next_q <= PTR_W'(1);
    end else if (flush) begin
      ready_q   <= 1'b1;
      valid_q   <= '0;
      count_q   <= '0;
      wr_q      <= '0;
      wr_next_q <= PTR_W'(1);
      rd_q      <= '0;
      rd_next_q <= PTR_W'(1);
    end else begin
      ready_q   <= ready_d;
      valid_q   <= valid_d;
      count_q   <= count_d;
      wr_q      <= wr_d;
      wr_next_q <= wr_d + 1'b1;
      rd_q      <= rd_d;
      rd_next_q <= rd_next_d;
    end
  end

  // Write the entries
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    localparam logic [PTR_W-1:0] INDEX = PTR_W'(i);

    logic write_lane0;
    logic write_lane1;

    assign write_lane0 = push[0] && (wr_q == INDEX);
    assign write_lane1 = push[1] && (wr_next_q == INDEX);

    // Choose the lane by the write pointer alone, so the late push only enables the write
    always_ff @(posedge clk) begin
      if (write_lane0 || write_lane1) begin
        entry_q[i] <= (wr_q == INDEX) ? in_data[0] : in_data[1];
      end
    end
  end

  assign in_ready = ready_q;
  assign out_valid = valid_q;
  assign out_data[0] = entry_q[rd_q];
  assign out_data[1] = entry_q[rd_next_q];
  assign count = count_q;

endmodule
