// Order checker for qd_fifo_2w

module qd_fifo_2w_order_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [        1:0]            in_valid,
    input logic                          in_ready,
    input logic [        1:0][WIDTH-1:0] in_data,
    input logic [        1:0]            out_valid,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            count
);

  logic        [      1:0]            push;
  logic        [      1:0][WIDTH-1:0] expected;
  int unsigned                        held;
  logic        [WIDTH-1:0]            model    [$];

  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && push[0];

  // Keep every accepted entry in order, lane 0 first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else if (flush) begin
      model.delete();
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (out_pop[lane] && model.size() != 0) begin
          void'(model.pop_front());
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane]) begin
          model.push_back(in_data[lane]);
        end
      end
    end
  end

  always_comb begin
    held = model.size();
    expected[0] = (held > 0) ? model[0] : '0;
    expected[1] = (held > 1) ? model[1] : '0;
  end

  // Each pop returns the oldest entries, and the count matches what is held
  a_fifo_2w_order0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop[0] |-> held > 0 && out_data[0] == expected[0]);

  a_fifo_2w_order1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop[1] |-> held > 1 && out_data[1] == expected[1]);

  a_fifo_2w_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(held));

endmodule
