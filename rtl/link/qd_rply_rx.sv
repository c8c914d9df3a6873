// Replay receive side

module qd_rply_rx
  import qd_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             lsm_rp_flush,
    input  logic             lsm_rp_ack_hold,
    // Received halves
    input  logic             lsm_rp_rx_valid_r1,
    input  logic             lsm_rp_rx_half1_r1,
    // Only the stream, seq, ack and nak fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [HDR_W-1:0] lsm_rp_rx_hdr_r1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             cc_rx_valid_r3,
    input  logic             cc_rx_half1_r3,
    input  logic             cc_rx_good_r3,
    output logic             rp_up_done_r3,
    output logic             rp_up_accept_r3,
    // Ack and nak to send
    input  logic             tx_rx_nak_placed,
    output logic [SEQ_W-1:0] rx_tx_ack,
    output logic             rx_tx_nak,
    output logic [SEQ_W-1:0] rx_tx_next_seq,
    // Ack and nak received from the peer
    output logic             rx_tx_peer_valid_r4,
    output logic [SEQ_W-1:0] rx_tx_peer_ack_r4,
    output logic             rx_tx_peer_nak_r4,
    // Status
    output logic             rx_bad_stream,
    output logic             rx_crc_err_h0,
    output logic             rx_crc_err_h1
);

  localparam logic [SEQ_W-1:0] ACK_NONE = '1;
  localparam logic [SEQ_W-1:0] ACK_CAP = SEQ_W'(2 ** SEQ_W - 2 * RPLY_FLITS);
  localparam int unsigned LINK_W = HDR_NAK_BIT + 1;

  logic       [LINK_W-1:0] hdr_r2_q;
  logic       [LINK_W-1:0] hdr_r3_q;
  qd_stream_e              rx_stream;
  logic       [ SEQ_W-1:0] rx_seq;
  logic       [ SEQ_W-1:0] rx_ack;
  logic                    rx_nak;
  logic                    half0_r2_q;
  logic                    half0_done;
  logic                    half1_done;
  logic       [ SEQ_W-1:0] behind;
  logic                    h0_good;
  logic                    h0_payload;
  logic                    h0_in_order;
  logic                    h0_duplicate;
  logic                    h0_seen_q;
  logic                    h0_good_q;
  logic                    h0_accept_q;
  logic                    h0_gap_q;
  logic                    flit_error;
  logic                    flit_accept;
  logic       [ SEQ_W-1:0] expected_q;
  logic       [ SEQ_W-1:0] ack_q;
  logic       [ SEQ_W-1:0] ack_d;
  logic                    episode_q;
  logic                    owed_q;
  logic                    hold_q;
  logic                    hold_d;
  logic       [ SEQ_W-1:0] hold_ack_q;
  logic       [ SEQ_W-1:0] hold_ack_d;
  logic       [ SEQ_W-1:0] hold_ahead;
  logic       [ SEQ_W-1:0] sent_ack_q;
  logic                    peer_valid_q;
  logic       [ SEQ_W-1:0] peer_ack_q;
  logic                    peer_nak_q;
  logic                    bad_stream_q;
  logic                    flush_r2_q;
  logic                    flush_r3_q;
  logic                    rx_flush;

  // Follow the flush down the receive pipeline. A half taken under the flush reaches the CRC check two cycles
  // later, when the flush may have ended, and must still be neither judged nor counted, as the unpacker drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_r2_q <= 1'b1;
      flush_r3_q <= 1'b1;
    end else begin
      flush_r2_q <= lsm_rp_flush;
      flush_r3_q <= flush_r2_q;
    end
  end

  assign rx_flush = lsm_rp_flush || flush_r2_q || flush_r3_q;

  // Carry the header of each half 0 alongside its CRC check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half0_r2_q <= 1'b0;
    end else begin
      half0_r2_q <= lsm_rp_rx_valid_r1 && !lsm_rp_rx_half1_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (lsm_rp_rx_valid_r1 && !lsm_rp_rx_half1_r1) begin
      hdr_r2_q <= lsm_rp_rx_hdr_r1[LINK_W-1:0];
    end
    if (half0_r2_q) begin
      hdr_r3_q <= hdr_r2_q;
    end
  end

  // Classify half 0
  assign rx_stream = qd_stream_e'(hdr_r3_q[1:0]);
  assign rx_seq = hdr_r3_q[HDR_SEQ_LSB+:SEQ_W];
  assign rx_ack = hdr_r3_q[HDR_ACK_LSB+:SEQ_W];
  assign rx_nak = hdr_r3_q[HDR_NAK_BIT];
  assign half0_done = cc_rx_valid_r3 && !cc_rx_half1_r3;
  assign half1_done = cc_rx_valid_r3 && cc_rx_half1_r3;
  assign behind = expected_q - rx_seq;
  assign h0_good = half0_done && cc_rx_good_r3;
  assign h0_payload = (rx_stream == STREAM_PAYLOAD);
  assign h0_in_order = h0_payload && (behind == '0);
  assign h0_duplicate = h0_payload && (behind != '0) && (behind <= SEQ_W'(RPLY_FLITS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h0_seen_q   <= 1'b0;
      h0_good_q   <= 1'b0;
      h0_accept_q <= 1'b0;
      h0_gap_q    <= 1'b0;
    end else if (rx_flush) begin
      h0_seen_q   <= 1'b0;
      h0_good_q   <= 1'b0;
      h0_accept_q <= 1'b0;
      h0_gap_q    <= 1'b0;
    end else if (half0_done) begin
      h0_seen_q   <= 1'b1;
      h0_good_q   <= cc_rx_good_r3;
      h0_accept_q <= cc_rx_good_r3 && h0_in_order;
      h0_gap_q    <= cc_rx_good_r3 && h0_payload && !h0_in_order && !h0_duplicate;
    end else if (half1_done) begin
      h0_seen_q   <= 1'b0;
      h0_good_q   <= 1'b0;
      h0_accept_q <= 1'b0;
      h0_gap_q    <= 1'b0;
    end
  end

  // Decide the flit when half 1 is checked. A half 1 without its half 0 is the tail of a flit cut by
  // the end of a flush and opens no episode, because nothing would close that episode until the peer
  // sends payload, and the NAK of a later real loss would be held back until then.
  assign flit_accept = half1_done && h0_accept_q && cc_rx_good_r3 && !rx_flush;
  assign flit_error = half1_done && h0_seen_q && (!h0_good_q || !cc_rx_good_r3 || h0_gap_q);

  assign rp_up_done_r3 = half1_done;
  assign rp_up_accept_r3 = flit_accept;

  // Track the expected sequence number and the error episode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      episode_q  <= 1'b0;
      owed_q     <= 1'b0;
    end else if (lsm_rp_flush) begin
      expected_q <= '0;
      episode_q  <= 1'b0;
      owed_q     <= 1'b0;
    end else if (flit_accept) begin
      expected_q <= expected_q + SEQ_W'(1'b1);
      episode_q  <= 1'b0;
      owed_q     <= 1'b0;
    end else if (flit_error && !episode_q) begin
      episode_q <= 1'b1;
      owed_q    <= 1'b1;
    end else if (tx_rx_nak_placed) begin
      owed_q <= 1'b0;
    end
  end

  // Cap the sent ack while the link state machine holds it, at 128 past the ack of the first held cycle.
  // The peer's window then stays less than 192 past this die's SEQ_SYNC number, so the SEQ_SYNC can never
  // alias, and the peer still progresses for about 400 cycles, which keeps its replay count from asking
  // for a retrain while the SEQ_SYNC is on its way. The capped ack is chosen from the next state and
  // registered, so the CRC stage takes it from a flop.
  always_comb begin
    ack_d = ack_q;
    if (lsm_rp_flush) begin
      ack_d = ACK_NONE;
    end else if (flit_accept) begin
      ack_d = expected_q;
    end
  end

  assign hold_d = lsm_rp_ack_hold && !lsm_rp_flush;
  assign hold_ack_d = (lsm_rp_ack_hold && !hold_q) ? ack_q : hold_ack_q;
  assign hold_ahead = ack_d - hold_ack_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q      <= ACK_NONE;
      hold_q     <= 1'b0;
      sent_ack_q <= ACK_NONE;
    end else begin
      ack_q      <= ack_d;
      hold_q     <= hold_d;
      sent_ack_q <= (hold_d && (hold_ahead > ACK_CAP)) ? hold_ack_d + ACK_CAP : ack_d;
    end
  end

  always_ff @(posedge clk) begin
    hold_ack_q <= hold_ack_d;
  end

  assign rx_tx_ack = sent_ack_q;
  assign rx_tx_nak = owed_q;
  assign rx_tx_next_seq = expected_q;

  // Pass the peer's ack and nak from every good half 0. Judge and count nothing received under a flush,
  // because after a reset with the link up the halves have no known boundary until the retrain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_valid_q <= 1'b0;
      peer_ack_q   <= '0;
      peer_nak_q   <= 1'b0;
      bad_stream_q <= 1'b0;
    end else begin
      peer_valid_q <= h0_good && !rx_flush;
      bad_stream_q <= h0_good && rx_stream[1] && !rx_flush;
      if (h0_good) begin
        peer_ack_q <= rx_ack;
        peer_nak_q <= rx_nak;
      end
    end
  end

  assign rx_tx_peer_valid_r4 = peer_valid_q;
  assign rx_tx_peer_ack_r4 = peer_ack_q;
  assign rx_tx_peer_nak_r4 = peer_nak_q;

  assign rx_bad_stream = bad_stream_q;
  assign rx_crc_err_h0 = half0_done && !cc_rx_good_r3 && !rx_flush;
  assign rx_crc_err_h1 = half1_done && !cc_rx_good_r3 && !rx_flush;

endmodule
