// Order checker for qd_rqueue

module qd_rqueue_order_chk #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [        1:0]            in_valid,
    input logic [        1:0][WIDTH-1:0] in_data,
    input logic                          in_commit,
    input logic [        1:0]            out_valid,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            free
);

  logic        [      1:0]            accepted;
  logic        [      1:0]            written_valid_q;
  logic        [      1:0][WIDTH-1:0] written_q;
  logic        [      1:0][WIDTH-1:0] expected;
  int unsigned                        held;
  logic        [WIDTH-1:0]            model           [$];

  // Take the lanes that fit, as the queue does, so that a deliberate overflow keeps the model right
  assign accepted[0] = in_valid[0] && !flush && (free != '0);
  assign accepted[1] = in_valid[1] && accepted[0] && (free > COUNT_W'(1));

  // Keep the writes until the next cycle decides them. A commit appends them, and only then may they show.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      written_valid_q <= '0;
    end else if (flush) begin
      model.delete();
      written_valid_q <= '0;
    end else begin
      if (in_commit) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (written_valid_q[lane]) begin
            model.push_back(written_q[lane]);
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (out_pop[lane] && model.size() != 0) begin
          void'(model.pop_front());
        end
      end
      written_valid_q <= accepted;
      written_q <= in_data;
    end
  end

  // Count this cycle's commit into what may be popped
  always_comb begin
    int unsigned extra;
    extra = in_commit ? 32'(written_valid_q[0]) + 32'(written_valid_q[1]) : 0;
    held = model.size() + extra;
    expected[0] = (model.size() > 0) ? model[0] : written_q[0];
    expected[1] = (model.size() > 1) ? model[1] : ((model.size() == 1) ? written_q[0] : written_q[1]);
  end

  // Each pop returns the oldest entries, and the free count matches what is held after this cycle's commit
  a_rqueue_order0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop[0] |-> held > 0 && out_data[0] == expected[0]);

  a_rqueue_order1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop[1] |-> held > 1 && out_data[1] == expected[1]);

  a_rqueue_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(DEPTH) - int'(free) == int'(held));

  // Nothing shows before its commit, and what shows is the oldest
  a_rqueue_shown0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] |-> held > 0 && out_data[0] == expected[0]);

  a_rqueue_shown1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[1] |-> held > 1 && out_data[1] == expected[1]);

endmodule
