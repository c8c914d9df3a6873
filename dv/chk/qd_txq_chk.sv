// Checker for qd_txq

module qd_txq_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned IN_LANES = 2,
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
    input logic                          out_drop,
    input logic [COUNT_W-1:0]            count
);

  localparam int unsigned WIDE = COUNT_W + 2;

  logic            armed;
  logic            flush_late;
  logic [     1:0] pop_live;
  logic [WIDE-1:0] shown;
  logic [WIDE-1:0] count_next;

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

  // Pops after a flush take nothing, and the heads are shown behind the pops
  assign pop_live = flush_late ? 2'b00 : out_pop;
  assign shown = WIDE'(pop_live[0]) + WIDE'(pop_live[1]);
  assign count_next = WIDE'(count) + WIDE'(in_ready && in_valid[0]) + WIDE'(in_ready && in_valid[1]) -
      shown - WIDE'(out_drop);

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !in_ready && out_valid == '0);

  // Lane rules
  a_in_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid[1] |-> in_valid[0]);

  a_pop_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop[1] |-> out_pop[0]);

  a_out_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[1] |-> out_valid[0]);

  // A pop takes lanes shown valid in the cycle before
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (out_pop & ~$past(out_valid)) == '0);

  // A drop takes the head shown, behind at most one pop
  a_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_drop |-> out_valid[0] && !out_pop[1]);

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count <= COUNT_W'(DEPTH - IN_LANES));

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) WIDE'(count) >= shown);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == {WIDE'(count) > shown + WIDE'(1'b1), WIDE'(count) > shown});

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> WIDE'(count) == $past(count_next));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0 && out_valid == '0);

  // A head that is not taken stays, and the next one moves up behind a single take
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && !out_drop && !flush ##1 !out_pop[0] |-> out_valid[0] && out_data[0] == $past(
      out_data[0]
  ));

  a_next_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[1] && !out_drop && !flush ##1 out_pop == 2'b01 |-> out_valid[0] && out_data[0] == $past(
      out_data[1]
  ));

endmodule
