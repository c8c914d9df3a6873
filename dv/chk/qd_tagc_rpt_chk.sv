// Checker for the report queue of double errors

module qd_tagc_rpt_chk
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic          [COUNT_W-1:0]   count_q,
    input logic          [COUNT_W-1:0]   added,
    input logic                          pop,
    input logic                          out_valid,
    input logic                          out_ready,
    input qd_tc_report_t                 out_report
);

  // The dispatch hold keeps the report queue from overflowing
  rpt_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(added) <= (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'(pop));

  // A report waits unchanged until the reader takes it
  rpt_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_report));

endmodule

bind qd_tagc_rpt qd_tagc_rpt_chk #(
    .DEPTH(DEPTH)
) u_qd_tagc_rpt_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count_q   (count_q),
    .added     (added),
    .pop       (pop),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_report(out_report)
);
