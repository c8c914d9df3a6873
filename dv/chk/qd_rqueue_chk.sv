// Checker for qd_rqueue

module qd_rqueue_chk #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [        1:0]            in_valid,
    input logic [        1:0]            out_valid,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            free,
    input logic                          overflow
);

  // A test that overflows the queue on purpose runs with +qd_rqueue_overflow_ok
  logic overflow_ok;
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);

  logic armed;
  logic [1:0] accepted;
  logic [COUNT_W+1:0] free_next;

  initial overflow_ok = $test$plusargs("qd_rqueue_overflow_ok");

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  assign accepted[0] = in_valid[0] && (free != '0);
  assign accepted[1] = in_valid[1] && accepted[0] && (free > COUNT_ONE);
  assign free_next = (COUNT_W + 2)'(free) - (COUNT_W + 2)'(accepted[0]) -
      (COUNT_W + 2)'(accepted[1]) + (COUNT_W + 2)'(out_pop[0]) + (COUNT_W + 2)'(out_pop[1]);

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> out_valid == '0);

  // Lane rules
  a_in_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid[1] |-> in_valid[0]);

  a_pop_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop[1] |-> out_pop[0]);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (out_pop & ~out_valid) == '0);

  a_out_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[1] |-> out_valid[0]);

  // Credits: the sender never pushes without room
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && !overflow_ok |-> accepted == in_valid);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow || overflow_ok);

  // Occupancy
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free <= COUNT_W'(DEPTH));

  a_free_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> (COUNT_W + 2)'(free) == $past(
      free_next
  ));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> free == COUNT_W'(DEPTH) && out_valid == '0);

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
