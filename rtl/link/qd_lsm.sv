// Link state machine

module qd_lsm
  import qd_pkg::*;
#(
    parameter int unsigned RESYNC_TIMEOUT = 4096
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       role,
    input  qd_cfg_t    cfg,
    output qd_ls_sts_t lsm_flt_sts,
    output qd_ls_evt_t lsm_flt_evt,

    // PHY
    output logic [HALF_W-1:0] phy_tx_data,
    output logic              phy_tx_valid,
    input  logic [HALF_W-1:0] phy_rx_data,
    input  logic              phy_rx_valid,
    input  logic              phy_link_up,
    input  logic              phy_width_x8,
    output logic              phy_retrain_req,
    input  logic              phy_retrain_ack,

    // Sideband
    output logic [SB_W-1:0] sb_tx_msg,
    output logic            sb_tx_valid,
    input  logic            sb_tx_ready,
    input  logic [SB_W-1:0] sb_rx_msg,
    input  logic            sb_rx_valid,

    // Transmit pipeline
    output logic              lsm_tx_adv,
    input  logic              cc_lsm_valid_s5,
    input  logic              cc_lsm_half1_s5,
    input  logic [HALF_W-1:0] cc_lsm_data_s5,

    // Receive pipeline
    output logic              lsm_rx_valid_r1,
    output logic              lsm_rx_half1_r1,
    output logic [HALF_W-1:0] lsm_rx_data_r1,

    // Replay unit
    output logic             lsm_rp_active,
    output logic             lsm_rp_flush,
    output logic             lsm_rp_sync_valid,
    output logic             lsm_rp_ack_hold,
    output logic [SEQ_W-1:0] lsm_rp_sync_seq,
    input  logic [SEQ_W-1:0] rp_lsm_next_seq,
    input  logic             rp_lsm_empty,
    input  logic             rp_lsm_retrain_req,
    input  logic             rp_lsm_fatal,
    input  logic             rp_lsm_bad_stream,

    // Credit pools
    output logic                            lsm_crd_snap,
    output logic                            lsm_crd_load_valid,
    output qd_pool_e                        lsm_crd_load_pool,
    output logic     [CRD_W-1:0]            lsm_crd_load_count,
    output logic                            lsm_crd_clear,
    input  logic     [POOLS-1:0][CRD_W-1:0] crd_lsm_init,
    input  logic                            crd_lsm_overflow,

    // Unpacker, packer and protocol units
    output logic lsm_up_flush,
    input  logic up_lsm_bad_encoding,
    output logic lsm_pk_flush,
    output logic lsm_cp_active,
    output logic lsm_cp_link_reset,
    input  logic cp_lsm_overflow,
    input  logic ax_lsm_overflow,
    input  logic st_lsm_overflow,

    // Low power
    input  logic             rp_lsm_acked,
    input  logic [SEQ_W-1:0] rp_lsm_tx_next,
    input  logic             crd_lsm_ret_pending,
    input  logic             cp_lsm_idle,
    input  logic             ax_lsm_idle,
    input  logic             st_lsm_idle,
    input  logic [      1:0] tx_lsm_req_valid,
    output logic             lsm_cp_closed,

    // Request pins, watched while the ports are closed
    input logic [1:0] rq_req_valid,
    input logic       mc_snp_valid,
    input logic       s_axi_awvalid,
    input logic       s_axi_arvalid,
    input logic       st_in_valid
);

  localparam int unsigned PARAM_PERIOD = 64;
  localparam int unsigned PARAM_TIMER_W = $clog2(PARAM_PERIOD);
  localparam int unsigned TIMEOUT_W = $clog2(RESYNC_TIMEOUT + 1);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_LAST = TIMEOUT_W'(RESYNC_TIMEOUT - 1);

  // Framing and sideband
  logic                              fr_st_link_up;
  logic                              fr_st_link_rise;
  logic                              fr_st_link_fall;
  logic                              fr_st_width_x8;
  logic                              fr_st_tx_nak;
  logic                              st_sb_tx_valid;
  qd_sb_msg_t                        st_sb_tx_msg;
  logic                              sb_st_tx_ready;
  logic                              sb_st_rx_valid;
  qd_sb_msg_t                        sb_st_rx_msg;

  // State
  qd_lstate_e                        state_q;
  qd_lstate_e                        state_d;
  logic                              fresh_q;
  logic                              fresh_d;
  logic                              active_q;
  logic                              closed_q;
  logic                              framed_q;

  // Low power
  logic                              die_quiet;
  logic                              port_wait;

  // Parameter exchange
  logic                              peer_seen_q;
  logic                              seen_sent_q;
  logic                              seen_rcvd_q;
  logic                              param_pend_q;
  logic          [PARAM_TIMER_W-1:0] param_timer_q;
  logic                              config_bad_q;

  // Resynchronization round
  logic          [      EPOCH_W-1:0] epoch_q;
  logic          [        POOLS-1:0] loaded_q;
  logic                              done_sent_q;
  logic                              done_rcvd_q;
  logic                              ack_hold_q;

  // Retrain
  logic                              retrain_req_q;
  logic                              retrain_asked_q;
  logic          [    TIMEOUT_W-1:0] timer_q;
  logic                              timer_fired_q;
  logic          [              3:0] fail_count_q;

  // Link reset
  qd_fatal_e                         last_fatal_q;
  logic                              error_pend_q;
  qd_fatal_e                         error_cause_q;

  // Registered outputs
  logic                              sync_valid_q;
  logic          [        SEQ_W-1:0] sync_seq_q;
  logic                              snap_q;
  logic                              load_valid_q;
  qd_pool_e                          load_pool_q;
  logic          [        CRD_W-1:0] load_count_q;
  logic                              link_reset_q;
  qd_ls_evt_t                        evt_q;

  // Decode
  logic                              rx_param;
  logic                              rx_error;
  logic                              rx_sync;
  logic                              rx_drained;
  logic                              rx_init;
  logic                              rx_done;
  qd_sb_param_t                      rx_param_body;
  qd_sb_crd_t                        rx_crd_body;
  logic                              in_setup;
  logic                              running;
  logic                              peer_ahead;

  // Transitions
  logic                              param_done;
  logic                              link_ready;
  logic                              round_start;
  logic                              round_restart;
  logic                              go_active;
  logic                              go_retrain;
  logic                              local_fatal;
  qd_fatal_e                         local_cause;
  logic                              peer_reset;
  logic                              peer_error;
  logic                              lreset_enter;
  logic                              timer_expire;
  logic          [              3:0] fail_count_next;
  logic                              round_fail;
  logic                              retrain_fatal;
  logic                              retrain_trigger;
  logic                              framing_trigger;

  // Sideband transmit
  logic                              send_error;
  logic                              send_param;
  logic                              send_sync;
  logic                              send_drained;
  logic                              send_init;
  logic                              send_done;
  logic                              tx_push;
  logic                              lp_state;
  logic                              send_lp;
  logic                              rx_lp_req;
  logic                              rx_lp_ack;
  logic                              rx_lp_nak;
  logic                              rx_lp_drained;
  logic                              rx_lp_epoch;
  logic                              lp_tx_valid;
  qd_sb_type_e                       lp_tx_type;
  logic          [        SEQ_W-1:0] lp_tx_seq;
  logic          [     LP_TAG_W-1:0] lp_tx_tag;
  logic                              lp_go_drain;
  logic                              lp_go_active;
  logic                              lp_go_sleep;
  logic                              lp_wake;
  qd_lp_result_e                     lp_result;
  logic                              lp_event;
  qd_sb_param_t                      tx_param_body;
  qd_sb_crd_t                        tx_crd_body;

  qd_lsm_phy u_phy (
      .clk            (clk),
      .rst_n          (rst_n),
      .phy_tx_data    (phy_tx_data),
      .phy_tx_valid   (phy_tx_valid),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_valid   (phy_rx_valid),
      .phy_link_up    (phy_link_up),
      .phy_width_x8   (phy_width_x8),
      .lsm_tx_adv     (lsm_tx_adv),
      .cc_lsm_valid_s5(cc_lsm_valid_s5),
      .cc_lsm_half1_s5(cc_lsm_half1_s5),
      .cc_lsm_data_s5 (cc_lsm_data_s5),
      .st_fr_tx_stop  (state_q == LS_LP),
      .lsm_rx_valid_r1(lsm_rx_valid_r1),
      .lsm_rx_half1_r1(lsm_rx_half1_r1),
      .lsm_rx_data_r1 (lsm_rx_data_r1),
      .fr_st_link_up  (fr_st_link_up),
      .fr_st_link_rise(fr_st_link_rise),
      .fr_st_link_fall(fr_st_link_fall),
      .fr_st_width_x8 (fr_st_width_x8),
      .fr_st_tx_nak   (fr_st_tx_nak)
  );

  qd_lsm_sb u_sb (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_tx_msg     (sb_tx_msg),
      .sb_tx_valid   (sb_tx_valid),
      .sb_tx_ready   (sb_tx_ready),
      .sb_rx_msg     (sb_rx_msg),
      .sb_rx_valid   (sb_rx_valid),
      .st_sb_tx_valid(st_sb_tx_valid),
      .st_sb_tx_msg  (st_sb_tx_msg),
      .sb_st_tx_ready(sb_st_tx_ready),
      .sb_st_rx_valid(sb_st_rx_valid),
      .sb_st_rx_msg  (sb_st_rx_msg)
  );

  qd_lsm_round u_round (
      .clk            (clk),
      .rst_n          (rst_n),
      .state_q        (state_q),
      .running        (running),
      .peer_seen_q    (peer_seen_q),
      .lreset_enter   (lreset_enter),
      .round_begin    (round_start || round_restart),
      .fr_st_link_fall(fr_st_link_fall),
      .rp_lsm_empty   (rp_lsm_empty),
      .rx_sync        (rx_sync),
      .rx_drained     (rx_drained),
      .rx_lp_drained  (rx_lp_drained),
      .rx_init        (rx_init),
      .rx_done        (rx_done),
      .rx_epoch       (sb_st_rx_msg.epoch),
      .rx_seq         (sb_st_rx_msg.payload[SEQ_W-1:0]),
      .rx_pool        (rx_crd_body.pool),
      .rx_count       (rx_crd_body.count),
      .tx_push        (tx_push),
      .crd_lsm_init   (crd_lsm_init),
      .send_sync      (send_sync),
      .send_drained   (send_drained),
      .send_init      (send_init),
      .send_done      (send_done),
      .tx_crd_body    (tx_crd_body),
      .epoch_q        (epoch_q),
      .loaded_q       (loaded_q),
      .done_sent_q    (done_sent_q),
      .done_rcvd_q    (done_rcvd_q),
      .peer_ahead     (peer_ahead),
      .ack_hold_q     (ack_hold_q),
      .sync_valid_q   (sync_valid_q),
      .sync_seq_q     (sync_seq_q),
      .snap_q         (snap_q),
      .load_valid_q   (load_valid_q),
      .load_pool_q    (load_pool_q),
      .load_count_q   (load_count_q)
  );

  // Decode the received message
  assign rx_param = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_PARAM;
  assign rx_error = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_ERROR;
  assign rx_sync = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_SEQ_SYNC;
  assign rx_drained = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_DRAINED;
  assign rx_init = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_CRD_INIT;
  assign rx_done = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_CRD_DONE;
  assign rx_param_body = qd_sb_param_t'(sb_st_rx_msg.payload);
  assign rx_crd_body = qd_sb_crd_t'(sb_st_rx_msg.payload);

  // Low-power messages belong to the current epoch. A DRAINED of that epoch outside resynchronization
  // reports a drain.
  assign lp_state = (state_q == LS_ACTIVE) || (state_q == LS_LP_DRAIN) || (state_q == LS_LP);
  assign rx_lp_epoch = lp_state && (sb_st_rx_msg.epoch == epoch_q);
  assign rx_lp_req = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_LP_REQ && rx_lp_epoch;
  assign rx_lp_ack = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_LP_ACK && rx_lp_epoch;
  assign rx_lp_nak = sb_st_rx_valid && sb_st_rx_msg.mtype == SB_LP_NAK && rx_lp_epoch;
  assign rx_lp_drained = rx_drained && rx_lp_epoch;

  // Split setup (reset, link reset, parameter exchange) from the running link
  assign in_setup = (state_q == LS_RESET) || (state_q == LS_LRESET) || (state_q == LS_PARAM);
  assign running = !in_setup;

  // Leave parameter exchange once both sides know they were seen
  assign param_done = (state_q == LS_PARAM) && seen_sent_q && seen_rcvd_q && !config_bad_q;

  // A round needs the link up on a known flit boundary
  assign link_ready = fr_st_link_up && framed_q && !fr_st_link_fall;
  assign round_start = ((state_q == LS_RETRAIN) || param_done) && link_ready;
  assign round_restart = ((state_q == LS_RESYNC) || lp_state) && peer_ahead && fr_st_link_up &&
      !fr_st_link_fall;
  assign go_retrain = ((state_q == LS_RESYNC) || lp_state) && fr_st_link_fall;
  assign go_active     = (state_q == LS_RESYNC) && (&loaded_q) && done_sent_q && done_rcvd_q &&
      !peer_ahead && !fr_st_link_fall;

  // Count cycles in resynchronization against the timeout
  assign timer_expire = (state_q == LS_RESYNC) && (timer_q == TIMEOUT_LAST) && !timer_fired_q;
  // A round also fails when the replay unit asks for a retrain before it is active. Otherwise a link that
  // loses every flit one way would retrain forever, because each retrain restarts the timeout.
  assign round_fail = timer_expire || ((state_q == LS_RESYNC) && rp_lsm_retrain_req);
  assign fail_count_next = fail_count_q + 1'b1;
  assign retrain_fatal = round_fail && (fail_count_next >= cfg.retrain_limit);

  // Pick the cause of a local fatal error
  always_comb begin
    local_fatal = running;
    local_cause = FATAL_NONE;
    if (rp_lsm_fatal) begin
      local_cause = FATAL_RB_UNCORR;
    end else if (rp_lsm_bad_stream || up_lsm_bad_encoding) begin
      local_cause = FATAL_ENCODING;
    end else if (crd_lsm_overflow || cp_lsm_overflow || ax_lsm_overflow || st_lsm_overflow) begin
      local_cause = FATAL_CRD_OVF;
    end else if (retrain_fatal) begin
      local_cause = FATAL_RETRAIN;
    end else if (!cfg.sw_link_reset) begin
      local_fatal = 1'b0;
    end
  end

  assign peer_reset = running && rx_param && !rx_param_body.peer_seen;
  assign peer_error = running && rx_error;
  assign lreset_enter = local_fatal || peer_reset || peer_error;

  // Ask the PHY to retrain, also to find the flit boundary again after a link reset
  assign framing_trigger = (state_q == LS_RETRAIN) && fr_st_link_up && !framed_q &&
      !fr_st_link_rise;
  assign retrain_trigger = !retrain_asked_q && !lreset_enter && (framing_trigger ||
      (((state_q == LS_RESYNC) || (state_q == LS_ACTIVE)) && fr_st_link_up &&
       (rp_lsm_retrain_req || cfg.sw_retrain || timer_expire)) || (lp_wake && fr_st_link_up));

  // Choose the next sideband message, one a cycle, in protocol order
  assign send_error = (state_q == LS_LRESET) && error_pend_q;
  assign send_param = (state_q == LS_PARAM) && param_pend_q;
  assign send_lp = lp_state && lp_tx_valid;

  always_comb begin
    tx_param_body           = '0;
    tx_param_body.role      = role;
    tx_param_body.peer_seen = peer_seen_q;
    tx_param_body.version   = PROTO_VERSION;
    tx_param_body.x16_ok    = 1'b1;
    tx_param_body.x8_ok     = 1'b1;

    st_sb_tx_valid          = 1'b1;
    st_sb_tx_msg            = '0;
    st_sb_tx_msg.epoch      = epoch_q;
    if (send_error) begin
      st_sb_tx_msg.mtype   = SB_ERROR;
      st_sb_tx_msg.epoch   = '0;
      st_sb_tx_msg.payload = 24'(error_cause_q);
    end else if (send_param) begin
      st_sb_tx_msg.mtype   = SB_PARAM;
      st_sb_tx_msg.epoch   = '0;
      st_sb_tx_msg.payload = 24'(tx_param_body);
    end else if (send_sync) begin
      st_sb_tx_msg.mtype   = SB_SEQ_SYNC;
      st_sb_tx_msg.payload = 24'(rp_lsm_next_seq);
    end else if (send_drained) begin
      st_sb_tx_msg.mtype = SB_DRAINED;
    end else if (send_init) begin
      st_sb_tx_msg.mtype   = SB_CRD_INIT;
      st_sb_tx_msg.payload = 24'(tx_crd_body);
    end else if (send_done) begin
      st_sb_tx_msg.mtype = SB_CRD_DONE;
    end else if (send_lp) begin
      st_sb_tx_msg.mtype   = lp_tx_type;
      st_sb_tx_msg.payload = 24'({lp_tx_tag, lp_tx_seq});
    end else begin
      st_sb_tx_valid = 1'b0;
    end
  end

  assign tx_push = st_sb_tx_valid && sb_st_tx_ready;

  // Next link state
  always_comb begin
    state_d = state_q;
    fresh_d = fresh_q;
    if (lreset_enter) begin
      state_d = LS_LRESET;
      fresh_d = 1'b1;
    end else begin
      case (state_q)
        LS_RESET: state_d = LS_PARAM;
        LS_LRESET: begin
          if (!error_pend_q || tx_push) begin
            state_d = LS_PARAM;
          end
        end
        LS_PARAM: begin
          if (round_start) begin
            state_d = LS_RESYNC;
            fresh_d = 1'b0;
          end else if (param_done) begin
            state_d = LS_RETRAIN;
          end
        end
        LS_RETRAIN: begin
          if (round_start) begin
            state_d = LS_RESYNC;
            fresh_d = 1'b0;
          end
        end
        LS_RESYNC: begin
          if (go_retrain) begin
            state_d = LS_RETRAIN;
          end else if (go_active) begin
            state_d = LS_ACTIVE;
          end
        end
        LS_ACTIVE: begin
          if (go_retrain) begin
            state_d = LS_RETRAIN;
          end else if (round_restart) begin
            state_d = LS_RESYNC;
          end else if (lp_go_drain) begin
            state_d = LS_LP_DRAIN;
          end
        end
        LS_LP_DRAIN: begin
          if (go_retrain) begin
            state_d = LS_RETRAIN;
          end else if (round_restart) begin
            state_d = LS_RESYNC;
          end else if (lp_go_active) begin
            state_d = LS_ACTIVE;
          end else if (lp_go_sleep) begin
            state_d = LS_LP;
          end
        end
        LS_LP: begin
          if (go_retrain) begin
            state_d = LS_RETRAIN;
          end else if (round_restart) begin
            state_d = LS_RESYNC;
          end
        end
        default:  state_d = LS_LRESET;
      endcase
    end
  end

  // Register the link state and the decodes that other units read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= LS_RESET;
      fresh_q  <= 1'b1;
      framed_q <= 1'b0;
      active_q <= 1'b0;
      closed_q <= 1'b0;
    end else begin
      if (fr_st_link_fall || lreset_enter) begin
        framed_q <= 1'b0;
      end else if (fr_st_link_rise) begin
        framed_q <= 1'b1;
      end

      state_q  <= state_d;
      fresh_q  <= fresh_d;
      active_q <= (state_d == LS_ACTIVE) || (state_d == LS_LP_DRAIN);
      closed_q <= (state_d == LS_LP_DRAIN) || (state_d == LS_LP);
    end
  end

  // Parameter exchange
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_seen_q   <= 1'b0;
      seen_sent_q   <= 1'b0;
      seen_rcvd_q   <= 1'b0;
      param_pend_q  <= 1'b1;
      param_timer_q <= '0;
      config_bad_q  <= 1'b0;
    end else if (lreset_enter) begin
      peer_seen_q   <= peer_reset;
      seen_sent_q   <= 1'b0;
      seen_rcvd_q   <= 1'b0;
      param_pend_q  <= 1'b1;
      param_timer_q <= '0;
      config_bad_q  <= 1'b0;
    end else if (in_setup) begin
      param_timer_q <= param_timer_q + 1'b1;
      if (tx_push && send_param) begin
        param_pend_q <= 1'b0;
        if (peer_seen_q) begin
          seen_sent_q <= 1'b1;
        end
      end
      if (param_timer_q == '1 || (rx_param && !peer_seen_q)) begin
        param_pend_q <= 1'b1;
      end
      if (rx_param) begin
        peer_seen_q  <= 1'b1;
        config_bad_q <= (rx_param_body.role == role) || (rx_param_body.version != PROTO_VERSION);
        if (rx_param_body.peer_seen) begin
          seen_rcvd_q <= 1'b1;
        end
      end
    end
  end

  // Retrain request, held until the PHY acknowledges it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_req_q   <= 1'b0;
      retrain_asked_q <= 1'b0;
    end else begin
      if (retrain_trigger) begin
        retrain_req_q <= 1'b1;
      end else if (phy_retrain_ack) begin
        retrain_req_q <= 1'b0;
      end
      if (retrain_trigger) begin
        retrain_asked_q <= 1'b1;
      end else if (fr_st_link_fall) begin
        retrain_asked_q <= 1'b0;
      end
    end
  end

  // Resynchronization timeout and failed retrains in a row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q       <= '0;
      timer_fired_q <= 1'b0;
      fail_count_q  <= '0;
    end else if (lreset_enter) begin
      timer_q       <= '0;
      timer_fired_q <= 1'b0;
      fail_count_q  <= '0;
    end else begin
      // Start the timeout with every round entered from outside resynchronization. A restart from the active
      // state must not inherit the count of an earlier round.
      if (round_start || (round_restart && state_q != LS_RESYNC)) begin
        timer_q       <= '0;
        timer_fired_q <= 1'b0;
      end else if (state_q == LS_RESYNC && !timer_fired_q) begin
        timer_q <= timer_q + 1'b1;
        if (timer_expire) begin
          timer_fired_q <= 1'b1;
        end
      end
      if (go_active) begin
        fail_count_q <= '0;
      end else if (round_fail) begin
        fail_count_q <= fail_count_next;
      end
    end
  end

  // Link reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fatal_q  <= FATAL_NONE;
      error_pend_q  <= 1'b0;
      error_cause_q <= FATAL_NONE;
    end else begin
      if (lreset_enter) begin
        error_pend_q  <= local_fatal;
        error_cause_q <= local_cause;
        if (local_fatal) begin
          last_fatal_q <= local_cause;
        end else if (peer_reset) begin
          last_fatal_q <= FATAL_PEER_RESET;
        end else begin
          last_fatal_q <= FATAL_PEER_ERROR;
        end
      end else if (tx_push && send_error) begin
        error_pend_q <= 1'b0;
      end
      if (in_setup && rx_param && ((rx_param_body.role == role) ||
                                   (rx_param_body.version != PROTO_VERSION))) begin
        last_fatal_q <= FATAL_CONFIG;
      end
    end
  end

  // The die is quiet when nothing waits to be sent, acknowledged, returned, consumed or answered
  assign die_quiet = rp_lsm_acked && !crd_lsm_ret_pending && cp_lsm_idle && ax_lsm_idle && st_lsm_idle &&
      (tx_lsm_req_valid == 2'b00);

  // Note a request offered at a port of this role
  assign port_wait = ((role == ROLE_HOST) && (rq_req_valid != 2'b00)) || ((role == ROLE_HOME) && mc_snp_valid) ||
      s_axi_awvalid || s_axi_arvalid || st_in_valid;

  qd_lsm_lp u_lp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_lp_req(cfg.lp_req),
      .cfg_lp_wake(cfg.lp_wake),
      .cfg_lp_idle(cfg.lp_idle),
      .cfg_lp_drain(cfg.lp_drain),
      .state_q(state_q),
      .go_retrain(go_retrain || round_restart),
      .lreset_enter(lreset_enter),
      .rx_lp_req(rx_lp_req),
      .rx_lp_ack(rx_lp_ack),
      .rx_lp_nak(rx_lp_nak),
      .rx_lp_drained(rx_lp_drained),
      .rx_lp_drained_seq(sb_st_rx_msg.payload[SEQ_W-1:0]),
      .rx_lp_tag(sb_st_rx_msg.payload[SEQ_W+:LP_TAG_W]),
      .role(role),
      .die_quiet(die_quiet),
      .port_wait(port_wait),
      .rp_lsm_next_seq(rp_lsm_next_seq),
      .rp_lsm_tx_next(rp_lsm_tx_next),
      .lp_tx_valid(lp_tx_valid),
      .lp_tx_type(lp_tx_type),
      .lp_tx_seq(lp_tx_seq),
      .lp_tx_tag(lp_tx_tag),
      .lp_tx_taken      (tx_push && send_lp && !send_error && !send_param && !send_sync &&
                         !send_drained && !send_init && !send_done),
      .lp_go_drain(lp_go_drain),
      .lp_go_active(lp_go_active),
      .lp_go_sleep(lp_go_sleep),
      .lp_wake(lp_wake),
      .lp_result(lp_result),
      .lp_event(lp_event)
  );

  // Registered link reset to the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_q <= 1'b0;
    end else begin
      link_reset_q <= lreset_enter;
    end
  end

  // Events for the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q.retrain      <= go_retrain && !lreset_enter;
      evt_q.retrain_fail <= round_fail;
      evt_q.link_reset   <= lreset_enter;
      evt_q.proto_err    <= lreset_enter && local_fatal && local_cause == FATAL_ENCODING;
      evt_q.crd_overflow <= lreset_enter && local_fatal && local_cause == FATAL_CRD_OVF;
      evt_q.peer_reset   <= lreset_enter && !local_fatal && peer_reset;
      evt_q.link_up      <= go_active && !lreset_enter;
      evt_q.lp           <= lp_event;
      evt_q.nak_sent     <= fr_st_tx_nak;
    end
  end

  // Outputs
  assign phy_retrain_req    = retrain_req_q;

  assign lsm_rp_active      = active_q;
  assign lsm_rp_flush       = fresh_q;
  assign lsm_rp_sync_valid  = sync_valid_q;
  assign lsm_rp_sync_seq    = sync_seq_q;
  assign lsm_rp_ack_hold    = ack_hold_q;

  assign lsm_crd_snap       = snap_q;
  assign lsm_crd_load_valid = load_valid_q;
  assign lsm_crd_load_pool  = load_pool_q;
  assign lsm_crd_load_count = load_count_q;
  assign lsm_crd_clear      = fresh_q;

  assign lsm_up_flush       = fresh_q;
  assign lsm_pk_flush       = fresh_q;
  assign lsm_cp_active      = active_q;
  assign lsm_cp_closed      = closed_q;
  assign lsm_cp_link_reset  = link_reset_q;

  always_comb begin
    lsm_flt_sts            = '0;
    lsm_flt_sts.state      = state_q;
    lsm_flt_sts.link_up    = fr_st_link_up;
    lsm_flt_sts.width_x8   = fr_st_width_x8;
    lsm_flt_sts.epoch      = epoch_q;
    lsm_flt_sts.last_fatal = last_fatal_q;
    lsm_flt_sts.lp_result  = lp_result;
  end

  assign lsm_flt_evt = evt_q;

  // Fields used by other units or reserved
  logic unused_bits;
  assign unused_bits = ^{cfg.rp_timeout, cfg.weight_proto, cfg.weight_coh, rx_param_body.rsvd,
                         rx_param_body.x16_ok, rx_param_body.x8_ok, rx_crd_body.rsvd};

endmodule
