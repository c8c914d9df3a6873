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

  logic                          started_q = 1'b0;
  logic [INDEX_W-1:0]            pushed_q;
  logic [INDEX_W-1:0]            popped_q;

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

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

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

  // Take the lanes' pushes
  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && in_ready;

  qd_order_watch_fv #(
      .WIDTH  (WIDTH),
      .LANES  (2),
      .INDEX_W(INDEX_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .push     (push),
      .push_data(in_data),
      .pop      (out_pop),
      .pop_data (out_data),
      .pushed_q (pushed_q),
      .popped_q (popped_q)
  );

  // Occupancy matches pushes less pops
  always_comb begin
    if (rst_n) begin
      assert (INDEX_W'(count) == pushed_q - popped_q);
      assert (count <= COUNT_W'(DEPTH));
      assert (out_valid == {count > COUNT_W'(1), count != '0});
    end
  end

endmodule
