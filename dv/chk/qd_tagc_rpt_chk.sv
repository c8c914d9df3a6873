// Checker for the report queue of double errors

module qd_tagc_rpt_chk #(
    parameter int unsigned DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] added,
    input logic               pop
);

  // The dispatch hold keeps the report queue from overflowing
  rpt_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + added - COUNT_W'(pop) <= COUNT_W'(DEPTH));

endmodule

bind qd_tagc_rpt qd_tagc_rpt_chk #(
    .DEPTH(DEPTH)
) u_qd_tagc_rpt_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .count_q(count_q),
    .added  (added),
    .pop    (pop)
);
