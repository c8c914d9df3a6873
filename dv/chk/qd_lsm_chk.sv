// Link state machine checks

module qd_lsm_chk
  import qd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY
    input logic [HALF_W-1:0] phy_tx_data,
    input logic              phy_tx_valid,
    input logic              phy_link_up,
    input logic              phy_retrain_req,
    input logic              phy_retrain_ack,
    input logic              lsm_tx_adv,
    input logic              cc_lsm_valid_s5,
    input logic              cc_lsm_half1_s5,
    input logic [HALF_W-1:0] cc_lsm_data_s5,
    input logic              lsm_rx_valid_r1,
    input logic              lsm_rx_half1_r1,
    input logic              fr_st_link_up,
    input logic              fr_st_width_x8,
    input qd_ls_evt_t        lsm_flt_evt,

    // Sideband
    input logic       [SB_W-1:0] sb_tx_msg,
    input logic                  sb_tx_valid,
    input logic                  sb_tx_ready,
    input logic                  st_sb_tx_valid,
    input qd_sb_msg_t            st_sb_tx_msg,
    input logic                  sb_st_tx_ready,

    // Other units
    input logic lsm_rp_active,
    input logic lsm_rp_flush,
    input logic lsm_rp_sync_valid,
    input logic lsm_rp_ack_hold,
    input logic lsm_crd_snap,
    input logic lsm_crd_load_valid,
    input logic lsm_crd_clear,
    input logic lsm_up_flush,
    input logic lsm_pk_flush,
    input logic lsm_cp_active,
    input logic lsm_cp_link_reset,

    // State
    input qd_lstate_e               state_q,
    input logic       [EPOCH_W-1:0] epoch_q,
    input logic       [  POOLS-1:0] loaded_q,
    input logic                     done_sent_q,
    input logic                     done_rcvd_q
);

  localparam int unsigned ORDER_DRAINED = 1;
  localparam int unsigned ORDER_INIT = 2;
  localparam int unsigned ORDER_DONE = ORDER_INIT + POOLS;

  int unsigned               failures = 0;

  logic                      push;
  logic                      drained_of_drain;
  logic                      push_round;
  qd_sb_crd_t                push_crd;
  logic                      round_new;
  qd_lstate_e                state_last_q;
  logic        [EPOCH_W-1:0] epoch_last_q;
  int unsigned               order_now;
  int unsigned               order_q;
  logic                      snapped_q;
  logic                      synced_q;
  logic                      tx_have_q;
  logic                      tx_half1_q;
  logic                      rx_have_q;
  logic                      rx_half1_q;
  logic                      down_seen_q;
  logic                      tx_nak_beat_q;
  logic                      tx_nak_out;
  logic                      flush_q;
  logic                      lsm_tx_adv_q;
  logic        [        1:0] flush_rise_adv_q;

  assign push = st_sb_tx_valid && sb_st_tx_ready;
  assign push_crd = qd_sb_crd_t'(st_sb_tx_msg.payload);
  // A DRAINED that reports a drain is not part of a round. The low-power unit queues it a cycle or more before
  // the push and drops it in the first cycle outside the drain, so it is classified by the state of the cycle
  // before the push. One queued in the cycle in which the drain is abandoned is pushed in the active state.
  assign drained_of_drain = state_last_q == LS_LP_DRAIN && state_q inside {LS_LP_DRAIN, LS_ACTIVE};
  assign push_round = push &&
      st_sb_tx_msg.mtype inside {SB_SEQ_SYNC, SB_DRAINED, SB_CRD_INIT, SB_CRD_DONE} &&
      !(st_sb_tx_msg.mtype == SB_DRAINED && drained_of_drain);

  // A round begins in the first cycle of a new epoch or of resynchronization
  assign round_new = state_q == LS_LRESET || epoch_q != epoch_last_q ||
      (state_q == LS_RESYNC && state_last_q != LS_RESYNC);
  assign order_now = round_new ? 0 : order_q;

  // Track the messages of the current round, the last halves sent and received, and a fall of the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last_q <= LS_RESET;
      epoch_last_q <= '0;
      order_q    <= 0;
      snapped_q  <= 1'b0;
      synced_q   <= 1'b0;
      tx_have_q  <= 1'b0;
      tx_half1_q <= 1'b0;
      rx_have_q  <= 1'b0;
      rx_half1_q <= 1'b0;
      down_seen_q <= 1'b0;
    end else begin
      state_last_q <= state_q;
      epoch_last_q <= epoch_q;
      order_q <= order_now;
      snapped_q <= snapped_q && !round_new;
      synced_q <= synced_q && !round_new;
      if (push_round) begin
        order_q <= order_now + 1;
      end
      if (lsm_crd_snap) begin
        snapped_q <= 1'b1;
      end
      if (lsm_rp_sync_valid) begin
        synced_q <= 1'b1;
      end
      if (!phy_link_up) begin
        down_seen_q <= 1'b1;
      end

      if (!fr_st_link_up) begin
        tx_have_q <= 1'b0;
        rx_have_q <= 1'b0;
      end else begin
        if (phy_tx_valid && lsm_tx_adv) begin
          tx_have_q  <= 1'b1;
          tx_half1_q <= cc_lsm_half1_s5;
        end
        if (lsm_rx_valid_r1) begin
          rx_have_q  <= 1'b1;
          rx_half1_q <= lsm_rx_half1_r1;
        end
      end
    end
  end

  // Handshakes
  a_sb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sb_tx_valid && !sb_tx_ready |=> sb_tx_valid && $stable(
      sb_tx_msg
  ))
  else begin
    failures++;
    $error("sideband message changed before it was taken");
  end

  a_retrain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_retrain_req && !phy_retrain_ack |=> phy_retrain_req)
  else begin
    failures++;
    $error("retrain request dropped before its acknowledge");
  end

  // The request is registered, so the link can fall in the cycle between the decision and the request
  a_retrain_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(phy_retrain_req) |-> $past(fr_st_link_up))
  else begin
    failures++;
    $error("retrain requested while the link was down");
  end

  // Transmit framing
  a_tx_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_tx_valid |-> fr_st_link_up && cc_lsm_valid_s5)
  else begin
    failures++;
    $error("half sent while the link is down or the pipeline is idle");
  end

  a_tx_x16 :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_st_link_up && !fr_st_width_x8 |-> lsm_tx_adv && phy_tx_data == cc_lsm_data_s5)
  else begin
    failures++;
    $error("x16 transmit does not pass the CRC stage through");
  end

  a_tx_x8_adv :
  assert property (@(posedge clk) disable iff (!rst_n) fr_st_link_up && fr_st_width_x8 && $past(
      fr_st_link_up
  ) |-> lsm_tx_adv != $past(
      lsm_tx_adv
  ))
  else begin
    failures++;
    $error("x8 transmit does not advance every other cycle");
  end

  a_tx_x8_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_st_link_up && fr_st_width_x8 |->
      phy_tx_data == {{(HALF_W / 2) {1'b0}}, lsm_tx_adv ? cc_lsm_data_s5[HALF_W-1:HALF_W/2] :
                                                          cc_lsm_data_s5[HALF_W/2-1:0]})
  else begin
    failures++;
    $error("x8 beat does not carry the right part of the half");
  end

  a_tx_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_tx_valid && lsm_tx_adv |-> (tx_have_q ? cc_lsm_half1_s5 != tx_half1_q : !cc_lsm_half1_s5))
  else begin
    failures++;
    $error("transmitted halves do not alternate from half 0");
  end

  // Count every NAK that leaves on the wire, and nothing else: the NAK bit of a half 0 whose last beat goes to
  // the PHY while its link is up. The half is told from the wire's own order of halves since link-up, and at x8
  // the NAK bit travels in the first beat. The first beat is sampled in every first-beat slot, sent or not, so
  // that a second beat sent without its first one never carries an older NAK.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_nak_beat_q <= 1'b0;
    end else if (!lsm_tx_adv) begin
      tx_nak_beat_q <= phy_tx_valid && phy_tx_data[HDR_NAK_BIT];
    end
  end

  assign tx_nak_out = phy_tx_valid && lsm_tx_adv && phy_link_up && !(tx_have_q && !tx_half1_q) &&
      (fr_st_width_x8 ? tx_nak_beat_q : phy_tx_data[HDR_NAK_BIT]);

  // Note the advances in the first cycle of a flush for the cover point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q          <= 1'b1;
      lsm_tx_adv_q     <= 1'b0;
      flush_rise_adv_q <= '0;
    end else begin
      flush_q          <= lsm_rp_flush;
      lsm_tx_adv_q     <= lsm_tx_adv;
      flush_rise_adv_q <= {flush_rise_adv_q[0], lsm_rp_flush && !flush_q && lsm_tx_adv};
    end
  end

  a_nak_counted :
  assert property (@(posedge clk) disable iff (!rst_n) tx_nak_out |=> lsm_flt_evt.nak_sent)
  else begin
    failures++;
    $error("a NAK left on the wire and was not counted");
  end

  a_nak_count_sent :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_flt_evt.nak_sent |-> $past(tx_nak_out))
  else begin
    failures++;
    $error("a NAK was counted that did not leave on the wire");
  end

  // A link that is up when reset ends has no known flit boundary, so no half may cross it until the link has
  // fallen once
  a_framed_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_valid || lsm_rx_valid_r1 |-> down_seen_q)
  else begin
    failures++;
    $error("half sent or received before the link fell once out of reset");
  end

  // Receive framing
  a_rx_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_rx_valid_r1 |-> (rx_have_q ? lsm_rx_half1_r1 != rx_half1_q : !lsm_rx_half1_r1))
  else begin
    failures++;
    $error("received halves do not alternate from half 0");
  end

  // Link control outputs
  a_active_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_rp_active == lsm_cp_active && !(lsm_rp_active && lsm_rp_flush))
  else begin
    failures++;
    $error("active flags disagree or the link is active while flushing");
  end

  a_flush_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_up_flush == lsm_rp_flush && lsm_pk_flush == lsm_rp_flush && lsm_crd_clear == lsm_rp_flush)
  else begin
    failures++;
    $error("flush outputs disagree");
  end

  a_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_cp_link_reset |-> lsm_rp_flush ##1 !lsm_cp_link_reset)
  else begin
    failures++;
    $error("link reset is not a pulse within a flush");
  end

  a_active_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == LS_ACTIVE |-> (&loaded_q) && done_sent_q && done_rcvd_q)
  else begin
    failures++;
    $error("active without the peer's credits or CRD_DONE");
  end

  a_quiet_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_crd_load_valid || lsm_crd_snap || lsm_rp_sync_valid |-> !lsm_rp_active)
  else begin
    failures++;
    $error("credit load, snapshot or SEQ_SYNC while active");
  end

  a_snap_once :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_crd_snap |-> !(snapped_q && !round_new))
  else begin
    failures++;
    $error("second snapshot in one round");
  end

  a_sync_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_rp_sync_valid |-> !(synced_q && !round_new))
  else begin
    failures++;
    $error("second SEQ_SYNC in one round");
  end

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_q != $past(
      epoch_q
  ) |-> state_q inside {LS_RESYNC, LS_LRESET})
  else begin
    failures++;
    $error("epoch changed outside a round start or link reset");
  end

  // Resynchronization messages go out in protocol order with the round's epoch
  a_sb_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_round |->
      state_q == LS_RESYNC && st_sb_tx_msg.epoch == epoch_q &&
      (st_sb_tx_msg.mtype != SB_SEQ_SYNC || order_now == 0) &&
      (st_sb_tx_msg.mtype != SB_DRAINED || order_now == ORDER_DRAINED) &&
      (st_sb_tx_msg.mtype != SB_CRD_INIT ||
       (order_now >= ORDER_INIT && order_now < ORDER_DONE &&
        int'(push_crd.pool) == order_now - ORDER_INIT)) &&
      (st_sb_tx_msg.mtype != SB_CRD_DONE || order_now == ORDER_DONE))
  else begin
    failures++;
    $error("sideband message %0d out of order", st_sb_tx_msg.mtype);
  end

  // The ack hold starts with every round and ends only with the peer's SEQ_SYNC or a link reset
  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == LS_RESYNC && ($past(state_q) != LS_RESYNC || epoch_q != $past(epoch_q)) |->
      lsm_rp_ack_hold)
  else begin
    failures++;
    $error("round started without the ack hold");
  end

  a_hold_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(lsm_rp_ack_hold) |-> lsm_rp_sync_valid || state_q == LS_LRESET)
  else begin
    failures++;
    $error("ack hold ended without the peer's SEQ_SYNC");
  end

  a_hold_active :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_rp_active |-> !lsm_rp_ack_hold)
  else begin
    failures++;
    $error("active with the ack held");
  end

  // Low power is entered only through the drain, and the drain only from the active state
  a_lp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q != LS_LP || $past(state_q) == LS_LP || $past(state_q) == LS_LP_DRAIN) &&
    (state_q != LS_LP_DRAIN || $past(state_q) == LS_LP_DRAIN || $past(state_q) == LS_ACTIVE))
  else begin
    failures++;
    $error("low-power state entered out of order");
  end

  a_lp_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && st_sb_tx_msg.mtype == SB_LP_REQ |-> state_q == LS_ACTIVE)
  else begin
    failures++;
    $error("LP_REQ sent outside the active state");
  end

  a_sb_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (st_sb_tx_msg.mtype != SB_PARAM || state_q == LS_PARAM) &&
             (st_sb_tx_msg.mtype != SB_ERROR || state_q == LS_LRESET))
  else begin
    failures++;
    $error("PARAM or ERROR sent in the wrong state");
  end

  // Coverage
  c_active :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == LS_ACTIVE);
  c_active_x8 :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == LS_ACTIVE && fr_st_width_x8);
  c_retrain_req :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(phy_retrain_req));
  c_link_reset :
  cover property (@(posedge clk) disable iff (!rst_n) lsm_cp_link_reset);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == LS_ACTIVE ##1 state_q == LS_RESYNC);
  c_resync_retrain :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == LS_RESYNC ##1 state_q == LS_RETRAIN);
  // The half 0 that leaves the replay unit in the first cycle of a flush reaches the wire one advance later
  c_nak_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_nak_out && (flush_rise_adv_q[0] || (flush_rise_adv_q[1] && !lsm_tx_adv_q)));
  c_drained_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    push && st_sb_tx_msg.mtype == SB_DRAINED && state_q == LS_ACTIVE && state_last_q == LS_LP_DRAIN);

endmodule

bind qd_lsm qd_lsm_chk u_lsm_chk (.*);
