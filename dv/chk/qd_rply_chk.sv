// Checker for qd_rply

module qd_rply_chk
  import qd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lsm_tx_adv,
    input logic                    lsm_rp_active,
    input logic                    lsm_rp_flush,
    input logic                    rp_lsm_empty,
    input logic                    rp_lsm_retrain_req,
    input logic                    rp_lsm_fatal,
    input logic                    rp_lsm_bad_stream,
    input logic                    rp_pk_plan_s1,
    input logic                    rp_pk_grant_s1,
    input logic                    pk_rp_valid_s3,
    input logic                    pk_rp_half1_s3,
    input logic       [HALF_W-1:0] pk_rp_data_s3,
    input logic                    rp_cc_valid_s3,
    input logic                    rp_cc_half1_s3,
    input logic       [HALF_W-1:0] rp_cc_data_s3,
    input logic       [ SEQ_W-1:0] rp_cc_ack_s4,
    input logic                    rp_cc_nak_s4,
    input logic       [ SEQ_W-1:0] rp_lsm_next_seq,
    input logic                    cc_rx_valid_r3,
    input logic                    cc_rx_half1_r3,
    input logic                    rp_up_done_r3,
    input logic                    rp_up_accept_r3,
    input qd_rp_evt_t              rp_flt_evt,
    input logic                    rb_read,
    input logic                    rb_write,
    input logic       [HALF_W-1:0] rb_rdata,
    input logic                    rb_rdata_bad,
    input logic       [ SEQ_W-1:0] used,
    input logic       [ SEQ_W-1:0] next_q,
    input logic       [ SEQ_W-1:0] send_q
);

  // Follow each grant to its halves at s3
  logic grant_s2_q;
  logic grant_s3_q;
  logic half0_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s2_q    <= 1'b0;
      grant_s3_q    <= 1'b0;
      half0_taken_q <= 1'b0;
    end else if (lsm_rp_flush) begin
      grant_s2_q    <= 1'b0;
      grant_s3_q    <= 1'b0;
      half0_taken_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      grant_s2_q    <= rp_pk_plan_s1 && rp_pk_grant_s1;
      grant_s3_q    <= grant_s2_q;
      half0_taken_q <= grant_s3_q && pk_rp_valid_s3 && !pk_rp_half1_s3;
    end
  end

  // Check the flit phase and the grants
  a_plan_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_tx_adv |=> $changed(rp_pk_plan_s1));

  a_plan_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !lsm_tx_adv |=> $stable(rp_pk_plan_s1));

  a_plan_is_half0 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pk_plan_s1 == !rp_cc_half1_s3);

  a_grant_in_plan :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pk_grant_s1 |-> rp_pk_plan_s1);

  a_grant_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_pk_grant_s1 |-> lsm_rp_active && !lsm_rp_flush);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_pk_grant_s1 |-> used < SEQ_W'(RPLY_FLITS));

  // Check the packer's halves against the grants. The flush is a register that changes at the
  // edge, so it is tested in the antecedent, where both simulators read its sampled value.
  a_packer_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lsm_rp_flush && lsm_tx_adv && pk_rp_valid_s3 && !pk_rp_half1_s3 |->
      grant_s3_q && rp_pk_plan_s1);

  a_packer_half1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lsm_rp_flush && lsm_tx_adv && half0_taken_q |-> pk_rp_valid_s3 && pk_rp_half1_s3);

  // Send a half every stage advance, idle halves all zero
  a_always_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rp_cc_valid_s3);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rp_cc_half1_s3 && rp_cc_data_s3[1:0] == STREAM_IDLE |-> rp_cc_data_s3 == '0);

  // A replayed half that failed its check goes out as all ones. Test the error flags in the
  // antecedent, because their sampled values cover both cycles that such a half spends at s3 at
  // x8. Read in disable iff on current values, as the standard requires, they miss the second.
  logic rb_bad;

  assign rb_bad = rp_lsm_fatal || rp_flt_evt.rb_uncorrectable;

  a_no_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rb_bad && !rp_cc_half1_s3 |-> !rp_cc_data_s3[1]);

  // Follow the source of each half 0 that the CRC stage takes: idle, the packer's new half with its stream and
  // sequence number inserted, or the replay buffer's half
  localparam logic [HALF_W-1:0] INSERTED = HALF_W'({SEQ_W{1'b1}}) << HDR_SEQ_LSB | HALF_W'(2'b11);

  logic [HALF_W-1:0] stored_half;
  logic              new_half0;
  logic              stored_half0;
  logic              h1_idle_q;
  logic              h1_new_q;
  logic              h1_stored_q;

  assign stored_half = rb_rdata_bad ? '1 : rb_rdata;
  assign new_half0 = pk_rp_valid_s3 && !pk_rp_half1_s3 && rp_cc_data_s3[1:0] == STREAM_PAYLOAD &&
      ((rp_cc_data_s3 ^ pk_rp_data_s3) & ~INSERTED) == '0;
  assign stored_half0 = rp_cc_data_s3 != '0 && rp_cc_data_s3 == stored_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_idle_q   <= 1'b0;
      h1_new_q    <= 1'b0;
      h1_stored_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      h1_idle_q   <= !rp_cc_half1_s3 && rp_cc_data_s3 == '0;
      h1_new_q    <= !rp_cc_half1_s3 && new_half0;
      h1_stored_q <= !rp_cc_half1_s3 && stored_half0;
    end
  end

  // Send each half 1 from the source of its half 0, also when a flush or link reset comes between them. Both
  // halves leave with a good CRC, so any other half 1 would reach the peer as good.
  a_half1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_tx_adv && rp_cc_half1_s3 |->
      (h1_idle_q && rp_cc_data_s3 == '0) || (h1_new_q && rp_cc_data_s3 == pk_rp_data_s3) ||
      (h1_stored_q && rp_cc_data_s3 == stored_half));

  // Judge nothing received under a flush: no accept, event or stream error, no NAK taken or ack progress, and an
  // empty buffer and reset sequence numbers from the next cycle. A NAK owed in the first cycle of the flush is still
  // placed in the half 0 then leaving s4, and the link state machine's checker asserts that it is counted.
  a_flush_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_rp_flush |-> !rp_up_accept_r3);

  a_flush_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_rp_flush |=> !rp_flt_evt.crc_err_h0 && !rp_flt_evt.crc_err_h1 && !rp_flt_evt.nak_rcvd &&
      !rp_flt_evt.replay && !rp_flt_evt.timer_expiry && !rp_lsm_bad_stream);

  // Judge nothing taken from the PHY under the flush either. Such a half reaches the CRC check two cycles later,
  // after the flush may have ended, its events follow a cycle after that and its NAK one more.
  a_flush_taken_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(lsm_rp_flush, 3) |-> !rp_flt_evt.crc_err_h0 && !rp_flt_evt.crc_err_h1 && !rp_lsm_bad_stream);

  a_flush_taken_no_nak :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lsm_rp_flush, 4) |-> !rp_flt_evt.nak_rcvd);

  a_flush_taken_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lsm_rp_flush, 2) |-> !rp_up_accept_r3);

  a_flush_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_rp_flush |=> rp_cc_ack_s4 == '1 && !rp_cc_nak_s4 && rp_lsm_next_seq == '0 && used == '0);

  // Keep the RAM port to one access a cycle
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rb_read && rb_write));

  // Keep the sequence state inside the window
  a_used_window :
  assert property (@(posedge clk) disable iff (!rst_n) used <= SEQ_W'(RPLY_FLITS));

  a_send_window :
  assert property (@(posedge clk) disable iff (!rst_n) (next_q - send_q) <= SEQ_W'(RPLY_FLITS));

  // Fall behind the newest flit only with a replay event, which CNT_REPLAY and the retrain count follow, so no
  // flit goes out again uncounted. A NAK or SEQ_SYNC that starts at the next sequence number replays nothing, also
  // in the cycle in which a granted flit is stored and sent as new.
  a_replay_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_q != next_q && $past(send_q == next_q) |-> rp_flt_evt.replay);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_lsm_empty |-> used == '0 && !grant_s2_q && !grant_s3_q);

  // Stay empty after a flush until the first grant, because the flush leaves no flit stored or on its way
  a_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(lsm_rp_flush) && !lsm_rp_flush && !rp_pk_grant_s1 |=> rp_lsm_empty);

  // Answer every half 1 exactly once
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_up_done_r3 == (cc_rx_valid_r3 && cc_rx_half1_r3));

  a_accept_done :
  assert property (@(posedge clk) disable iff (!rst_n) rp_up_accept_r3 |-> rp_up_done_r3);

  // Pulse the link requests
  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lsm_retrain_req |=> !rp_lsm_retrain_req);

  a_retrain_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_lsm_retrain_req |-> rp_flt_evt.retrain_req && rp_flt_evt.replay);

  a_fatal_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_lsm_fatal |=> rp_flt_evt.rb_uncorrectable);

  a_bad_stream_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lsm_bad_stream |=> !rp_lsm_bad_stream);

