// Formal harness for qd_rply

module qd_rply_fv
  import qd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              lsm_tx_adv,
    input logic [      15:0] cfg_rp_timeout,
    input logic              lsm_rp_active,
    input logic              lsm_rp_flush,
    input logic              lsm_rp_sync_valid,
    input logic              lsm_rp_ack_hold,
    input logic [ SEQ_W-1:0] lsm_rp_sync_seq,
    input logic              pk_rp_valid_s3,
    input logic              pk_rp_half1_s3,
    input logic [HALF_W-1:0] pk_rp_data_s3,
    input logic              lsm_rp_rx_valid_r1,
    input logic              lsm_rp_rx_half1_r1,
    input logic [ HDR_W-1:0] lsm_rp_rx_hdr_r1,
    input logic              cc_rx_valid_r3,
    input logic              cc_rx_half1_r3,
    input logic              cc_rx_good_r3
);

  // Keep the timeout small, so that the progress bound is reached within the proof
  localparam int unsigned TIMEOUT_MAX = 6;
  localparam int unsigned WAIT_W = 4;

  logic       [ SEQ_W-1:0] rp_lsm_next_seq;
  logic       [ SEQ_W-1:0] rp_lsm_tx_next;
  logic                    rp_lsm_acked;
  logic                    rp_lsm_empty;
  logic                    rp_lsm_retrain_req;
  logic                    rp_lsm_fatal;
  logic                    rp_pk_plan_s1;
  logic                    rp_pk_grant_s1;
  logic                    rp_cc_valid_s3;
  logic                    rp_cc_half1_s3;
  logic       [HALF_W-1:0] rp_cc_data_s3;
  logic       [ SEQ_W-1:0] rp_cc_ack_s4;
  logic                    rp_cc_nak_s4;
  logic                    rp_up_done_r3;
  logic                    rp_up_accept_r3;
  logic                    rp_lsm_bad_stream;
  qd_rp_evt_t              rp_flt_evt;

  logic       [ SEQ_W-1:0] base;
  logic       [ SEQ_W-1:0] next;
  logic       [ SEQ_W-1:0] send;
  logic       [ SEQ_W-1:0] used;
  logic                    peer_valid;
  logic       [ SEQ_W-1:0] peer_ack;
  logic       [ SEQ_W-1:0] ack_span;
  logic       [ SEQ_W-1:0] sync_span;
  logic                    acked;
  logic                    stored;
  logic       [ SEQ_W-1:0] in_flight;
  logic       [ SEQ_W-1:0] behind;

  logic                    started_q = 1'b0;
  logic       [ SEQ_W-1:0] watch_q;
  logic                    held_q;
  logic       [ SEQ_W-1:0] base_q;
  logic       [ SEQ_W-1:0] used_q;
  logic       [WAIT_W-1:0] wait_q;
  logic       [      15:0] timeout_q;
  logic                    flush_q;
  logic                    running_q;

  qd_rply u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lsm_tx_adv        (lsm_tx_adv),
      .cfg_rp_timeout    (cfg_rp_timeout),
      .lsm_rp_active     (lsm_rp_active),
      .lsm_rp_flush      (lsm_rp_flush),
      .lsm_rp_sync_valid (lsm_rp_sync_valid),
      .lsm_rp_ack_hold   (lsm_rp_ack_hold),
      .lsm_rp_sync_seq   (lsm_rp_sync_seq),
      .rp_lsm_next_seq   (rp_lsm_next_seq),
      .rp_lsm_tx_next    (rp_lsm_tx_next),
      .rp_lsm_acked      (rp_lsm_acked),
      .rp_lsm_empty      (rp_lsm_empty),
      .rp_lsm_retrain_req(rp_lsm_retrain_req),
      .rp_lsm_fatal      (rp_lsm_fatal),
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
      .lsm_rp_rx_valid_r1(lsm_rp_rx_valid_r1),
      .lsm_rp_rx_half1_r1(lsm_rp_rx_half1_r1),
      .lsm_rp_rx_hdr_r1  (lsm_rp_rx_hdr_r1),
      .cc_rx_valid_r3    (cc_rx_valid_r3),
      .cc_rx_half1_r3    (cc_rx_half1_r3),
      .cc_rx_good_r3     (cc_rx_good_r3),
      .rp_up_done_r3     (rp_up_done_r3),
      .rp_up_accept_r3   (rp_up_accept_r3),
      .rp_lsm_bad_stream (rp_lsm_bad_stream),
      .rp_flt_evt        (rp_flt_evt)
  );

  // Start in reset, with a fixed small timeout and a watched sequence number picked at random
  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk) watch_q <= watch_q;

  always_ff @(posedge clk) timeout_q <= cfg_rp_timeout;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (cfg_rp_timeout == timeout_q);
