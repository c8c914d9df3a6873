// Formal harness for qd_tagx_trk

module qd_tagx_trk_fv
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              active,
    input qd_tag_cfg_t       cfg,
    input logic        [1:0] cp_tx_req_valid,
    input qd_creq_t    [1:0] cp_tx_req,
    input logic              mc_req_ready,
    input logic              tc_tx_look_ready,
    input logic        [1:0] tc_tx_done_valid,
    input qd_tdone_t   [1:0] tc_tx_done,
    input logic        [1:0] tc_tx_acc_valid,
    input logic        [1:0][TICKET_W-1:0] tc_tx_acc,
    input logic              rd_trk_room,
    input logic              trk_cmp_ready
);

  localparam int unsigned ENTRIES = TRK_ENTRIES;

  logic                                  tx_cp_req_ready;
  logic       [         1:0]             mc_req_valid;
  qd_creq_t   [         1:0]             mc_req;
  logic       [         1:0]             tx_tc_look_valid;
  qd_tlook_t  [         1:0]             tx_tc_look;
  logic       [         1:0]             trk_rd_reserve;
  logic       [         1:0]             trk_cmp_valid;
  qd_crsp_t   [         1:0]             trk_cmp;
  logic       [         1:0]             trk_rd_alloc_valid;
  logic       [         1:0][ CID_W-1:0] trk_rd_alloc_id;
  logic       [         1:0]             trk_rd_alloc_known;
  logic       [         1:0]             trk_rd_done_valid;
  logic       [         1:0][ CID_W-1:0] trk_rd_done_id;
  logic       [         1:0][ RES_W-1:0] trk_rd_done_res;
  logic       [         1:0][ATAG_W-1:0] trk_rd_done_atag;
  logic       [         1:0]             tx_flt_fault_valid;
  qd_fault_t  [         1:0]             tx_flt_fault;
  qd_tx_evt_t                            tx_flt_evt;

  logic       [         1:0]             take;
  logic       [         1:0]             lane_to_later;
  logic       [         1:0]             lane_behind;
  logic                                  earlier_pending;
  logic                                  later_picked;

  logic                                  started_q = 1'b0;
  logic       [TRK_ENTRY_W-1:0]          earlier_q;
  logic       [TRK_ENTRY_W-1:0]          later_q;
  logic                                  behind_q;
  logic       [TAG_TICKETS-1:0]          open_q;
  logic       [TAG_TICKETS-1:0]          accepted_q;
  logic       [TAG_TICKETS-1:0]          store_q;

  qd_tagx_trk u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .cfg               (cfg),
      .cp_tx_req_valid   (cp_tx_req_valid),
      .tx_cp_req_ready   (tx_cp_req_ready),
      .cp_tx_req         (cp_tx_req),
      .mc_req_valid      (mc_req_valid),
      .mc_req_ready      (mc_req_ready),
      .mc_req            (mc_req),
      .tx_tc_look_valid  (tx_tc_look_valid),
      .tc_tx_look_ready  (tc_tx_look_ready),
      .tx_tc_look        (tx_tc_look),
      .tc_tx_done_valid  (tc_tx_done_valid),
      .tc_tx_done        (tc_tx_done),
      .tc_tx_acc_valid   (tc_tx_acc_valid),
      .tc_tx_acc         (tc_tx_acc),
      .trk_rd_reserve    (trk_rd_reserve),
      .rd_trk_room       (rd_trk_room),
      .trk_cmp_valid     (trk_cmp_valid),
      .trk_cmp_ready     (trk_cmp_ready),
      .trk_cmp           (trk_cmp),
      .trk_rd_alloc_valid(trk_rd_alloc_valid),
      .trk_rd_alloc_id   (trk_rd_alloc_id),
      .trk_rd_alloc_known(trk_rd_alloc_known),
      .trk_rd_done_valid (trk_rd_done_valid),
      .trk_rd_done_id    (trk_rd_done_id),
      .trk_rd_done_res   (trk_rd_done_res),
      .trk_rd_done_atag  (trk_rd_done_atag),
      .tx_flt_fault_valid(tx_flt_fault_valid),
      .tx_flt_fault      (tx_flt_fault),
      .tx_flt_evt        (tx_flt_evt)
  );

  // Start in reset, and pick two entries at random. The earlier one is held when the later one
  // takes a request to the same line.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk) earlier_q <= earlier_q;

  always_ff @(posedge clk) later_q <= later_q;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (earlier_q != later_q);
  end

  // Follow the lookups that the tag cache has taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      accepted_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_acc_valid[lane]) begin
          accepted_q[tc_tx_acc[lane]] <= 1'b1;
        end
        if (tc_tx_done_valid[lane]) begin
          open_q[tc_tx_done[lane].ticket] <= 1'b0;
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tx_tc_look_valid[lane] && tc_tx_look_ready) begin
          open_q[tx_tc_look[lane].ticket]     <= 1'b1;
          accepted_q[tx_tc_look[lane].ticket] <= 1'b0;
          store_q[tx_tc_look[lane].ticket]    <= tx_tc_look[lane].store;
        end
      end
    end
  end

  // Keep the lane rule of the port. The tag cache answers only lookups that it has taken and not
  // yet answered, each once, and accepts only a waiting check or fetch, once.
  always_comb begin
    if (rst_n) begin
      assume (!cp_tx_req_valid[1] || cp_tx_req_valid[0]);
      assume (!tc_tx_acc_valid[1] || tc_tx_acc_valid[0]);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_done_valid[lane]) begin
          assume (open_q[tc_tx_done[lane].ticket]);
        end
        if (tc_tx_acc_valid[lane]) begin
          assume (open_q[tc_tx_acc[lane]] && !accepted_q[tc_tx_acc[lane]] && !store_q[tc_tx_acc[lane]]);
        end
      end
      if (tc_tx_done_valid == 2'b11) begin
        assume (tc_tx_done[0].ticket != tc_tx_done[1].ticket);
      end
      if (tc_tx_acc_valid == 2'b11) begin
        assume (tc_tx_acc[0] != tc_tx_acc[1]);
      end
    end
  end

  // Find the later entry's allocation behind a pending earlier one on the same line
  assign take = u_dut.take;
  assign earlier_pending = u_dut.valid_q[earlier_q] && !u_dut.free_now[earlier_q];

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign lane_to_later[lane] = take[lane] && (u_dut.lane_entry[lane] == later_q);
    assign lane_behind[lane] = lane_to_later[lane] &&
        ((earlier_pending && u_dut.laddr_q[earlier_q] == cp_tx_req[lane].laddr) ||
         (lane == 1 && take[0] && u_dut.lane_entry[0] == earlier_q &&
          cp_tx_req[0].laddr == cp_tx_req[1].laddr));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q <= 1'b0;
    end else if (lane_behind != '0) begin
      behind_q <= 1'b1;
    end else if (u_dut.free_now[earlier_q]) begin
      behind_q <= 1'b0;
    end
  end

  assign later_picked = u_dut.look_req[later_q] || u_dut.issue_req[later_q] ||
      u_dut.cmp_req[later_q] || u_dut.free_now[later_q];

  always_comb begin
    if (rst_n && started_q) begin
      // A request never takes an entry that is still held
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (take[lane]) begin
          assert (!u_dut.valid_q[u_dut.lane_entry[lane]]);
        end
      end
      if (take == 2'b11) begin
        assert (u_dut.lane_entry[0] != u_dut.lane_entry[1]);
      end

      // A lookup never takes a ticket that is still out
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (u_dut.tick_take[bank]) begin
          assert (u_dut.u_res.tick_free_q[u_dut.tick_cand_q[bank]] && !open_q[u_dut.tick_cand_q[bank]]);
        end
      end
      if (u_dut.tick_take == 2'b11) begin
        assert (u_dut.tick_cand_q[0] != u_dut.tick_cand_q[1]);
      end

      // A later request to a line does nothing while an earlier one is held
      if (behind_q) begin
        assert (!later_picked);
      end
    end
  end

endmodule