endmodule

bind qd_rply qd_rply_chk u_qd_rply_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lsm_tx_adv        (lsm_tx_adv),
    .lsm_rp_active     (lsm_rp_active),
    .lsm_rp_flush      (lsm_rp_flush),
    .rp_lsm_empty      (rp_lsm_empty),
    .rp_lsm_retrain_req(rp_lsm_retrain_req),
    .rp_lsm_fatal      (rp_lsm_fatal),
    .rp_lsm_bad_stream (rp_lsm_bad_stream),
    .rp_pk_plan_s1     (rp_pk_plan_s1),
    .rp_pk_grant_s1    (rp_pk_grant_s1),
    .pk_rp_valid_s3    (pk_rp_valid_s3),
    .pk_rp_half1_s3    (pk_rp_half1_s3),
    .pk_rp_data_s3     (pk_rp_data_s3),
    .rp_cc_valid_s3    (rp_cc_valid_s3),
    .rp_cc_half1_s3    (rp_cc_half1_s3),
    .rp_cc_data_s3     (rp_cc_data_s3),
    .rp_cc_ack_s4      (rp_cc_ack_s4),
    .rp_cc_nak_s4      (rp_cc_nak_s4),
    .rp_lsm_next_seq   (rp_lsm_next_seq),
    .cc_rx_valid_r3    (cc_rx_valid_r3),
    .cc_rx_half1_r3    (cc_rx_half1_r3),
    .rp_up_done_r3     (rp_up_done_r3),
    .rp_up_accept_r3   (rp_up_accept_r3),
    .rp_flt_evt        (rp_flt_evt),
    .rb_read           (rb_read),
    .rb_write          (rb_write),
    .rb_rdata          (rb_rdata),
    .rb_rdata_bad      (rb_rdata_bad),
    .used              (used),
    .next_q            (next_q),
    .send_q            (send_q)
);
