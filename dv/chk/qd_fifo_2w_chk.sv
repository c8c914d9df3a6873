// Checker for qd_fifo_2w

module qd_fifo_2w_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [        1:0]            in_valid,
    input logic                          in_ready,
    input logic [        1:0]            out_valid,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            count
);

  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);

  logic armed;
  logic [COUNT_W+1:0] count_next;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  assign count_next = (COUNT_W + 2)'(count) +
      (COUNT_W + 2)'(in_ready && in_valid[0]) + (COUNT_W + 2)'(in_ready && in_valid[1]) -
      (COUNT_W + 2)'(out_pop[0]) - (COUNT_W + 2)'(out_pop[1]);

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !in_ready && out_valid == '0);

  // Lane rules
  a_in_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid[1] |-> in_valid[0]);

  a_pop_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop[1] |-> out_pop[0]);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (out_pop & ~out_valid) == '0);

  a_out_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[1] |-> out_valid[0]);

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count <= COUNT_W'(DEPTH - 2));

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == {count > COUNT_ONE, count != '0});

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> (COUNT_W + 2)'(count) == $past(
      count_next
  ));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0 && out_valid == '0);

  // Head holds until popped, and the next entry moves up on a single pop
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && !out_pop[0] && !flush |=> out_valid[0] && $stable(
      out_data[0]
  ));

  a_next_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[1] && out_pop == 2'b01 && !flush |=> out_valid[0] &&
      out_data[0] == $past(
      out_data[1]
  ));

endmodule
