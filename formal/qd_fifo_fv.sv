// Formal harness for qd_fifo

module qd_fifo_fv #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  // Number pushes and pops with one spare bit beyond the depth
  localparam int unsigned INDEX_W = COUNT_W + 1;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;

  logic               started_q = 1'b0;
  logic [INDEX_W-1:0] pushed_q;
  logic [INDEX_W-1:0] popped_q;

  qd_fifo #(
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
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  qd_order_watch_fv #(
      .WIDTH  (WIDTH),
      .LANES  (1),
      .INDEX_W(INDEX_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .push     (push),
      .push_data(in_data),
      .pop      (pop),
      .pop_data (out_data),
      .pushed_q (pushed_q),
      .popped_q (popped_q)
  );

  // Occupancy matches pushes less pops
  always_comb begin
    if (rst_n) begin
      assert (INDEX_W'(count) == pushed_q - popped_q);
      assert (count <= COUNT_W'(DEPTH));
      assert (out_valid == (count != '0));
    end
  end

endmodule
