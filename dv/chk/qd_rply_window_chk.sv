// Replay window checker for qd_rply

module qd_rply_window_chk
  import qd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             lsm_tx_adv,
    input logic [     15:0] cfg_rp_timeout,
    input logic             lsm_rp_flush,
    input logic             lsm_rp_sync_valid,
    input logic [SEQ_W-1:0] lsm_rp_sync_seq,
    input logic [SEQ_W-1:0] base_q,
    input logic [SEQ_W-1:0] next_q,
    input logic [SEQ_W-1:0] send_q,
    input logic             take_new,
    input logic             ack_progress,
    input logic             timer_expire,
    input logic             peer_valid_r4,
    input logic [SEQ_W-1:0] peer_ack_r4
);

  logic        [SEQ_W-1:0] used;
  logic        [SEQ_W-1:0] ack_span;
  logic        [SEQ_W-1:0] sync_span;
  logic        [SEQ_W-1:0] watch_offset;
  logic                    watch_acked;
  logic                    watch_q;
  logic        [SEQ_W-1:0] watch_seq_q;
  int unsigned             wait_cycles;
  logic        [     15:0] timeout_q;

  assign used = next_q - base_q;

  // Follow the most recent new flit until an ack or a resynchronization covers it
  assign ack_span = peer_ack_r4 + SEQ_W'(1) - base_q;
  assign sync_span = lsm_rp_sync_seq - base_q;
  assign watch_offset = watch_seq_q - base_q;
  assign watch_acked = (lsm_rp_sync_valid && sync_span <= used && watch_offset < sync_span) ||
      (!lsm_rp_sync_valid && peer_valid_r4 && ack_span <= used && watch_offset < ack_span);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q     <= 1'b0;
      watch_seq_q <= '0;
      wait_cycles <= 0;
      timeout_q   <= '0;
    end else begin
      timeout_q <= cfg_rp_timeout;
      if (lsm_rp_flush) begin
        watch_q <= 1'b0;
      end else if (take_new && lsm_tx_adv && !watch_q) begin
        watch_q     <= 1'b1;
        watch_seq_q <= next_q;
      end else if (watch_acked) begin
        watch_q <= 1'b0;
      end

      // Count the cycles without ack progress as the replay timer does. A NAK and a write of the timeout leave
      // the count running.
      if (lsm_rp_flush || used == '0 || ack_progress || timer_expire || lsm_rp_sync_valid) begin
        wait_cycles <= 0;
      end else begin
        wait_cycles <= wait_cycles + 1;
      end
    end
  end

  // The window never holds more flits than the buffer
  a_rply_window :
  assert property (@(posedge clk) disable iff (!rst_n) used <= SEQ_W'(RPLY_FLITS));

  // Acks only move the window forward, and never past the last stored flit
  a_rply_ack_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !lsm_rp_flush |=> (base_q - $past(
      base_q
  )) <= $past(
      used
  ));

  // A replay reads only rows not yet written again
  a_rply_replay_row :
  assert property (@(posedge clk) disable iff (!rst_n) (next_q - send_q) <= SEQ_W'(RPLY_FLITS));

  // A stored flit stays in the window until an ack or a resynchronization covers it
  a_rply_release :
  assert property (@(posedge clk) disable iff (!rst_n) watch_q |-> watch_offset < used);

  // A window that waits for an ack replays within the timeout. A write below the count expires the timer in the
  // cycle of the write, so that cycle alone is exempt.
  a_rply_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_cycles < int'(cfg_rp_timeout) || wait_cycles == 0 || cfg_rp_timeout != timeout_q);

  // The timer expires only once the count has reached the timeout
  a_rply_expiry_due :
  assert property (@(posedge clk) disable iff (!rst_n) timer_expire |-> wait_cycles + 1 >= int'(cfg_rp_timeout));

  // Coverage
  c_timeout_below_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_rp_timeout != timeout_q && wait_cycles != 0 && wait_cycles >= int'(cfg_rp_timeout));

endmodule

bind qd_rply qd_rply_window_chk u_qd_rply_window_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lsm_tx_adv       (lsm_tx_adv),
    .cfg_rp_timeout   (cfg_rp_timeout),
    .lsm_rp_flush     (lsm_rp_flush),
    .lsm_rp_sync_valid(lsm_rp_sync_valid),
    .lsm_rp_sync_seq  (lsm_rp_sync_seq),
    .base_q           (base_q),
    .next_q           (next_q),
    .send_q           (send_q),
    .take_new         (take_new),
    .ack_progress     (ack_progress),
    .timer_expire     (timer_expire),
    .peer_valid_r4    (peer_valid_r4),
    .peer_ack_r4      (peer_ack_r4)
);
