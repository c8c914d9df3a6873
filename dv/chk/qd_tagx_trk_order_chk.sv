// Same-line order checker for qd_tagx_trk

module qd_tagx_trk_order_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
#(
    localparam int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [        1:0]               take,
    input logic [        1:0][TRK_ENTRY_W-1:0] lane_entry,
    input logic [ENTRIES-1:0]               valid_q,
    input logic [ENTRIES-1:0][ LADDR_W-1:0] laddr_q,
    input logic [ENTRIES-1:0]               free_now,
    input logic [ENTRIES-1:0]               look_req,
    input logic [ENTRIES-1:0]               issue_req,
    input logic [ENTRIES-1:0]               cmp_req
);

  longint unsigned               taken_count;
  longint unsigned               stamp       [ENTRIES];
  logic            [ENTRIES-1:0] active;
  logic            [ENTRIES-1:0] passed;

  // Number the requests in the order they are taken, lane 0 first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (take[lane]) begin
          stamp[lane_entry[lane]] <= taken_count + longint'(lane);
        end
      end
      taken_count <= taken_count + longint'(take[0]) + longint'(take[1]);
    end
  end

  // Find entries that act while an earlier entry on the same line is still held
  assign active = look_req | issue_req | cmp_req | free_now;

  always_comb begin
    passed = '0;
    for (int later = 0; later < ENTRIES; later++) begin
      if (active[later]) begin
        for (int earlier = 0; earlier < ENTRIES; earlier++) begin
          if (valid_q[earlier] && earlier != later && stamp[earlier] < stamp[later] &&
              laddr_q[earlier] == laddr_q[later]) begin
            passed[later] = 1'b1;
          end
        end
      end
    end
  end

  // A request never takes an entry that is still held
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_trk_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n) take[lane] |-> !valid_q[lane_entry[lane]]);
  end

  // A later request to a line does nothing while an earlier one is held
  a_trk_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) passed == '0);

endmodule

bind qd_tagx_trk qd_tagx_trk_order_chk u_qd_tagx_trk_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (take),
    .lane_entry(lane_entry),
    .valid_q   (valid_q),
    .laddr_q   (laddr_q),
    .free_now  (free_now),
    .look_req  (look_req),
    .issue_req (issue_req),
    .cmp_req   (cmp_req)
);
