// Checker for qd_strm

module qd_strm_chk
  import qd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              st_in_ready,
    input logic              st_out_valid,
    input logic              st_out_ready,
    input logic [LINE_W-1:0] st_out_data,
    input logic              st_out_last,
    input logic [       6:0] st_out_bytes,
    input logic              abort_now,

    // Packer
    input logic      [FIT_VIEWS-1:0] st_pk_valid,
    input qd_txfit_t [FIT_VIEWS-1:0] st_pk_fit,
    input qd_txmsg_t [          1:0] st_pk_msg,
    input logic      [          1:0] pk_st_pop,
    input logic                      lsm_st_link_reset
);

  logic       armed;
  logic       link_reset_late;
  logic [1:0] pop_live;
  logic [1:0] head_valid;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !st_in_ready && !st_out_valid);

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) st_out_valid && !st_out_ready |=> st_out_valid && $stable(
      {st_out_data, st_out_last, st_out_bytes}
  ));

  // Counts: 64 inside a packet, 1 to 64 on a last beat, 0 only on the abort beat
  a_count_inner :
  assert property (@(posedge clk) disable iff (!rst_n) st_out_valid && !st_out_last |-> st_out_bytes == 7'd64);

  a_count_last :
  assert property (@(posedge clk) disable iff (!rst_n) st_out_valid && st_out_last && !abort_now |->
      st_out_bytes != '0 && st_out_bytes <= 7'd64);

  a_abort_beat :
  assert property (@(posedge clk) disable iff (!rst_n) abort_now |->
      st_out_valid && st_out_last && st_out_bytes == '0 && st_out_data == '0);

  // Follow the packer's heads: behind a pop of n lanes they are entries n and n + 1. A pop after a link reset
  // takes nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_late <= 1'b0;
    end else begin
      link_reset_late <= lsm_st_link_reset;
    end
  end

  assign pop_live   = link_reset_late ? 2'b00 : pk_st_pop;
  assign head_valid = pop_live[1] ? st_pk_valid[3:2] : pop_live[0] ? st_pk_valid[2:1] : st_pk_valid[1:0];

  // The stream refuses nothing, so the shown entries are the oldest ones
  for (genvar view = 1; view < FIT_VIEWS; view++) begin : g_view
    a_pk_views :
    assert property (@(posedge clk) disable iff (!rst_n) st_pk_valid[view] |-> st_pk_valid[view-1]);

    a_pk_fit :
    assert property (@(posedge clk) disable iff (!rst_n) st_pk_valid[view] |-> st_pk_fit[view] ==
    qd_txfit_t'{line: 1'b1, ext: 1'b0});
  end

  a_pop_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) pk_st_pop[1] |-> pk_st_pop[0]);

  // A pop takes heads shown in the cycle before, and a head not taken stays
  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) !lsm_st_link_reset ##1 1'b1 |-> (pk_st_pop & ~$past(
      head_valid
  )) == '0);

  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_pk_valid[0] && pop_live == '0 && !lsm_st_link_reset |=>
      st_pk_valid[0] && st_pk_fit[0] == $past(
      st_pk_fit[0]
  ) && st_pk_msg[0] == $past(
      st_pk_msg[0]
  ));

endmodule

bind qd_strm qd_strm_chk u_qd_strm_chk (.*);