`ifndef QD_FV_FILL
    assume (cfg_rp_timeout != '0 && cfg_rp_timeout <= 16'(TIMEOUT_MAX));
`else
    assume (cfg_rp_timeout != '0);
`endif
  end

  // Fill the window from reset without an ack, nak, flush or resynchronization. A full window is first
  // reached after about 130 cycles, which the induction of the window proof never sees from reset.
`ifdef QD_FV_FILL
  always_comb begin
    if (started_q) begin
      assume (rst_n);
      assume (lsm_tx_adv);
      assume (lsm_rp_active);
      assume (!lsm_rp_flush);
      assume (!lsm_rp_sync_valid);
      assume (!u_dut.peer_valid_r4);
    end
  end
`endif

  // Read the window and the peer's ack. The receive side and the buffer are cut out of the proof,
  // so the peer's acks, naks and read data are free.
  assign base = u_dut.base_q;
  assign next = u_dut.next_q;
  assign send = u_dut.send_q;
  assign used = next - base;
  assign behind = next - send;
  assign in_flight = SEQ_W'(u_dut.phase_q ? u_dut.slot_s2_q.grant : u_dut.grant_s3_q);
  assign peer_valid = u_dut.peer_valid_r4;
  assign peer_ack = u_dut.peer_ack_r4;

  // An ack of A or a resynchronization to B acknowledges the stored flits before A + 1 or B
  assign ack_span = peer_ack + SEQ_W'(1) - base;
  assign sync_span = lsm_rp_sync_seq - base;
  assign stored = (watch_q - base) < used;
  assign acked = (lsm_rp_sync_valid && sync_span <= used && (watch_q - base) < sync_span) ||
      (!lsm_rp_sync_valid && peer_valid && ack_span <= used && (watch_q - base) < ack_span);

  // Follow the watched flit from its write into the buffer until its ack
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      base_q    <= '0;
      used_q    <= '0;
      flush_q   <= 1'b0;
      wait_q    <= '0;
      running_q <= 1'b0;
    end else begin
      base_q    <= base;
      used_q    <= used;
      flush_q   <= lsm_rp_flush;
      running_q <= (behind != '0);
      if (lsm_rp_flush) begin
        held_q <= 1'b0;
      end else if (u_dut.take_new && lsm_tx_adv && next == watch_q) begin
        held_q <= 1'b1;
      end else if (acked) begin
        held_q <= 1'b0;
      end
      if (lsm_rp_flush || used == '0 || u_dut.ack_progress || u_dut.restart || lsm_rp_sync_valid) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end
  end

  // Check the window, or the progress bound alone, which needs a different engine
`ifndef QD_FV_PROGRESS
  always_comb begin
    if (rst_n && started_q) begin
      // The window never holds more flits than the buffer, counting the granted flit in flight
      assert (used <= SEQ_W'(RPLY_FLITS));
      assert ({1'b0, used} + {1'b0, in_flight} <= (SEQ_W + 1)'(RPLY_FLITS));

      // Acks only move the window forward, and never past the last stored flit
      assert ((base - base_q) <= used_q || flush_q);

      // A replay reads only rows not yet written again. The replay pointer can fall behind the window
      // when an ack arrives during a replay, which resends flits that the peer drops.
      assert ({1'b0, behind} + {1'b0, in_flight} <= (SEQ_W + 1)'(RPLY_FLITS));

      // A stored flit stays in the window until an ack or a resynchronization covers it
      if (held_q) begin
        assert (stored);
      end

      // The replay pointer falls behind the newest flit only with a replay event, so no flit is sent again
      // without one being counted
      if (behind != '0 && !running_q) begin
        assert (u_dut.evt_q.replay);
      end
    end
  end
`else
  always_comb begin
    if (rst_n && started_q) begin
      // A window that waits for an ack replays within the timeout
      assert (16'(wait_q) < cfg_rp_timeout);
    end
  end
`endif

endmodule
