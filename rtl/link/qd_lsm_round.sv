// Resynchronization round

module qd_lsm_round
  import qd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input qd_lstate_e state_q,
    input logic       running,
    input logic       peer_seen_q,
    input logic       lreset_enter,
    input logic       round_begin,
    input logic       fr_st_link_fall,
    input logic       rp_lsm_empty,

    // Round messages of the peer
    input logic                   rx_sync,
    input logic                   rx_drained,
    input logic                   rx_lp_drained,
    input logic                   rx_init,
    input logic                   rx_done,
    input logic     [EPOCH_W-1:0] rx_epoch,
    input logic     [  SEQ_W-1:0] rx_seq,
    input qd_pool_e               rx_pool,
    input logic     [  CRD_W-1:0] rx_count,

    // Messages offered to the sideband
    input  logic                              tx_push,
    input  logic       [POOLS-1:0][CRD_W-1:0] crd_lsm_init,
    output logic                              send_sync,
    output logic                              send_drained,
    output logic                              send_init,
    output logic                              send_done,
    output qd_sb_crd_t                        tx_crd_body,

    // Round state
    output logic [EPOCH_W-1:0] epoch_q,
    output logic [  POOLS-1:0] loaded_q,
    output logic               done_sent_q,
    output logic               done_rcvd_q,
    output logic               peer_ahead,
    output logic               ack_hold_q,

    // Registered pulses to the replay unit and credit pools
    output logic                 sync_valid_q,
    output logic     [SEQ_W-1:0] sync_seq_q,
    output logic                 snap_q,
    output logic                 load_valid_q,
    output qd_pool_e             load_pool_q,
    output logic     [CRD_W-1:0] load_count_q
);

  localparam int unsigned POOL_IDX_W = $clog2(POOLS + 1);
  localparam logic [POOL_IDX_W-1:0] POOL_IDX_DONE = POOL_IDX_W'(POOLS);
  localparam int unsigned POOL_IDX_SPAN = 2 ** POOL_IDX_W;

  // Own round
  logic                                sync_sent_q;
  logic                                sync_taken_q;
  logic                                drained_sent_q;
  logic                                snapped_q;
  logic [   POOL_IDX_W-1:0]            init_idx_q;

  // Advertised counts, padded to every index value
  logic [POOL_IDX_SPAN-1:0][CRD_W-1:0] init_table;

  // Newest round seen from the peer
  logic [      EPOCH_W-1:0]            peer_epoch_q;
  logic                                peer_sync_q;
  logic [        SEQ_W-1:0]            peer_sync_seq_q;
  logic                                peer_drained_q;

  logic                                rx_peer_same;
  logic                                rx_peer_newer;
  logic                                rx_own_round;
  logic                                peer_take;
  logic [      EPOCH_W-1:0]            next_epoch;
  logic                                snap_now;
  logic                                sync_now;

  // Epoch a is newer than b when it is one to seven rounds ahead
  function automatic logic epoch_newer(logic [EPOCH_W-1:0] a, logic [EPOCH_W-1:0] b);
    logic [EPOCH_W-1:0] diff;
    diff = a - b;
    epoch_newer = (diff != '0) && !diff[EPOCH_W-1];
  endfunction

  // Place the received message against both rounds
  assign rx_peer_same = rx_epoch == peer_epoch_q;
  assign rx_peer_newer = epoch_newer(rx_epoch, peer_epoch_q);
  assign rx_own_round = (state_q == LS_RESYNC) && (rx_epoch == epoch_q);

  // Keep SEQ_SYNC and DRAINED of the peer's newest round, once the peer's PARAM has shown that
  // nothing of an older session is still on the way
  assign peer_take = (running || peer_seen_q) && (rx_sync || (rx_drained && !rx_lp_drained)) &&
      (rx_peer_newer || rx_peer_same);

  // Join the peer's round when it is ahead, otherwise start the next one
  assign peer_ahead = epoch_newer(peer_epoch_q, epoch_q);
  assign next_epoch = peer_ahead ? peer_epoch_q : epoch_q + 1'b1;

  // Offer the round's messages in protocol order
  assign send_sync = (state_q == LS_RESYNC) && !sync_sent_q;
  assign send_drained = (state_q == LS_RESYNC) && sync_sent_q && !drained_sent_q && rp_lsm_empty;
  assign send_init    = (state_q == LS_RESYNC) && snapped_q && !snap_q &&
      (init_idx_q != POOL_IDX_DONE);
  assign send_done    = (state_q == LS_RESYNC) && (init_idx_q == POOL_IDX_DONE) && (&loaded_q) &&
      !done_sent_q;

  // Pad the advertised counts to every index value. The index rests past the last pool once every CRD_INIT
  // is sent, and reads zero there.
  always_comb begin
    init_table            = '0;
    init_table[POOLS-1:0] = crd_lsm_init;
  end

  always_comb begin
    tx_crd_body       = '0;
    tx_crd_body.pool  = qd_pool_e'(init_idx_q);
    tx_crd_body.count = init_table[init_idx_q];
  end

  // Snapshot the free entries once DRAINED has gone both ways
  assign snap_now = (state_q == LS_RESYNC) && drained_sent_q && peer_drained_q &&
      (peer_epoch_q == epoch_q) && !snapped_q;

  // Hand the peer's SEQ_SYNC to the replay unit in the round it belongs to
  assign sync_now = (state_q == LS_RESYNC) && peer_sync_q && (peer_epoch_q == epoch_q) &&
      !sync_taken_q && !fr_st_link_fall;

  // Own round, cleared at every round start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q        <= '0;
      sync_sent_q    <= 1'b0;
      sync_taken_q   <= 1'b0;
      drained_sent_q <= 1'b0;
      snapped_q      <= 1'b0;
      init_idx_q     <= '0;
      loaded_q       <= '0;
      done_sent_q    <= 1'b0;
      done_rcvd_q    <= 1'b0;
    end else if (lreset_enter) begin
      epoch_q        <= '0;
      sync_sent_q    <= 1'b0;
      sync_taken_q   <= 1'b0;
      drained_sent_q <= 1'b0;
      snapped_q      <= 1'b0;
      init_idx_q     <= '0;
      loaded_q       <= '0;
      done_sent_q    <= 1'b0;
      done_rcvd_q    <= 1'b0;
    end else if (round_begin) begin
      epoch_q        <= next_epoch;
      sync_sent_q    <= 1'b0;
      sync_taken_q   <= 1'b0;
      drained_sent_q <= 1'b0;
      snapped_q      <= 1'b0;
      init_idx_q     <= '0;
      loaded_q       <= '0;
      done_sent_q    <= 1'b0;
      done_rcvd_q    <= 1'b0;
    end else begin
      if (tx_push && send_sync) begin
        sync_sent_q <= 1'b1;
      end
      if (sync_now) begin
        sync_taken_q <= 1'b1;
      end
      if (tx_push && send_drained) begin
        drained_sent_q <= 1'b1;
      end
      if (snap_now) begin
        snapped_q <= 1'b1;
      end
      if (tx_push && send_init) begin
        init_idx_q <= init_idx_q + 1'b1;
      end
      if (rx_init && rx_own_round) begin
        loaded_q[rx_pool] <= 1'b1;
      end
      if (tx_push && send_done) begin
        done_sent_q <= 1'b1;
      end
      if (rx_done && rx_own_round) begin
        done_rcvd_q <= 1'b1;
      end
    end
  end

  // Hold the sent ack near the number of this die's SEQ_SYNC until the peer's SEQ_SYNC of the round is
  // taken. A peer that is still active keeps sending new flits, and without the hold it could free 192
  // flits past that number, so that a late SEQ_SYNC would alias into its window. A hold that is still
  // set when a later round starts keeps its number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_hold_q <= 1'b0;
    end else if (lreset_enter || sync_now) begin
      ack_hold_q <= 1'b0;
    end else if (round_begin) begin
      ack_hold_q <= 1'b1;
    end
  end

  // Newest round of the peer. Its SEQ_SYNC and DRAINED can arrive before this die starts it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_epoch_q   <= '0;
      peer_sync_q    <= 1'b0;
      peer_drained_q <= 1'b0;
    end else if (lreset_enter) begin
      peer_epoch_q   <= '0;
      peer_sync_q    <= 1'b0;
      peer_drained_q <= 1'b0;
    end else if (peer_take) begin
      peer_epoch_q   <= rx_epoch;
      peer_sync_q    <= (peer_sync_q && rx_peer_same) || rx_sync;
      peer_drained_q <= (peer_drained_q && rx_peer_same) || rx_drained;
    end
  end

  always_ff @(posedge clk) begin
    if (peer_take && rx_sync) begin
      peer_sync_seq_q <= rx_seq;
    end
  end

  // Registered pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_valid_q <= 1'b0;
      snap_q       <= 1'b0;
      load_valid_q <= 1'b0;
    end else begin
      sync_valid_q <= sync_now && !lreset_enter;
      snap_q       <= snap_now && !lreset_enter;
      load_valid_q <= rx_init && rx_own_round && !lreset_enter;
    end
  end

  always_ff @(posedge clk) begin
    if (sync_now) begin
      sync_seq_q <= peer_sync_seq_q;
    end
    if (rx_init) begin
      load_pool_q  <= rx_pool;
      load_count_q <= rx_count;
    end
  end

endmodule
