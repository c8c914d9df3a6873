// Formal harness for qd_rqueue

module qd_rqueue_fv #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic [1:0]            in_valid,
    input logic [1:0][WIDTH-1:0] in_data,
    input logic                  decide,
    input logic [1:0]            out_pop
);

  localparam int unsigned INDEX_W = COUNT_W + 1;

  logic                          overflow;
  logic [        1:0]            out_valid;
  logic [        1:0][WIDTH-1:0] out_data;
  logic [COUNT_W-1:0]            free;
  logic [        1:0]            push;
  logic                          in_commit;

  logic                          started_q = 1'b0;
  logic [INDEX_W-1:0]            pushed_q;
  logic [INDEX_W-1:0]            popped_q;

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

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Keep the lane rules of the interface. Each pair is decided when it is written and committed in the next
  // cycle, so a pair that commits keeps to the free rows and one that does not may run past them.
  always_comb begin
    if (rst_n) begin
      assume (!in_valid[1] || in_valid[0]);
      assume (!out_pop[1] || out_pop[0]);
      assume ((out_pop & ~out_valid) == '0);
      if (decide) begin
        assume (COUNT_W'(in_valid[0]) + COUNT_W'(in_valid[1]) <= free);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_commit <= 1'b0;
    end else begin
      in_commit <= decide;
    end
  end

  // Count a pair as pushed when it is written to commit
  assign push[0] = in_valid[0] && decide && !flush;
  assign push[1] = in_valid[1] && decide && !flush;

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

  // Free entries match commits less pops, nothing shows that was not committed, and nothing is dropped
  always_comb begin
    if (rst_n) begin
      assert (INDEX_W'(DEPTH) - INDEX_W'(free) == pushed_q - popped_q);
      assert (free <= COUNT_W'(DEPTH));
      assert (!out_valid[0] || pushed_q != popped_q);
      assert (!out_valid[1] || pushed_q - popped_q > INDEX_W'(1));
      assert (!overflow);
    end
  end

endmodule
