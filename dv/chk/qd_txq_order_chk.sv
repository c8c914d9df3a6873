// Order checker for qd_txq

module qd_txq_order_chk #(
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
    input logic                          out_drop,
    input logic [COUNT_W-1:0]            count
);

  logic        [      1:0]            push;
  logic        [      1:0][WIDTH-1:0] expected;
  logic                               flush_late;
  int unsigned                        shown;
  int unsigned                        held;
  logic        [WIDTH-1:0]            model      [$];

  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && push[0];

  // Keep every accepted entry in order, lane 0 first, and take the pops a cycle after their take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      flush_late <= 1'b0;
    end else if (flush) begin
      model.delete();
      flush_late <= 1'b1;
    end else begin
      flush_late <= 1'b0;
      for (int unsigned n = 0; n < shown + 32'(out_drop); n++) begin
        if (model.size() != 0) void'(model.pop_front());
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane]) begin
          model.push_back(in_data[lane]);
        end
      end
    end
  end

  always_comb begin
    shown = flush_late ? 32'd0 : 32'(out_pop[0]) + 32'(out_pop[1]);
    held = unsigned'(model.size());
    expected[0] = (held > shown) ? model[shown] : '0;
    expected[1] = (held > shown + 1) ? model[shown+1] : '0;
  end

  // The heads shown are the oldest entries not yet taken, and the count is what is held before the pop
  a_txq_order0 :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[0] |-> held > shown && out_data[0] == expected[0]);

  a_txq_order1 :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[1] |-> held > shown + 1 && out_data[1] == expected[1]);

  a_txq_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(held));

endmodule
