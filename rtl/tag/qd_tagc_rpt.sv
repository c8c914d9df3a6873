// Report queue of double errors

module qd_tagc_rpt
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reports of the banks in t5, lowest bank first
    input logic          [TC_BANKS-1:0] in_valid,
    input qd_tc_report_t [TC_BANKS-1:0] in_report,

    // Oldest report
    output logic          out_valid,
    input  logic          out_ready,
    output qd_tc_report_t out_report,

    // Hold new lookups and walker steps
    output logic hold
);

  localparam int unsigned DEPTH = TC_RPT_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  qd_tc_report_t [DEPTH-1:0] slot_q;
  logic          [PTR_W-1:0] head_q;
  logic          [PTR_W-1:0] tail_q;
  logic          [  PTR_W:0] count_q;
  logic          [  PTR_W:0] count_d;
  logic                      hold_q;

  // Place the reports of the cycle behind the tail in bank order
  logic          [PTR_W-1:0] place       [TC_BANKS];
  logic          [  PTR_W:0] added;

  always_comb begin
    added = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      place[b] = tail_q + PTR_W'(added);
      added    = added + (PTR_W + 1)'(in_valid[b]);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (in_valid[b]) slot_q[place[b]] <= in_report[b];
    end
  end

  // Send the oldest report when the reader takes it
  logic pop;

  assign pop     = count_q != '0 && out_ready;
  assign count_d = count_q + added - (PTR_W + 1)'(pop);

  // Hold from a flop, loaded with the count of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      hold_q  <= 1'b0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(added);
      count_q <= count_d;
      hold_q  <= count_d > (PTR_W + 1)'(TC_RPT_OPEN);
    end
  end

  assign out_valid  = count_q != '0;
  assign out_report = slot_q[head_q];
  assign hold       = hold_q;

endmodule
