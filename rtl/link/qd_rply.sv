// Replay unit

module qd_rply
  import qd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    lsm_tx_adv,
    input  logic       [      15:0] cfg_rp_timeout,
    // Link state
    input  logic                    lsm_rp_active,
    input  logic                    lsm_rp_flush,
    input  logic                    lsm_rp_sync_valid,
    input  logic                    lsm_rp_ack_hold,
    input  logic       [ SEQ_W-1:0] lsm_rp_sync_seq,
    output logic       [ SEQ_W-1:0] rp_lsm_next_seq,
    output logic       [ SEQ_W-1:0] rp_lsm_tx_next,
    output logic                    rp_lsm_acked,
    output logic                    rp_lsm_empty,
    output logic                    rp_lsm_retrain_req,
    output logic                    rp_lsm_fatal,
    // Packer
    output logic                    rp_pk_plan_s1,
    output logic                    rp_pk_grant_s1,
    input  logic                    pk_rp_valid_s3,
    input  logic                    pk_rp_half1_s3,
    input  logic       [HALF_W-1:0] pk_rp_data_s3,
    // CRC generator
    output logic                    rp_cc_valid_s3,
    output logic                    rp_cc_half1_s3,
    output logic       [HALF_W-1:0] rp_cc_data_s3,
    output logic       [ SEQ_W-1:0] rp_cc_ack_s4,
    output logic                    rp_cc_nak_s4,
    // Receive
    input  logic                    lsm_rp_rx_valid_r1,
    input  logic                    lsm_rp_rx_half1_r1,
    input  logic       [ HDR_W-1:0] lsm_rp_rx_hdr_r1,
    input  logic                    cc_rx_valid_r3,
    input  logic                    cc_rx_half1_r3,
    input  logic                    cc_rx_good_r3,
    output logic                    rp_up_done_r3,
    output logic                    rp_up_accept_r3,
    output logic                    rp_lsm_bad_stream,
    // Events for the counters
    output qd_rp_evt_t              rp_flt_evt
);

  localparam int unsigned ROW_W = $clog2(2 * RPLY_FLITS);
  localparam int unsigned IDX_W = $clog2(RPLY_FLITS);
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned TRIES_W = 3;
  localparam logic [TRIES_W-1:0] RETRAIN_TRIES = 3'd4;

  typedef struct packed {
    logic             grant;
    logic             replay;
    logic [SEQ_W-1:0] seq;
  } qd_rply_slot_t;

  // Flit phase and slots
  logic                        phase_q;
  logic                        plan;
  qd_rply_slot_t               slot_plan;
  qd_rply_slot_t               slot_s2_q;
  logic                        grant_s3_q;
  logic                        replay_s3_q;

  // Sequence state
  logic          [  SEQ_W-1:0] next_q;
  logic          [  SEQ_W-1:0] next_d;
  logic          [  SEQ_W-1:0] base_q;
  logic          [  SEQ_W-1:0] base_d;
  logic          [  SEQ_W-1:0] send_q;
  logic          [  SEQ_W-1:0] send_d;
  logic          [  SEQ_W-1:0] start_q;
  logic          [  SEQ_W-1:0] used;
  logic                        running;
  logic                        grant;
  logic                        grant_free_q;
  logic                        phase_d;
  logic                        replay_go;

  // New flits at s3
  logic                        take_new;
  logic                        send_new;
  logic                        new_h1_q;
  logic                        send_new_h1_q;
  logic          [  IDX_W-1:0] new_seq_q;
  logic          [ HALF_W-1:0] new_half;

  // Replay buffer
  logic                        rb_read;
  logic                        rb_write;
  logic          [  ROW_W-1:0] rb_row;
  qd_rply_slot_t               slot_s2_d;
  logic                        rb_read_next;
  logic          [  ROW_W-1:0] rb_row_next;
  logic          [ HALF_W-1:0] rb_rdata;
  logic                        rb_rdata_bad;
  logic                        rb_corrected;
  logic                        rb_uncorrectable;

  // Transmit stage 4
  logic                        valid_s4_q;
  logic                        half1_s4_q;
  logic                        nak_placed;

  // Receive side
  logic          [  SEQ_W-1:0] rx_ack;
  logic                        rx_nak;
  logic                        peer_valid_r4;
  logic          [  SEQ_W-1:0] peer_ack_r4;
  logic                        peer_nak_r4;
  logic                        rx_bad_stream;
  logic                        rx_crc_err_h0;
  logic                        rx_crc_err_h1;

  // Acks, naks, timer and resynchronization
  logic          [  SEQ_W-1:0] ack_start;
  logic          [  SEQ_W-1:0] ack_span;
  logic                        ack_in_window;
  logic                        ack_progress;
  logic                        nak_taken;
  logic                        nak_none;
  logic                        sync_none;
  logic          [  SEQ_W-1:0] sync_span;
  logic                        sync_in_window;
  logic          [  SEQ_W-1:0] sync_start;
  logic          [TIMER_W-1:0] timer_q;
  logic                        timer_expire;
  logic                        timer_clear;
  logic                        restart;
  logic          [  SEQ_W-1:0] restart_seq;
  logic                        replay_event;
  logic          [TRIES_W-1:0] tries_q;
  logic          [TRIES_W-1:0] tries_next;
  logic                        retrain;
  qd_rp_evt_t                  evt_q;

  // Status for the link state machine
  logic                        slot_grant_d;
  logic                        grant_s3_d;
  logic                        acked_q;
  logic                        empty_q;

  // Toggle the flit phase. Half 0 of the slot planned now reaches s3 two advances later.
  assign phase_d = lsm_tx_adv ? !phase_q : phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
    end
  end

  assign plan = !phase_q;

  // Count stored flits
  assign used = next_q - base_q;
  assign running = (send_q != next_q);

  // Plan the slot. A replay may not follow a granted slot at once, because its reads would meet
  // that slot's writes on the one RAM port. The phase, room and running terms of the grant are registered
  // from the next state, so the packer sees the grant after one gate with the link state's flops.
  assign grant = grant_free_q && lsm_rp_active && !lsm_rp_flush;
  assign replay_go = plan && !lsm_rp_flush && running && !grant_s3_q;

  always_comb begin
    slot_plan        = '0;
    slot_plan.grant  = grant;
    slot_plan.replay = replay_go;
    slot_plan.seq    = send_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2_q  <= '0;
      grant_s3_q <= 1'b0;
    end else if (lsm_rp_flush) begin
      slot_s2_q  <= '0;
      grant_s3_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      if (plan) begin
        slot_s2_q <= slot_plan;
      end else begin
        grant_s3_q <= slot_s2_q.grant;
      end
    end
  end

  // Change the replay flag only as half 1 leaves, so a flush stops a replay at a flit boundary. A replayed
  // half 0 that has gone to the CRC stage must be followed by its own half 1, or the peer gets a sealed flit
  // with a zero half 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_s3_q <= 1'b0;
    end else if (lsm_tx_adv && !plan) begin
      if (lsm_rp_flush) begin
        replay_s3_q <= 1'b0;
      end else begin
        replay_s3_q <= slot_s2_q.replay;
      end
    end
  end

  assign rp_pk_plan_s1 = plan;
  assign rp_pk_grant_s1 = grant;

  // Take a granted flit at s3. It is stored even when a replay started after its grant, and then
  // goes out with that replay instead of now.
  assign take_new = plan && grant_s3_q && pk_rp_valid_s3 && !pk_rp_half1_s3 && !lsm_rp_flush;
  assign send_new = take_new && !running;

  // Load the half 1 flags at every plan advance and never clear them on a flush. A flush stops a new flit
  // through take_new before its half 0 goes, and once half 0 has gone, half 1 must follow as formed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_h1_q      <= 1'b0;
      send_new_h1_q <= 1'b0;
      new_seq_q     <= '0;
    end else if (lsm_tx_adv && plan) begin
      new_h1_q      <= take_new;
      send_new_h1_q <= send_new;
      new_seq_q     <= next_q[IDX_W-1:0];
    end
  end

  // Insert the sequence number into a new half 0
  always_comb begin
    new_half = pk_rp_data_s3;
    if (plan) begin
      new_half[HDR_SEQ_LSB+:SEQ_W] = next_q;
      new_half[1:0] = STREAM_PAYLOAD;
    end
  end

  // Read a replayed half two advances ahead of s3 and write a new half at s3
  assign rb_read  = (plan && replay_go) || (!plan && slot_s2_q.replay && !lsm_rp_flush);
  assign rb_write = plan ? take_new : (new_h1_q && !lsm_rp_flush);

  always_comb begin
    if (plan) begin
      rb_row = replay_go ? {send_q[IDX_W-1:0], 1'b0} : {next_q[IDX_W-1:0], 1'b0};
    end else begin
      rb_row = slot_s2_q.replay ? {slot_s2_q.seq[IDX_W-1:0], 1'b1} : {new_seq_q, 1'b1};
    end
  end

  // Announce the next cycle's replay read from the next state, as the RAM's copied pins need it a
  // cycle early. At x8 the next cycle may hold no advance, and its read is then made but not used.
  assign slot_s2_d = lsm_rp_flush ? '0 : (lsm_tx_adv && plan) ? slot_plan : slot_s2_q;

  always_comb begin
    if (!phase_d) begin
      rb_read_next = (send_d != next_d) && !grant_s3_d;
      rb_row_next  = {send_d[IDX_W-1:0], 1'b0};
    end else begin
      rb_read_next = slot_s2_d.replay;
      rb_row_next  = {slot_s2_d.seq[IDX_W-1:0], 1'b1};
    end
  end

  qd_rply_rb u_rb (
      .clk                (clk),
      .rst_n              (rst_n),
      .lsm_tx_adv         (lsm_tx_adv),
      .rp_rb_read         (rb_read),
      .rp_rb_write        (rb_write),
      .rp_rb_row          (rb_row),
      .rp_rb_read_next    (rb_read_next),
      .rp_rb_row_next     (rb_row_next),
      .rp_rb_wdata        (new_half),
      .rb_rp_rdata        (rb_rdata),
      .rb_rp_rdata_bad    (rb_rdata_bad),
      .rb_rp_corrected    (rb_corrected),
      .rb_rp_uncorrectable(rb_uncorrectable)
  );

  // Choose the half for the CRC stage. A replayed half that failed its check goes out as all ones,
  // so the peer sees a reserved stream or invalid slot kinds and never accepts it.
  always_comb begin
    rp_cc_data_s3 = '0;
    if (plan ? send_new : send_new_h1_q) begin
      rp_cc_data_s3 = new_half;
    end else if (replay_s3_q) begin
      rp_cc_data_s3 = rb_rdata_bad ? '1 : rb_rdata;
    end
  end

  assign rp_cc_valid_s3 = 1'b1;
  assign rp_cc_half1_s3 = phase_q;

  // Send the ack and nak at s4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
      half1_s4_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      valid_s4_q <= rp_cc_valid_s3;
      half1_s4_q <= rp_cc_half1_s3;
    end
  end

  // The owed NAK goes into the next half 0 that leaves s4, also in the first cycle of a flush, whose
  // flit is still completed. The link state machine counts it where the half reaches the PHY.
  assign nak_placed = lsm_tx_adv && valid_s4_q && !half1_s4_q;
  assign rp_cc_ack_s4 = rx_ack;
  assign rp_cc_nak_s4 = rx_nak;

  qd_rply_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .lsm_rp_flush       (lsm_rp_flush),
      .lsm_rp_ack_hold    (lsm_rp_ack_hold),
      .lsm_rp_rx_valid_r1 (lsm_rp_rx_valid_r1),
      .lsm_rp_rx_half1_r1 (lsm_rp_rx_half1_r1),
      .lsm_rp_rx_hdr_r1   (lsm_rp_rx_hdr_r1),
      .cc_rx_valid_r3     (cc_rx_valid_r3),
      .cc_rx_half1_r3     (cc_rx_half1_r3),
      .cc_rx_good_r3      (cc_rx_good_r3),
      .rp_up_done_r3      (rp_up_done_r3),
      .rp_up_accept_r3    (rp_up_accept_r3),
      .tx_rx_nak_placed   (nak_placed),
      .rx_tx_ack          (rx_ack),
      .rx_tx_nak          (rx_nak),
      .rx_tx_next_seq     (rp_lsm_next_seq),
      .rx_tx_peer_valid_r4(peer_valid_r4),
      .rx_tx_peer_ack_r4  (peer_ack_r4),
      .rx_tx_peer_nak_r4  (peer_nak_r4),
      .rx_bad_stream      (rx_bad_stream),
      .rx_crc_err_h0      (rx_crc_err_h0),
      .rx_crc_err_h1      (rx_crc_err_h1)
  );

  // Check the peer's ack against the unacknowledged window
  assign ack_start = peer_ack_r4 + SEQ_W'(1'b1);
  assign ack_span = ack_start - base_q;
  assign ack_in_window = peer_valid_r4 && (ack_span <= used);
  assign ack_progress = ack_in_window && (ack_span != '0) && !lsm_rp_sync_valid;
  assign nak_taken = ack_in_window && peer_nak_r4 && !lsm_rp_sync_valid &&
      !(running && (ack_start == start_q)) && !nak_none;

  // Free up to the peer's next expected number, or replay everything when it lies outside
  assign sync_span = lsm_rp_sync_seq - base_q;
  assign sync_in_window = (sync_span <= used);
  assign sync_start = sync_in_window ? lsm_rp_sync_seq : base_q;

  // A NAK or SEQ_SYNC that starts at next_q while no replay runs has nothing to replay and is no restart: a NAK
  // whose ack is the newest flit, and a SEQ_SYNC whose number is next_q or that finds nothing unacknowledged and
  // falls back to base_q. The send position then stays with next_q and steps past a granted flit that is stored
  // and sent as new in the same cycle. Moved to next_q instead, it would fall one behind and send that flit
  // again without a replay event. Both tests compare registers beside the window checks.
  assign nak_none = !running && (peer_ack_r4 == (next_q - SEQ_W'(1'b1)));
  assign sync_none = !running && ((lsm_rp_sync_seq == next_q) || acked_q);

  // Pick the replay start. The timer expires only with flits unacknowledged, so never at next_q.
  assign timer_expire = (used != '0) && !ack_progress && !lsm_rp_sync_valid &&
      ({1'b0, timer_q} + 17'd1 >= {1'b0, cfg_rp_timeout});
  assign restart = (lsm_rp_sync_valid && !sync_none) || timer_expire || nak_taken;

  always_comb begin
    if (lsm_rp_sync_valid) begin
      restart_seq = sync_start;
    end else if (timer_expire) begin
      restart_seq = base_q;
    end else begin
      restart_seq = ack_start;
    end
  end

  assign replay_event = restart && (restart_seq != next_q) && !lsm_rp_flush;

  // Update the stored range
  always_comb begin
    next_d = next_q;
    base_d = base_q;
    if (lsm_rp_flush) begin
      next_d = '0;
      base_d = '0;
    end else begin
      if (lsm_tx_adv && take_new) begin
        next_d = next_q + SEQ_W'(1'b1);
      end

      if (lsm_rp_sync_valid && sync_in_window) begin
        base_d = lsm_rp_sync_seq;
      end else if (ack_progress) begin
        base_d = ack_start;
      end
    end
  end

  // Step the send position
  always_comb begin
    send_d = send_q;
    if (lsm_rp_flush) begin
      send_d = '0;
    end else if (restart) begin
      send_d = restart_seq;
    end else if (lsm_tx_adv && (replay_go || send_new)) begin
      send_d = send_q + SEQ_W'(1'b1);
    end
  end

  // Update the sequence state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q  <= '0;
      base_q  <= '0;
      send_q  <= '0;
      start_q <= '0;
    end else begin
      next_q <= next_d;
      base_q <= base_d;
      send_q <= send_d;

      if (lsm_rp_flush) begin
        start_q <= '0;
      end else if (restart) begin
        start_q <= restart_seq;
      end
    end
  end

  // Run the replay timer while flits wait for an ack
  assign timer_clear = lsm_rp_flush || (used == '0) || ack_progress || timer_expire ||
      lsm_rp_sync_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_clear) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + TIMER_W'(1'b1);
    end
  end

  // Count replays without progress
  assign tries_next = tries_q + TRIES_W'(1'b1);
  assign retrain = replay_event && (tries_next == RETRAIN_TRIES) && !ack_progress &&
      !lsm_rp_sync_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tries_q <= '0;
    end else if (lsm_rp_flush || ack_progress || lsm_rp_sync_valid || retrain) begin
      tries_q <= '0;
    end else if (replay_event) begin
      tries_q <= tries_next;
    end
  end

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q.crc_err_h0       <= rx_crc_err_h0;
      evt_q.crc_err_h1       <= rx_crc_err_h1;
      evt_q.nak_rcvd         <= peer_valid_r4 && peer_nak_r4 && !lsm_rp_flush;
      evt_q.replay           <= replay_event;
      evt_q.timer_expiry     <= timer_expire && !lsm_rp_flush;
      evt_q.retrain_req      <= retrain;
      evt_q.rb_corrected     <= rb_corrected;
      evt_q.rb_uncorrectable <= rb_uncorrectable;
    end
  end

  // Register the empty and acknowledged flags from the next state of the range and the slots
  assign slot_grant_d = slot_s2_d.grant;
  assign grant_s3_d = !lsm_rp_flush && ((lsm_tx_adv && !plan) ? slot_s2_q.grant : grant_s3_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q      <= 1'b1;
      empty_q      <= 1'b1;
      grant_free_q <= 1'b1;
    end else begin
      acked_q      <= (next_d == base_d);
      empty_q      <= (next_d == base_d) && !slot_grant_d && !grant_s3_d;
      grant_free_q <= !phase_d && ((next_d - base_d + SEQ_W'(grant_s3_d)) < SEQ_W'(RPLY_FLITS)) &&
          (send_d == next_d);
    end
  end

  assign rp_flt_evt         = evt_q;

  assign rp_lsm_empty       = empty_q;
  assign rp_lsm_tx_next     = next_q;
  assign rp_lsm_acked       = acked_q;
  assign rp_lsm_retrain_req = evt_q.retrain_req;
  assign rp_lsm_fatal       = rb_uncorrectable;
  assign rp_lsm_bad_stream  = rx_bad_stream;

endmodule
