// Unpacker checker

module qd_rxup_chk
  import qd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lsm_up_valid_r1,
    input logic                  lsm_up_half1_r1,
    input logic                  rp_up_done_r3,
    input logic                  rp_up_accept_r3,
    input logic                  lsm_up_flush,
    input logic [POOLS-1:0][1:0] up_rx_valid,
    input logic [POOLS-1:0][1:0] up_rx_commit,
    input logic                  up_crd_ret_valid,
    input logic [POOLS-1:0]      up_crd_partial,
    input logic                  up_lsm_bad_encoding,
    input logic                  flit_valid_r3,
    input logic                  take_r3,
    input logic                  take_r4,
    input logic                  bad_hold,
    input logic [      2:0]      pend_cont
);

  localparam logic [POOLS-1:0] LINE_POOLS = (1 << POOL_C_WD) | (1 << POOL_C_DAT) |
      (1 << POOL_A_WD) | (1 << POOL_A_DAT) | (1 << POOL_S_DAT);

  logic       half0_seen;
  logic [4:0] flush_recent;
  logic [3:0] lines_r3;
  logic [3:0] lines_r4;

  // Track framing and recent flushes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half0_seen   <= 1'b0;
      flush_recent <= '0;
    end else begin
      if (lsm_up_valid_r1) begin
        half0_seen <= !lsm_up_half1_r1;
      end
      flush_recent <= {flush_recent[3:0], lsm_up_flush};
    end
  end

  // Count the lines that one flit commits
  always_comb begin
    lines_r3 = '0;
    lines_r4 = '0;
    for (int unsigned p = 0; p < POOLS; p++) begin
      if (LINE_POOLS[p]) begin
        if (take_r4) begin
          lines_r3 = lines_r3 + 4'(up_rx_commit[p][0]) + 4'(up_rx_commit[p][1]);
        end else begin
          lines_r4 = lines_r4 + 4'(up_rx_commit[p][0]) + 4'(up_rx_commit[p][1]);
        end
      end
    end
  end

  // Halves arrive framed, half 1 after its half 0
  half1_after_half0_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_up_valid_r1 && lsm_up_half1_r1 |-> half0_seen);

  // Every decoded flit meets its decision, and every decision finds a flit unless a flush cut
  // it, which takes up to five cycles back to its half 0
  flit_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid_r3 |-> rp_up_done_r3);

  decision_has_flit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_up_done_r3 && !lsm_up_flush && (flush_recent == '0) |-> flit_valid_r3);

  accept_with_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) rp_up_accept_r3 |-> rp_up_done_r3);

  // Commits of two flits never overlap
  commit_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_r3 |-> !take_r4);

  // Lane 1 only with lane 0, writes only for a decoded flit or in the second cycle of an accepted one, and a
  // commit only of the whole pair written in the cycle before, after an accept
  generate
    for (genvar p = 0; p < POOLS; p++) begin : g_pool
      lane_order_a :
      assert property (@(posedge clk) disable iff (!rst_n) up_rx_valid[p][1] |-> up_rx_valid[p][0]);

      commit_whole_pair_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        up_rx_commit[p] != '0 |-> up_rx_commit[p] == $past(
          up_rx_valid[p]
      ));
    end
  endgenerate

  write_in_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|up_rx_valid) |-> flit_valid_r3 || take_r4);

  commit_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|up_rx_commit) |-> $past(
      take_r3 || take_r4
  ));

  // A flit completes at most three lines
  lines_per_flit_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_r4 |=> lines_r4 + $past(
      lines_r3
  ) <= 4'd3);

  // A bad flit commits nothing, and nothing commits until the flush
  bad_commits_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_lsm_bad_encoding |-> !(|up_rx_commit) && !up_crd_ret_valid ##1 !(|up_rx_commit));

  hold_until_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) bad_hold && !lsm_up_flush |-> !take_r3);

  credit_with_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) up_crd_ret_valid |-> $past(rp_up_accept_r3));

  // At most one line is partly received, always of a line pool
  partial_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(up_crd_partial));

  partial_line_pool_a :
  assert property (@(posedge clk) disable iff (!rst_n) (up_crd_partial & ~LINE_POOLS) == '0);

  partial_matches_cont_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_cont != '0) == (up_crd_partial != '0));

  cont_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) pend_cont <= 3'd4);

  // Flush drops the partial line
  flush_clears_a :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_up_flush |=> up_crd_partial == '0);

  // Outputs are known out of reset
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {up_rx_valid, up_rx_commit, up_crd_ret_valid, up_crd_partial, up_lsm_bad_encoding}
  ));

  // Coverage
  straddle_c :
  cover property (@(posedge clk) disable iff (!rst_n) take_r3 && pend_cont == 3'd4);
  three_lines_c :
  cover property (@(posedge clk) disable iff (!rst_n) take_r4 ##1 lines_r4 + $past(
      lines_r3
  ) == 4'd3);
  bad_c :
  cover property (@(posedge clk) disable iff (!rst_n) up_lsm_bad_encoding);

endmodule

bind qd_rxup qd_rxup_chk u_qd_rxup_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lsm_up_valid_r1    (lsm_up_valid_r1),
    .lsm_up_half1_r1    (lsm_up_half1_r1),
    .rp_up_done_r3      (rp_up_done_r3),
    .rp_up_accept_r3    (rp_up_accept_r3),
    .lsm_up_flush       (lsm_up_flush),
    .up_rx_valid        (up_rx_valid),
    .up_rx_commit       (up_rx_commit),
    .up_crd_ret_valid   (up_crd_ret_valid),
    .up_crd_partial     (up_crd_partial),
    .up_lsm_bad_encoding(up_lsm_bad_encoding),
    .flit_valid_r3      (flit_valid_r3),
    .take_r3            (take_r3),
    .take_r4            (take_r4),
    .bad_hold           (bad_hold),
    .pend_cont          (pend_cont)
);
