// Checker for qd_txq

module qd_txq_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned FIT_W = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned IN_LANES = 2,
    parameter bit LATE_CHECK = 1'b0,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [        1:0]            in_valid,
    input logic                          in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the checker of a plain queue reads in_check
    input logic [        1:0]            in_check,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [        1:0]            late_refuse,
    input logic [        1:0]            late_patch_valid,
    input logic [        3:0]            out_valid,
    input logic [        3:0][FIT_W-1:0] out_fit,
    input logic [        1:0][WIDTH-1:0] out_data,
    input logic [        1:0]            out_pop,
    input logic [COUNT_W-1:0]            count,
    input logic [        3:0][      1:0] late_mark,
    input logic [        3:0][      1:0] wait_mark,
    input logic [        1:0]            check_mark
);

  localparam int unsigned WIDE = COUNT_W + 3;

  logic            armed;
  logic            flush_late;
  logic [     1:0] push;
  logic [     1:0] pop_live;
  logic [WIDE-1:0] popped;
  logic            drop;
  logic [WIDE-1:0] count_next;
  logic [     1:0] head_valid;
  logic            head_held;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_late <= 1'b0;
    end else begin
      flush_late <= flush;
    end
  end

  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && push[0];

  // Pops after a flush take nothing. Behind the pop the heads are the next two places, and a held entry there
  // that is not shown is refused and leaves with the pop.
  assign pop_live = flush_late ? 2'b00 : out_pop;
  assign popped = WIDE'(pop_live[0]) + WIDE'(pop_live[1]);
  assign head_valid = {out_valid[2'(popped+1)], out_valid[2'(popped)]};
  assign head_held = WIDE'(count) > popped;
  assign drop = head_held && !head_valid[0];
  assign count_next = WIDE'(count) + WIDE'(push[0]) + WIDE'(push[1]) - popped - WIDE'(drop);

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !in_ready && out_valid == '0);

  // Lane rules
  a_in_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid[1] |-> in_valid[0]);

  a_pop_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop[1] |-> out_pop[0]);

  // A pop takes the heads shown behind the pop of the cycle before, and none after a flush
  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) !flush ##1 1'b1 |-> (out_pop & ~$past(head_valid)) == '0);

  // A plain queue ignores in_check and late_pass, and would send an entry that its source refuses by a low pass flag
  if (!LATE_CHECK) begin : g_plain
    a_plain_no_check :
    assert property (@(posedge clk) in_check == '0);
  end

  // Late refusals and patches name lanes pushed in the cycle before
  for (genvar lane = 0; lane < 2; lane++) begin : g_late
    a_late_refuse_pushed :
    assert property (@(posedge clk) disable iff (!rst_n) late_refuse[lane] |-> $past(push[lane]));

    a_late_patch_pushed :
    assert property (@(posedge clk) disable iff (!rst_n) late_patch_valid[lane] |-> $past(push[lane]));
  end

  // Keep each view's wait flops equal to its late mark of a checked push
  for (genvar view = 0; view < 4; view++) begin : g_wait
    a_wait_mark :
    assert property (@(posedge clk) disable iff (!rst_n) wait_mark[view] == (late_mark[view] & check_mark));
  end

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count <= COUNT_W'(DEPTH - IN_LANES));

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) WIDE'(count) >= popped);

  for (genvar view = 0; view < 4; view++) begin : g_view
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[view] |-> 32'(count) > view);
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> WIDE'(count) == $past(count_next));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0 && out_valid == '0);

  // A shown entry that is not popped stays where it is, and the one behind a pop moves up to the head
  for (genvar view = 0; view < 4; view++) begin : g_stay
    a_view_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[0] && out_valid[view] && pop_live == '0 && !flush |=>
        out_valid[view] && out_fit[view] == $past(
        out_fit[view]
    ));

    if (view < 2) begin : g_data
      a_data_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[0] && out_valid[view] && pop_live == '0 && !flush |=>
          $past(
          late_patch_valid
      ) != '0 || out_data[view] == $past(
          out_data[view]
      ));
    end
  end

  a_next_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[1] && pop_live == 2'b01 && !flush |=> out_valid[0] && out_fit[0] == $past(
      out_fit[1]
  ));

  a_third_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[2] && pop_live == 2'b11 && !flush |=> out_valid[0] && out_fit[0] == $past(
      out_fit[2]
  ));

endmodule
