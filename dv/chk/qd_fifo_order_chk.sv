// Order checker for qd_fifo

module qd_fifo_order_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic                    push;
  logic                    pop;
  logic        [WIDTH-1:0] expected;
  int unsigned             held;
  logic        [WIDTH-1:0] model    [$];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Keep every accepted entry in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else if (flush) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(in_data);
      end
    end
  end

  always_comb begin
    held = model.size();
    expected = (held != 0) ? model[0] : '0;
  end

  // Each pop returns the oldest entry, and the count matches what is held
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held != 0 && out_data == expected);

  a_fifo_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(held));

endmodule
