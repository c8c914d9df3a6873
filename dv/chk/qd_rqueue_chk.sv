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
    input logic                          in_commit,
    input logic [        1:0]            out_valid,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            free,
    input logic                          overflow
);

  // A test that overflows the queue on purpose runs with +qd_rqueue_overflow_ok
  logic overflow_ok;

  logic armed;
  logic [1:0] accepted;
  logic [1:0] accepted_q;
  logic dropped_q;
  logic step_ok_q;
  logic [COUNT_W+1:0] free_next_q;
  logic [COUNT_W+1:0] free_expected;

  initial overflow_ok = $test$plusargs("qd_rqueue_overflow_ok");

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Writes take the rows that the free count shows, lane 0 first
  assign accepted[0] = in_valid[0] && (free != '0);
  assign accepted[1] = in_valid[1] && accepted[0] && (free > COUNT_W'(1));

  // Remember last cycle's writes, which this cycle's commit counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q  <= '0;
      dropped_q   <= 1'b0;
      step_ok_q   <= 1'b0;
      free_next_q <= '0;
    end else begin
      accepted_q <= flush ? 2'b00 : accepted;
      dropped_q <= !flush && ((in_valid & ~accepted) != '0);
      step_ok_q <= !flush;
      free_next_q <= (COUNT_W + 2)'(free) + (COUNT_W + 2)'(out_pop[0]) + (COUNT_W + 2)'(out_pop[1]);
    end
  end

  // The free count takes this cycle's commit off
  assign free_expected = free_next_q - (in_commit ? ((COUNT_W + 2)'(accepted_q[0]) +
      (COUNT_W + 2)'(accepted_q[1])) : '0);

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

  // Credits: a committed write always found its row
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_commit && !flush && !overflow_ok |-> !dropped_q);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow || overflow_ok);

  // Occupancy
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free <= COUNT_W'(DEPTH));

  a_free_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_ok_q |-> (COUNT_W + 2)'(free) == free_expected);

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
