// Checker for qd_tagx

`define QD_TAGX_TWO_LANE(NAME, VALID, READY, PAYLOAD) \
  NAME``_lanes_a : assert property (@(posedge clk) disable iff (!rst_n) home && VALID[1] |-> VALID[0]); \
  NAME``_hold_a : assert property (@(posedge clk) disable iff (!rst_n) \
    home && VALID[0] && !READY |=> VALID[0] && $stable(PAYLOAD[0])); \
  NAME``_hold1_a : assert property (@(posedge clk) disable iff (!rst_n) \
    home && VALID[1] && !READY |=> VALID[1] && $stable(PAYLOAD[1]));

module qd_tagx_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            role,
    input logic      [1:0] cp_tx_req_valid,
    input logic            tx_cp_req_ready,
    input qd_creq_t  [1:0] cp_tx_req,
    input logic      [1:0] tx_cp_cmp_valid,
    input logic            cp_tx_cmp_ready,
    input qd_crsp_t  [1:0] tx_cp_cmp,
    input logic      [1:0] tx_cp_rdat_valid,
    input logic            cp_tx_rdat_ready,
    input qd_cdat_t  [1:0] tx_cp_rdat,
    input logic      [1:0] tx_cp_rdat_pass,
    input logic      [1:0] tx_cp_rdat_zero,
    input qd_status_e [1:0] tx_cp_rdat_status,
    input logic      [1:0] mc_req_valid,
    input logic            mc_req_ready,
    input qd_creq_t  [1:0] mc_req,
    input logic      [1:0] mc_cmp_valid,
    input logic            mc_cmp_ready,
    input qd_crsp_t  [1:0] mc_cmp,
    input logic      [1:0] mc_rdat_valid,
    input logic            mc_rdat_ready,
    input qd_cdat_t  [1:0] mc_rdat,
    input logic      [1:0] tx_tc_look_valid,
    input logic            tc_tx_look_ready,
    input qd_tlook_t [1:0] tx_tc_look,
    input logic      [1:0] tc_tx_done_valid,
    input qd_tdone_t [1:0] tc_tx_done,
    input logic      [1:0] tc_tx_acc_valid,
    input logic      [1:0][TICKET_W-1:0] tc_tx_acc,
    input logic      [1:0] tx_flt_fault_valid,

    // Read data shown straight from mc_rdat
    input logic            rdat_direct,

    // Tracker state
    input logic [TRK_ENTRIES-1:0]               trk_valid,
    input logic [TRK_ENTRIES-1:0]               trk_freed,
    input logic [TRK_ENTRIES-1:0]               trk_wait,
    input logic [TRK_ENTRIES-1:0][TRK_ENTRY_W-1:0] trk_pred,
    input logic [TRK_ENTRIES-1:0][ LADDR_W-1:0] trk_laddr,
    input logic [TRK_ENTRIES-1:0]               trk_need_look,
    input logic [TRK_ENTRIES-1:0]               trk_look_sent,
    input logic [TRK_ENTRIES-1:0]               trk_look_done,
    input logic [TRK_ENTRIES-1:0]               trk_need_mem,
    input logic [TRK_ENTRIES-1:0]               trk_need_cmp,
    input logic [TRK_ENTRIES-1:0]               trk_taken_now,
    input logic [TRK_ENTRIES-1:0]               trk_free_now
);

  localparam int unsigned COUNT_W = $clog2(TRK_ENTRIES + 1);

  logic                                armed;
  logic                                home;
  logic [    COUNT_W-1:0]              held_q;
  logic [    COUNT_W-1:0]              valid_count;
  logic [    COUNT_W-1:0]              free_count;
  logic [            1:0]              req_take;
  logic [            1:0]              cmp_take;
  logic [            1:0]              rdat_take;
  logic [            1:0]              rdat_take_q;
  logic [      1:0][CID_W-1:0]         rdat_id_q;
  logic [            1:0]              rdat_done;
  logic [            1:0]              look_take;
  logic [            1:0]              mc_take;
  logic                                heads_clash;
  logic                                chain_broken;
  logic [TAG_TICKETS-1:0]              look_open_q;
  logic [TAG_TICKETS-1:0]              look_acc_q;
  logic [TAG_TICKETS-1:0]              look_store_q;
  logic [            1:0]              live_q;
  logic [TAG_TICKETS-1:0][LADDR_W-1:0] look_key_q;
  logic [      C_IDS-1:0]              open_q;
  logic [      C_IDS-1:0]              at_mc_q;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Test the role in each antecedent, to keep disable iff to the reset
  assign home = (role == ROLE_HOME);
  assign req_take = cp_tx_req_valid & {2{tx_cp_req_ready}};
  assign cmp_take = tx_cp_cmp_valid & {2{cp_tx_cmp_ready}};
  assign rdat_take = tx_cp_rdat_valid & {2{cp_tx_rdat_ready}};
  assign look_take = tx_tc_look_valid & {2{tc_tx_look_ready}};
  assign mc_take = mc_req_valid & {2{mc_req_ready}};

  // Nothing is taken or offered in reset, nor by the host
  reset_idle_a :
  assert property (@(posedge clk) armed && !rst_n |->
      !tx_cp_req_ready && !mc_cmp_ready && !mc_rdat_ready && mc_req_valid == '0 &&
      tx_tc_look_valid == '0 && tx_cp_cmp_valid == '0 && tx_cp_rdat_valid == '0 && tx_flt_fault_valid == '0);

  host_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !home |->
      !tx_cp_req_ready && !mc_cmp_ready && !mc_rdat_ready && mc_req_valid == '0 && tx_tc_look_valid == '0);

  // Read data is taken in every cycle once the home is out of reset, because every read has its
  // line reserved before it is issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (live_q != 2'd3) begin
      live_q <= live_q + 2'd1;
    end
  end

  rdat_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && live_q == 2'd3 |-> mc_rdat_ready);

  // Two-lane handshakes, checked at the home only, where the ports are live
  `QD_TAGX_TWO_LANE(req, cp_tx_req_valid, tx_cp_req_ready, cp_tx_req)
  `QD_TAGX_TWO_LANE(cmp, tx_cp_cmp_valid, cp_tx_cmp_ready, tx_cp_cmp)
  // A read line shown straight from mc_rdat and not taken waits in the skid register and is shown
  // again only once its result is known, so the hold applies to the buffer's own lines
  rdat_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && tx_cp_rdat_valid[1] |-> tx_cp_rdat_valid[0]);

  rdat_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    home && tx_cp_rdat_valid[0] && !cp_tx_rdat_ready && !rdat_direct |=>
      tx_cp_rdat_valid[0] && $stable(tx_cp_rdat[0]));

  rdat_hold1_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    home && tx_cp_rdat_valid[1] && !cp_tx_rdat_ready && !rdat_direct |=>
      tx_cp_rdat_valid[1] && $stable(tx_cp_rdat[1]));

  // A line taken on lane 1 never passes a refused lane 0, and zero data comes with a failed status
  rdat_pass_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    home && rdat_take_q == 2'b11 && tx_cp_rdat_pass[1] |-> tx_cp_rdat_pass[0]);

  for (genvar lane = 0; lane < 2; lane++) begin : g_zero
    rdat_zero_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      home && rdat_take_q[lane] && tx_cp_rdat_zero[lane] |-> tx_cp_rdat_status[lane] != ST_OK);
  end
  `QD_TAGX_TWO_LANE(mc_req, mc_req_valid, mc_req_ready, mc_req)
  `QD_TAGX_TWO_LANE(mc_cmp, mc_cmp_valid, mc_cmp_ready, mc_cmp)
  `QD_TAGX_TWO_LANE(mc_rdat, mc_rdat_valid, mc_rdat_ready, mc_rdat)
  `QD_TAGX_TWO_LANE(look, tx_tc_look_valid, tc_tx_look_ready, tx_tc_look)

  fault_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && tx_flt_fault_valid[1] |-> tx_flt_fault_valid[0]);

  // The memory controller sees data fields only
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    mc_tags_zero_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && mc_req_valid[lane] |->
        mc_req[lane].ptag == '0 && mc_req[lane].tagop == TAGOP_NONE && mc_req[lane].gmask == '0 &&
        mc_req[lane].atag == '0);
  end

  // Every taken request holds exactly one entry until it is freed
  always_comb begin
    valid_count = '0;
    free_count  = '0;
    for (int unsigned e = 0; e < TRK_ENTRIES; e++) begin
      valid_count = valid_count + COUNT_W'(trk_valid[e]);
      free_count  = free_count + COUNT_W'(trk_free_now[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(req_take[0]) + COUNT_W'(req_take[1]) - free_count;
    end
  end

  entry_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) home |-> valid_count == held_q);

  // An entry is freed in the cycle its last duty ends, and never before
  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_entry
    entry_duty_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && trk_valid[e] && !trk_free_now[e] |->
        trk_need_mem[e] || trk_need_cmp[e] || (trk_need_look[e] && !trk_look_done[e]));

    free_done_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && trk_free_now[e] |->
        (!trk_need_look[e] || trk_look_done[e]) && (!trk_need_mem[e] || trk_taken_now[e]));

    // A read goes to the memory controller only after its lookup has been sent
    mc_after_look_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && trk_taken_now[e] |->
        !trk_need_look[e] || trk_look_sent[e]);
  end

  // Same-line order: one head a line, and every waiting entry waits on a live entry of its line
  // or on one freed in the cycle before
  always_comb begin
    heads_clash  = 1'b0;
    chain_broken = 1'b0;
    for (int unsigned a = 0; a < TRK_ENTRIES; a++) begin
      if (trk_valid[a] && trk_wait[a] &&
          (!(trk_valid[trk_pred[a]] || trk_freed[trk_pred[a]]) || trk_laddr[trk_pred[a]] != trk_laddr[a] || trk_pred[a] == TRK_ENTRY_W'(a))) begin
        chain_broken = 1'b1;
      end
      for (int unsigned b = a + 1; b < TRK_ENTRIES; b++) begin
        if (trk_valid[a] && trk_valid[b] && !trk_wait[a] && !trk_wait[b] && trk_laddr[a] == trk_laddr[b]) begin
          heads_clash = 1'b1;
        end
      end
    end
  end

  one_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) home |-> !heads_clash);

  chain_a :
  assert property (@(posedge clk) disable iff (!rst_n) home |-> !chain_broken);

  // No lookup of a line while one of it is neither accepted nor answered, and every ticket is
  // accepted at most once and answered once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_open_q <= '0;
      look_acc_q  <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_acc_valid[lane]) begin
          look_acc_q[tc_tx_acc[lane]] <= 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_done_valid[lane]) begin
          look_open_q[tc_tx_done[lane].ticket] <= 1'b0;
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (look_take[lane]) begin
          look_open_q[tx_tc_look[lane].ticket]  <= 1'b1;
          look_acc_q[tx_tc_look[lane].ticket]   <= 1'b0;
          look_store_q[tx_tc_look[lane].ticket] <= tx_tc_look[lane].store;
          look_key_q[tx_tc_look[lane].ticket]   <= {tx_tc_look[lane].tline, tx_tc_look[lane].chunk};
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_look
    logic line_open;

    always_comb begin
      line_open = 1'b0;
      for (int unsigned t = 0; t < TAG_TICKETS; t++) begin
        if (look_open_q[t] && !look_acc_q[t] &&
            look_key_q[t] == {tx_tc_look[lane].tline, tx_tc_look[lane].chunk}) begin
          line_open = 1'b1;
        end
      end
    end

    look_one_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && look_take[lane] |->
        !line_open && !look_open_q[tx_tc_look[lane].ticket]);

    done_open_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && tc_tx_done_valid[lane] |->
        look_open_q[tc_tx_done[lane].ticket]);

    // The tag cache accepts only a waiting check or fetch, once
    acc_open_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && tc_tx_acc_valid[lane] |->
        look_open_q[tc_tx_acc[lane]] && !look_acc_q[tc_tx_acc[lane]] && !look_store_q[tc_tx_acc[lane]]);
  end

  acc_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && tc_tx_acc_valid[1] |-> tc_tx_acc_valid[0]);

  acc_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && tc_tx_acc_valid == 2'b11 |->
      tc_tx_acc[0] != tc_tx_acc[1]);

  look_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && look_take == 2'b11 |->
      {tx_tc_look[0].tline, tx_tc_look[0].chunk} != {tx_tc_look[1].tline, tx_tc_look[1].chunk});

  // Every request reaches the memory controller at most once and completes exactly once. A read
  // line completes when its pass flag is seen, a cycle after it was taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_take_q <= '0;
    end else begin
      rdat_take_q <= rdat_take;
    end
  end

  always_ff @(posedge clk) begin
    rdat_id_q[0] <= tx_cp_rdat[0].id;
    rdat_id_q[1] <= tx_cp_rdat[1].id;
  end

  assign rdat_done = rdat_take_q & tx_cp_rdat_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      at_mc_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (cmp_take[lane]) begin
          open_q[tx_cp_cmp[lane].id]  <= 1'b0;
          at_mc_q[tx_cp_cmp[lane].id] <= 1'b0;
        end
        if (rdat_done[lane]) begin
          open_q[rdat_id_q[lane]]  <= 1'b0;
          at_mc_q[rdat_id_q[lane]] <= 1'b0;
        end
        if (mc_take[lane]) begin
          at_mc_q[mc_req[lane].id] <= 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (req_take[lane]) begin
          open_q[cp_tx_req[lane].id] <= 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_once
    req_new_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && req_take[lane] |-> !open_q[cp_tx_req[lane].id]);

    mc_once_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && mc_take[lane] |->
        open_q[mc_req[lane].id] && !at_mc_q[mc_req[lane].id]);

    cmp_once_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && cmp_take[lane] |-> open_q[tx_cp_cmp[lane].id]);

    rdat_once_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && rdat_take[lane] |-> open_q[tx_cp_rdat[lane].id]);
  end

  cmp_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && cmp_take == 2'b11 |->
      tx_cp_cmp[0].id != tx_cp_cmp[1].id);

  rdat_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) home && rdat_take == 2'b11 |->
      tx_cp_rdat[0].id != tx_cp_rdat[1].id);

  // A line taken again is never the one taken in the cycle before, whose outcome is not yet seen
  for (genvar lane = 0; lane < 2; lane++) begin : g_again
    rdat_again_a :
    assert property (@(posedge clk) disable iff (!rst_n) home && rdat_take[lane] |->
        !(rdat_take_q[0] && rdat_id_q[0] == tx_cp_rdat[lane].id) &&
        !(rdat_take_q[1] && rdat_id_q[1] == tx_cp_rdat[lane].id));
  end

endmodule

bind qd_tagx qd_tagx_chk u_qd_tagx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .role              (role),
    .cp_tx_req_valid   (cp_tx_req_valid),
    .tx_cp_req_ready   (tx_cp_req_ready),
    .cp_tx_req         (cp_tx_req),
    .tx_cp_cmp_valid   (tx_cp_cmp_valid),
    .cp_tx_cmp_ready   (cp_tx_cmp_ready),
    .tx_cp_cmp         (tx_cp_cmp),
    .tx_cp_rdat_valid  (tx_cp_rdat_valid),
    .cp_tx_rdat_ready  (cp_tx_rdat_ready),
    .tx_cp_rdat        (tx_cp_rdat),
    .tx_cp_rdat_pass   (tx_cp_rdat_pass),
    .tx_cp_rdat_zero   (tx_cp_rdat_zero),
    .tx_cp_rdat_status (tx_cp_rdat_status),
    .mc_req_valid      (mc_req_valid),
    .mc_req_ready      (mc_req_ready),
    .mc_req            (mc_req),
    .mc_cmp_valid      (mc_cmp_valid),
    .mc_cmp_ready      (mc_cmp_ready),
    .mc_cmp            (mc_cmp),
    .mc_rdat_valid     (mc_rdat_valid),
    .mc_rdat_ready     (mc_rdat_ready),
    .mc_rdat           (mc_rdat),
    .tx_tc_look_valid  (tx_tc_look_valid),
    .tc_tx_look_ready  (tc_tx_look_ready),
    .tx_tc_look        (tx_tc_look),
    .tc_tx_done_valid  (tc_tx_done_valid),
    .tc_tx_done        (tc_tx_done),
    .tc_tx_acc_valid   (tc_tx_acc_valid),
    .tc_tx_acc         (tc_tx_acc),
    .tx_flt_fault_valid(tx_flt_fault_valid),
    .rdat_direct       (u_rdat.direct),
    .trk_valid         (u_trk.valid_q),
    .trk_freed         (u_trk.freed_q),
    .trk_wait          (u_trk.wait_q),
    .trk_pred          (u_trk.pred_q),
    .trk_laddr         (u_trk.laddr_q),
    .trk_need_look     (u_trk.need_look_q),
    .trk_look_sent     (u_trk.look_sent_q),
    .trk_look_done     (u_trk.look_done_q),
    .trk_need_mem      (u_trk.need_mem_q),
    .trk_need_cmp      (u_trk.need_cmp_q),
    .trk_taken_now     (u_trk.taken_now),
    .trk_free_now      (u_trk.free_now)
);
