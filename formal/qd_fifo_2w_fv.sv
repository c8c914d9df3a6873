// Formal harness for qd_fifo_2w

module qd_fifo_2w_fv #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic [1:0]            in_valid,
    input logic [1:0][WIDTH-1:0] in_data,
    input logic [1:0]            out_pop
);

  localparam int unsigned INDEX_W = COUNT_W + 1;

  logic                          in_ready;
  logic [        1:0]            out_valid;
  logic [        1:0][WIDTH-1:0] out_data;
  logic [COUNT_W-1:0]            count;
  logic [        1:0]            push;
  logic [INDEX_W-1:0]            push_total;
  logic [INDEX_W-1:0]            pop_total;
  logic [        1:0]            push_watch;
  logic [        1:0]            pop_watch;

  logic                          started_q = 1'b0;
  logic [INDEX_W-1:0]            watch_q;
  logic [INDEX_W-1:0]            pushed_q;
  logic [INDEX_W-1:0]            popped_q;
  logic                          held_q;
  logic [  WIDTH-1:0]            held_data_q;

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

  // Start in reset, and pick the watched entry at random. The watched number has no initial value
  // and keeps it, so the proof covers every choice.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk) watch_q <= watch_q;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Keep the lane rules of the interface
  always_comb begin
    if (rst_n) begin
      assume (!in_valid[1] || in_valid[0]);
      assume (!out_pop[1] || out_pop[0]);
      assume ((out_pop & ~out_valid) == '0);
    end
  end

  // Number the lanes in order, lane 0 first
  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && in_ready;
  assign push_total = INDEX_W'(push[0]) + INDEX_W'(push[1]);
  assign pop_total = INDEX_W'(out_pop[0]) + INDEX_W'(out_pop[1]);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign push_watch[lane] = push[lane] && (pushed_q + INDEX_W'(lane) == watch_q);
    assign pop_watch[lane]  = out_pop[lane] && (popped_q + INDEX_W'(lane) == watch_q);
  end

  // Follow the watched entry from its push to its pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= 1'b0;
    end else if (flush) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= 1'b0;
    end else begin
      pushed_q <= pushed_q + push_total;
      popped_q <= popped_q + pop_total;
      if (push_watch != '0) begin
        held_q <= 1'b1;
      end else if (pop_watch != '0) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_watch[0]) begin
      held_data_q <= in_data[0];
    end else if (push_watch[1]) begin
      held_data_q <= in_data[1];
    end
  end

  // Occupancy matches pushes less pops
  always_comb begin
    if (rst_n) begin
      assert (INDEX_W'(count) == pushed_q - popped_q);
      assert (count <= COUNT_W'(DEPTH));
      assert (out_valid == {count > COUNT_W'(1), count != '0});
    end
  end

  // The watched pop returns the watched push
  always_comb begin
    if (rst_n) begin
      if (pop_watch[0]) begin
        assert (held_q);
        assert (out_data[0] == held_data_q);
      end
      if (pop_watch[1]) begin
        assert (held_q);
        assert (out_data[1] == held_data_q);
      end
    end
  end

endmodule
