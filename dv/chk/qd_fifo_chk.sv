// Checker for qd_fifo

module qd_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic armed;
  logic push;
  logic pop;
  logic [COUNT_W+1:0] count_next;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = (COUNT_W + 2)'(count) + (COUNT_W + 2)'(push) - (COUNT_W + 2)'(pop);

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !in_ready && !out_valid);

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> (COUNT_W + 2)'(count) == $past(
      count_next
  ));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0 && !out_valid);

  // Head holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

endmodule
