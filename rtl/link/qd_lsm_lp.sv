// Low-power entry, drain and wake

module qd_lsm_lp
  import qd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              cfg_lp_req,
    input logic              cfg_lp_wake,
    input logic       [15:0] cfg_lp_idle,
    input logic       [15:0] cfg_lp_drain,
    input qd_lstate_e        state_q,
    input logic              go_retrain,
    input logic              lreset_enter,

    // Low-power messages of the current epoch
    input logic                rx_lp_req,
    input logic                rx_lp_ack,
    input logic                rx_lp_nak,
    input logic                rx_lp_drained,
    input logic [   SEQ_W-1:0] rx_lp_drained_seq,
    input logic [LP_TAG_W-1:0] rx_lp_tag,
    input logic                role,

    // Drain state of this die
    input logic             die_quiet,
    input logic             port_wait,
    input logic [SEQ_W-1:0] rp_lsm_next_seq,
    input logic [SEQ_W-1:0] rp_lsm_tx_next,

    // Message offered to the sideband
    output logic                       lp_tx_valid,
    output qd_sb_type_e                lp_tx_type,
    output logic        [   SEQ_W-1:0] lp_tx_seq,
    output logic        [LP_TAG_W-1:0] lp_tx_tag,
    input  logic                       lp_tx_taken,

    // Transitions
    output logic lp_go_drain,
    output logic lp_go_active,
    output logic lp_go_sleep,
    output logic lp_wake,

    output qd_lp_result_e lp_result,
    output logic          lp_event
);

  localparam int unsigned NUM_W = LP_TAG_W - 1;
  localparam int unsigned CALM_CYCLES = 64;
  localparam int unsigned CALM_W = $clog2(CALM_CYCLES + 1);
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam logic [QUIET_W-1:0] QUIET_DONE = QUIET_W'(QUIET_CYCLES);
  localparam logic [CALM_W-1:0] CALM_DONE = CALM_W'(CALM_CYCLES);

  logic                         active;
  logic                         draining;
  logic                         sleeping;
  logic                         leave;

  // Requests and answers
  logic          [  CALM_W-1:0] calm_q;
  logic          [ TIMER_W-1:0] idle_q;
  logic                         busy;
  logic                         idle_due;
  logic                         sw_pend_q;
  logic                         req_pend_q;
  logic                         ack_pend_q;
  logic                         nak_pend_q;
  logic                         asked_q;
  logic          [   NUM_W-1:0] req_num_q;
  logic          [LP_TAG_W-1:0] req_tag;
  logic          [LP_TAG_W-1:0] drain_tag_q;
  logic          [LP_TAG_W-1:0] nak_tag_q;
  logic                         rx_ours;
  logic                         rx_this_drain;
  logic                         host_wins;
  logic                         answer_ack;
  logic                         answer_nak;
  logic                         ack_taken;
  logic                         ack_port;
  logic                         refused;

  // Drain
  logic          [ TIMER_W-1:0] drain_q;
  logic                         quiet_q;
  logic          [ QUIET_W-1:0] quiet_run_q;
  logic          [   SEQ_W-1:0] seq_late_q     [2];
  logic          [   SEQ_W-1:0] quiet_seq_q;
  logic                         drained_pend_q;
  logic                         drained_sent_q;
  logic          [   SEQ_W-1:0] drained_seq_q;
  logic                         drained_due;
  logic                         peer_drained_q;
  logic          [   SEQ_W-1:0] peer_seq_q;
  logic                         abandon_timer;
  logic                         abandon_port;
  logic                         abandon_peer;
  logic                         abandon;
  logic                         sleep;

  // Results
  logic                         result_valid;
  qd_lp_result_e                result_next;
  qd_lp_result_e                result_q;
  logic                         event_q;
  logic                         woken_q;

  assign active = (state_q == LS_ACTIVE);
  assign draining = (state_q == LS_LP_DRAIN);
  assign sleeping = (state_q == LS_LP);
  assign leave = go_retrain || lreset_enter;

  // Count quiet cycles at the ports and in the whole die
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calm_q <= '0;
      idle_q <= '0;
    end else begin
      if (port_wait || !active) begin
        calm_q <= '0;
      end else if (calm_q != CALM_DONE) begin
        calm_q <= calm_q + 1'b1;
      end
      if (!active || !quiet_q || port_wait || req_pend_q || asked_q || result_valid) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  assign busy = port_wait || (calm_q != CALM_DONE);

  // Name every attempt by its requester and request number. An answer counts only for the request it
  // names, and a DRAINED or LP_NAK only for the drain it names, so that a message of an abandoned attempt
  // never acts on a newer one.
  assign req_tag = {role, req_num_q};
  assign rx_ours = asked_q && (rx_lp_tag == req_tag);
  assign rx_this_drain = (rx_lp_tag == drain_tag_q);
  assign idle_due = (cfg_lp_idle != '0) && (idle_q >= cfg_lp_idle);

  // Answer the peer's request in the active state. Requests that cross are joined into the host's
  // attempt: a host that has asked ignores the home's request, and a home that has asked answers the
  // host's and withdraws its own.
  assign host_wins = asked_q && (role == ROLE_HOST);
  assign answer_ack = active && rx_lp_req && !busy && !host_wins;
  assign answer_nak = active && rx_lp_req && busy && !host_wins;

  // Take the peer's answer to this die's request. A request that waits at a port by then abandons at once.
  assign ack_taken = active && rx_ours && rx_lp_ack && !port_wait;
  assign ack_port = active && rx_ours && rx_lp_ack && port_wait;
  assign refused = active && rx_ours && rx_lp_nak;

  assign lp_go_drain = answer_ack || ack_taken;

  // Abandon the drain on its timer, on a request at a closed port, or when the peer abandons
  assign abandon_timer = draining && (drain_q >= cfg_lp_drain);
  assign abandon_port = draining && port_wait;
  assign abandon_peer = draining && rx_lp_nak && rx_this_drain;
  assign abandon = abandon_timer || abandon_port || abandon_peer;
  assign lp_go_active = abandon;

  // Send DRAINED whenever this die is quiet with a receive sequence not yet reported
  assign drained_due = draining && quiet_q && !drained_pend_q &&
      (!drained_sent_q || (drained_seq_q != quiet_seq_q));

  // Stop when both dies reported DRAINED after the last flit either sent, and nothing has changed since
  assign sleep = draining && !abandon && quiet_q && drained_sent_q && !drained_pend_q && !ack_pend_q &&
      !nak_pend_q && (drained_seq_q == rp_lsm_next_seq) && (quiet_seq_q == rp_lsm_next_seq) &&
      peer_drained_q && (peer_seq_q == rp_lsm_tx_next);
  assign lp_go_sleep = sleep;

  assign lp_wake = sleeping && (cfg_lp_wake || port_wait || (rx_lp_nak && rx_this_drain));

  // Pending requests and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_pend_q  <= 1'b0;
      req_pend_q <= 1'b0;
      ack_pend_q <= 1'b0;
      nak_pend_q <= 1'b0;
      asked_q    <= 1'b0;
      req_num_q  <= '0;
    end else if (leave) begin
      sw_pend_q  <= 1'b0;
      req_pend_q <= 1'b0;
      ack_pend_q <= 1'b0;
      nak_pend_q <= 1'b0;
      asked_q    <= 1'b0;
    end else begin
      if (cfg_lp_req) begin
        sw_pend_q <= 1'b1;
      end else if (active && !req_pend_q && !asked_q && (sw_pend_q || idle_due)) begin
        sw_pend_q <= 1'b0;
      end

      // Drop an unsent request once the die drains for the peer's, and number each new one
      if (lp_go_drain) begin
        req_pend_q <= 1'b0;
      end else if (active && !req_pend_q && !asked_q && (sw_pend_q || idle_due)) begin
        req_pend_q <= 1'b1;
        req_num_q  <= req_num_q + 1'b1;
      end else if (lp_tx_taken && lp_tx_type == SB_LP_REQ) begin
        req_pend_q <= 1'b0;
      end

      if (lp_tx_taken && lp_tx_type == SB_LP_REQ) begin
        asked_q <= 1'b1;
      end else if (ack_taken || ack_port || refused || answer_nak || !active) begin
        // A refusal of the peer's request withdraws this die's own, so that a crossing LP_ACK to it does not
        // start a drain that the refused peer has already left
        asked_q <= 1'b0;
      end

      if (answer_ack) begin
        ack_pend_q <= 1'b1;
      end else if (lp_tx_taken && lp_tx_type == SB_LP_ACK) begin
        ack_pend_q <= 1'b0;
      end

      if (answer_nak || ack_port || abandon_timer || abandon_port) begin
        nak_pend_q <= 1'b1;
      end else if (lp_tx_taken && lp_tx_type == SB_LP_NAK) begin
        nak_pend_q <= 1'b0;
      end
    end
  end

  // Tags of the current drain and of the pending LP_NAK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_tag_q <= '0;
      nak_tag_q   <= '0;
    end else begin
      if (answer_ack) begin
        drain_tag_q <= rx_lp_tag;
      end else if (ack_taken) begin
        drain_tag_q <= req_tag;
      end
      if (answer_nak || ack_port) begin
        nak_tag_q <= rx_lp_tag;
      end else if (abandon_timer || abandon_port) begin
        nak_tag_q <= drain_tag_q;
      end
    end
  end

  // Drain timer, quiet snapshot and the DRAINED exchange
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q        <= '0;
      quiet_q        <= 1'b0;
      quiet_run_q    <= '0;
      drained_pend_q <= 1'b0;
      drained_sent_q <= 1'b0;
      peer_drained_q <= 1'b0;
    end else begin
      // Count quiet cycles in a row, again from the start of a drain. A message the packer took just before
      // the count began reaches the replay buffer within a few flit periods, and the last request that a port
      // can take before it closes reaches the registered idle flags in the drain's first cycle, so sixteen
      // cycles make the quiet state exact.
      if (!die_quiet || lp_go_drain) begin
        quiet_run_q <= '0;
      end else if (quiet_run_q != QUIET_DONE) begin
        quiet_run_q <= quiet_run_q + 1'b1;
      end
      quiet_q <= die_quiet && (quiet_run_q == QUIET_DONE) && !lp_go_drain;
      if (!draining || leave) begin
        drain_q        <= '0;
        drained_pend_q <= 1'b0;
        drained_sent_q <= 1'b0;
        peer_drained_q <= 1'b0;
      end else begin
        if (drain_q != '1) begin
          drain_q <= drain_q + 1'b1;
        end
        if (drained_due) begin
          drained_pend_q <= 1'b1;
        end else if (lp_tx_taken && lp_tx_type == SB_DRAINED) begin
          drained_pend_q <= 1'b0;
          drained_sent_q <= 1'b1;
        end
        if (rx_lp_drained && rx_this_drain) begin
          peer_drained_q <= 1'b1;
        end
      end
    end
  end

  // Pair the quiet flag with a receive sequence number no newer than the state it shows. The flag arrives a
  // register after the receive queues' counts, and a committed flit can reach those counts a cycle after the
  // number moves, so the number is delayed by two cycles.
  always_ff @(posedge clk) begin
    seq_late_q[0] <= rp_lsm_next_seq;
    seq_late_q[1] <= seq_late_q[0];
    quiet_seq_q   <= seq_late_q[1];
    if (drained_due) begin
      drained_seq_q <= quiet_seq_q;
    end
    if (rx_lp_drained && rx_this_drain) begin
      peer_seq_q <= rx_lp_drained_seq;
    end
  end

  // Offer one message at a time, answers first
  always_comb begin
    lp_tx_valid = 1'b1;
    lp_tx_type  = SB_LP_NAK;
    lp_tx_seq   = '0;
    lp_tx_tag   = drain_tag_q;
    if (nak_pend_q) begin
      lp_tx_type = SB_LP_NAK;
      lp_tx_tag  = nak_tag_q;
    end else if (ack_pend_q) begin
      lp_tx_type = SB_LP_ACK;
    end else if (req_pend_q) begin
      lp_tx_type = SB_LP_REQ;
      lp_tx_tag  = req_tag;
    end else if (drained_pend_q) begin
      lp_tx_type = SB_DRAINED;
      lp_tx_seq  = drained_seq_q;
    end else begin
      lp_tx_valid = 1'b0;
    end
  end

  // Record the outcome of every attempt
  always_comb begin
    result_valid = 1'b1;
    result_next  = LP_NONE;
    if (sleeping && (lp_wake || leave) && !woken_q) begin
      result_next = LP_WOKEN;
    end else if (sleeping) begin
      result_valid = 1'b0;
    end else if (draining && leave) begin
      result_next = LP_PEER;
    end else if (abandon_timer) begin
      result_next = LP_TIMEOUT;
    end else if (abandon_port || ack_port) begin
      result_next = LP_PORT;
    end else if (abandon_peer) begin
      result_next = LP_PEER;
    end else if (refused) begin
      result_next = LP_REFUSED;
    end else if (sleep) begin
      result_next = LP_ENTERED;
    end else begin
      result_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= LP_NONE;
      event_q  <= 1'b0;
      woken_q  <= 1'b0;
    end else begin
      event_q <= result_valid;
      woken_q <= sleeping && (woken_q || result_valid);
      if (result_valid) begin
        result_q <= result_next;
      end
    end
  end

  assign lp_result = result_q;
  assign lp_event  = event_q;

endmodule
