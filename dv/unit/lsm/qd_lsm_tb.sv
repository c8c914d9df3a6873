// Link state machine and credit pool testbench

module qd_lsm_tb;
  import qd_pkg::*;
  import qd_lsm_tb_pkg::*;

  localparam int DIES = 2;
  localparam int DIE_A = 0;
  localparam int DIE_B = 1;
  localparam int LINE_POOLS = 2;
  localparam logic [EPOCH_W-1:0] EPOCH_ONE = 4'd1;
  localparam qd_fatal_e FATAL_CONFIG = qd_fatal_e'(4'd7);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Die pins
  logic                                 rst_n              [DIES];
  logic                                 role               [DIES];
  qd_cfg_t                              cfg                [DIES];
  qd_ls_sts_t                           sts                [DIES];
  qd_ls_evt_t                           evt                [DIES];
  logic       [HALF_W-1:0]              phy_tx_data        [DIES];
  logic                                 phy_tx_valid       [DIES];
  logic       [HALF_W-1:0]              phy_rx_data        [DIES];
  logic                                 phy_rx_valid       [DIES];
  logic                                 phy_link_up        [DIES];
  logic                                 phy_width_x8       [DIES];
  logic                                 phy_retrain_req    [DIES];
  logic                                 phy_retrain_ack    [DIES];
  logic       [  SB_W-1:0]              sb_tx_msg          [DIES];
  logic                                 sb_tx_valid        [DIES];
  logic                                 sb_tx_ready        [DIES];
  logic       [  SB_W-1:0]              sb_rx_msg          [DIES];
  logic                                 sb_rx_valid        [DIES];
  logic                                 lsm_rp_active      [DIES];
  logic                                 lsm_rp_flush       [DIES];
  logic                                 lsm_rp_sync_valid  [DIES];
  logic                                 lsm_rp_ack_hold    [DIES];
  logic       [ SEQ_W-1:0]              lsm_rp_sync_seq    [DIES];
  logic       [ SEQ_W-1:0]              rp_lsm_next_seq    [DIES];
  logic                                 rp_lsm_empty       [DIES];
  logic                                 rp_lsm_retrain_req [DIES];
  logic                                 rp_lsm_fatal       [DIES];
  logic                                 rp_lsm_bad_stream  [DIES];
  logic       [ POOLS-1:0][AVAIL_W-1:0] crd_pk_avail       [DIES];
  logic       [ POOLS-1:0][DEBIT_W-1:0] pk_crd_debit       [DIES];
  logic       [ POOLS-1:0][DEBIT_W-1:0] next_debit         [DIES];
  logic       [ POOLS-1:0][  RET_W-1:0] crd_pk_ret         [DIES];
  logic                                 crd_pk_ret_pending [DIES];
  logic                                 pk_crd_ret_taken   [DIES];
  logic                                 up_crd_ret_valid   [DIES];
  logic       [ POOLS-1:0][  RET_W-1:0] up_crd_ret         [DIES];
  logic       [ POOLS-1:0]              up_crd_partial     [DIES];
  logic       [ POOLS-1:0][        1:0] cp_crd_free        [DIES];
  logic       [ POOLS-1:0][  CRD_W-1:0] cp_crd_avail       [DIES];
  logic                                 up_lsm_bad_encoding[DIES];
  logic                                 cp_lsm_overflow    [DIES];
  logic                                 lsm_up_flush       [DIES];
  logic                                 lsm_pk_flush       [DIES];
  logic                                 lsm_cp_active      [DIES];
  logic                                 lsm_cp_link_reset  [DIES];
  logic                                 lsm_crd_snap       [DIES];
  logic                                 lsm_crd_load_valid [DIES];
  qd_pool_e                             lsm_crd_load_pool  [DIES];
  logic       [ CRD_W-1:0]              lsm_crd_load_count [DIES];
  logic                                 lsm_crd_clear      [DIES];
  logic       [ POOLS-1:0][  CRD_W-1:0] crd_lsm_init       [DIES];
  logic                                 crd_lsm_overflow   [DIES];
  logic                                 lsm_tx_adv         [DIES];
  logic                                 rx_check_en        [DIES];
  logic                                 inject_valid       [DIES];
  logic       [  SB_W-1:0]              inject_msg         [DIES];
  logic                                 in_reset           [DIES];

  qd_lsm_tb_die #(
      .DIE (1),
      .PEER(2)
  ) u_die_a (
      .clk                (clk),
      .rst_n              (rst_n[DIE_A]),
      .role               (role[DIE_A]),
      .cfg                (cfg[DIE_A]),
      .sts                (sts[DIE_A]),
      .evt                (evt[DIE_A]),
      .phy_tx_data        (phy_tx_data[DIE_A]),
      .phy_tx_valid       (phy_tx_valid[DIE_A]),
      .phy_rx_data        (phy_rx_data[DIE_A]),
      .phy_rx_valid       (phy_rx_valid[DIE_A]),
      .phy_link_up        (phy_link_up[DIE_A]),
      .phy_width_x8       (phy_width_x8[DIE_A]),
      .phy_retrain_req    (phy_retrain_req[DIE_A]),
      .phy_retrain_ack    (phy_retrain_ack[DIE_A]),
      .sb_tx_msg          (sb_tx_msg[DIE_A]),
      .sb_tx_valid        (sb_tx_valid[DIE_A]),
      .sb_tx_ready        (sb_tx_ready[DIE_A]),
      .sb_rx_msg          (sb_rx_msg[DIE_A]),
      .sb_rx_valid        (sb_rx_valid[DIE_A]),
      .lsm_rp_active      (lsm_rp_active[DIE_A]),
      .lsm_rp_flush       (lsm_rp_flush[DIE_A]),
      .lsm_rp_sync_valid  (lsm_rp_sync_valid[DIE_A]),
      .lsm_rp_ack_hold    (lsm_rp_ack_hold[DIE_A]),
      .lsm_rp_sync_seq    (lsm_rp_sync_seq[DIE_A]),
      .rp_lsm_next_seq    (rp_lsm_next_seq[DIE_A]),
      .rp_lsm_empty       (rp_lsm_empty[DIE_A]),
      .rp_lsm_retrain_req (rp_lsm_retrain_req[DIE_A]),
      .rp_lsm_fatal       (rp_lsm_fatal[DIE_A]),
      .rp_lsm_bad_stream  (rp_lsm_bad_stream[DIE_A]),
      .crd_pk_avail       (crd_pk_avail[DIE_A]),
      .pk_crd_debit       (pk_crd_debit[DIE_A]),
      .crd_pk_ret         (crd_pk_ret[DIE_A]),
      .crd_pk_ret_pending (crd_pk_ret_pending[DIE_A]),
      .pk_crd_ret_taken   (pk_crd_ret_taken[DIE_A]),
      .up_crd_ret_valid   (up_crd_ret_valid[DIE_A]),
      .up_crd_ret         (up_crd_ret[DIE_A]),
      .up_crd_partial     (up_crd_partial[DIE_A]),
      .cp_crd_free        (cp_crd_free[DIE_A]),
      .cp_crd_avail       (cp_crd_avail[DIE_A]),
      .up_lsm_bad_encoding(up_lsm_bad_encoding[DIE_A]),
      .cp_lsm_overflow    (cp_lsm_overflow[DIE_A]),
      .lsm_up_flush       (lsm_up_flush[DIE_A]),
      .lsm_pk_flush       (lsm_pk_flush[DIE_A]),
      .lsm_cp_active      (lsm_cp_active[DIE_A]),
      .lsm_cp_link_reset  (lsm_cp_link_reset[DIE_A]),
      .lsm_crd_snap       (lsm_crd_snap[DIE_A]),
      .lsm_crd_load_valid (lsm_crd_load_valid[DIE_A]),
      .lsm_crd_load_pool  (lsm_crd_load_pool[DIE_A]),
      .lsm_crd_load_count (lsm_crd_load_count[DIE_A]),
      .lsm_crd_clear      (lsm_crd_clear[DIE_A]),
      .crd_lsm_init       (crd_lsm_init[DIE_A]),
      .crd_lsm_overflow   (crd_lsm_overflow[DIE_A]),
      .lsm_tx_adv         (lsm_tx_adv[DIE_A]),
      .rx_check_en        (rx_check_en[DIE_A])
  );

  qd_lsm_tb_die #(
      .DIE (2),
      .PEER(1)
  ) u_die_b (
      .clk                (clk),
      .rst_n              (rst_n[DIE_B]),
      .role               (role[DIE_B]),
      .cfg                (cfg[DIE_B]),
      .sts                (sts[DIE_B]),
      .evt                (evt[DIE_B]),
      .phy_tx_data        (phy_tx_data[DIE_B]),
      .phy_tx_valid       (phy_tx_valid[DIE_B]),
      .phy_rx_data        (phy_rx_data[DIE_B]),
      .phy_rx_valid       (phy_rx_valid[DIE_B]),
      .phy_link_up        (phy_link_up[DIE_B]),
      .phy_width_x8       (phy_width_x8[DIE_B]),
      .phy_retrain_req    (phy_retrain_req[DIE_B]),
      .phy_retrain_ack    (phy_retrain_ack[DIE_B]),
      .sb_tx_msg          (sb_tx_msg[DIE_B]),
      .sb_tx_valid        (sb_tx_valid[DIE_B]),
      .sb_tx_ready        (sb_tx_ready[DIE_B]),
      .sb_rx_msg          (sb_rx_msg[DIE_B]),
      .sb_rx_valid        (sb_rx_valid[DIE_B]),
      .lsm_rp_active      (lsm_rp_active[DIE_B]),
      .lsm_rp_flush       (lsm_rp_flush[DIE_B]),
      .lsm_rp_sync_valid  (lsm_rp_sync_valid[DIE_B]),
      .lsm_rp_ack_hold    (lsm_rp_ack_hold[DIE_B]),
      .lsm_rp_sync_seq    (lsm_rp_sync_seq[DIE_B]),
      .rp_lsm_next_seq    (rp_lsm_next_seq[DIE_B]),
      .rp_lsm_empty       (rp_lsm_empty[DIE_B]),
      .rp_lsm_retrain_req (rp_lsm_retrain_req[DIE_B]),
      .rp_lsm_fatal       (rp_lsm_fatal[DIE_B]),
      .rp_lsm_bad_stream  (rp_lsm_bad_stream[DIE_B]),
      .crd_pk_avail       (crd_pk_avail[DIE_B]),
      .pk_crd_debit       (pk_crd_debit[DIE_B]),
      .crd_pk_ret         (crd_pk_ret[DIE_B]),
      .crd_pk_ret_pending (crd_pk_ret_pending[DIE_B]),
      .pk_crd_ret_taken   (pk_crd_ret_taken[DIE_B]),
      .up_crd_ret_valid   (up_crd_ret_valid[DIE_B]),
      .up_crd_ret         (up_crd_ret[DIE_B]),
      .up_crd_partial     (up_crd_partial[DIE_B]),
      .cp_crd_free        (cp_crd_free[DIE_B]),
      .cp_crd_avail       (cp_crd_avail[DIE_B]),
      .up_lsm_bad_encoding(up_lsm_bad_encoding[DIE_B]),
      .cp_lsm_overflow    (cp_lsm_overflow[DIE_B]),
      .lsm_up_flush       (lsm_up_flush[DIE_B]),
      .lsm_pk_flush       (lsm_pk_flush[DIE_B]),
      .lsm_cp_active      (lsm_cp_active[DIE_B]),
      .lsm_cp_link_reset  (lsm_cp_link_reset[DIE_B]),
      .lsm_crd_snap       (lsm_crd_snap[DIE_B]),
      .lsm_crd_load_valid (lsm_crd_load_valid[DIE_B]),
      .lsm_crd_load_pool  (lsm_crd_load_pool[DIE_B]),
      .lsm_crd_load_count (lsm_crd_load_count[DIE_B]),
      .lsm_crd_clear      (lsm_crd_clear[DIE_B]),
      .crd_lsm_init       (crd_lsm_init[DIE_B]),
      .crd_lsm_overflow   (crd_lsm_overflow[DIE_B]),
      .lsm_tx_adv         (lsm_tx_adv[DIE_B]),
      .rx_check_en        (rx_check_en[DIE_B])
  );

  qd_lsm_tb_phy u_phy (
      .clk          (clk),
      .a_tx_data    (phy_tx_data[DIE_A]),
      .a_tx_valid   (phy_tx_valid[DIE_A]),
      .a_rx_data    (phy_rx_data[DIE_A]),
      .a_rx_valid   (phy_rx_valid[DIE_A]),
      .a_link_up    (phy_link_up[DIE_A]),
      .a_width_x8   (phy_width_x8[DIE_A]),
      .a_retrain_req(phy_retrain_req[DIE_A]),
      .a_retrain_ack(phy_retrain_ack[DIE_A]),
      .a_rst_n      (rst_n[DIE_A]),
      .a_nak_sent   (evt[DIE_A].nak_sent),
      .b_tx_data    (phy_tx_data[DIE_B]),
      .b_tx_valid   (phy_tx_valid[DIE_B]),
      .b_rx_data    (phy_rx_data[DIE_B]),
      .b_rx_valid   (phy_rx_valid[DIE_B]),
      .b_link_up    (phy_link_up[DIE_B]),
      .b_width_x8   (phy_width_x8[DIE_B]),
      .b_retrain_req(phy_retrain_req[DIE_B]),
      .b_retrain_ack(phy_retrain_ack[DIE_B]),
      .b_rst_n      (rst_n[DIE_B]),
      .b_nak_sent   (evt[DIE_B].nak_sent)
  );

  qd_lsm_tb_sb u_sb_ab (
      .clk         (clk),
      .tx_msg      (sb_tx_msg[DIE_A]),
      .tx_valid    (sb_tx_valid[DIE_A]),
      .tx_ready    (sb_tx_ready[DIE_A]),
      .tx_in_reset (in_reset[DIE_A]),
      .tx_next_seq (rp_lsm_next_seq[DIE_A]),
      .rx_msg      (sb_rx_msg[DIE_B]),
      .rx_valid    (sb_rx_valid[DIE_B]),
      .rx_in_reset (in_reset[DIE_B]),
      .inject_valid(inject_valid[DIE_A]),
      .inject_msg  (inject_msg[DIE_A])
  );

  qd_lsm_tb_sb u_sb_ba (
      .clk         (clk),
      .tx_msg      (sb_tx_msg[DIE_B]),
      .tx_valid    (sb_tx_valid[DIE_B]),
      .tx_ready    (sb_tx_ready[DIE_B]),
      .tx_in_reset (in_reset[DIE_B]),
      .tx_next_seq (rp_lsm_next_seq[DIE_B]),
      .rx_msg      (sb_rx_msg[DIE_A]),
      .rx_valid    (sb_rx_valid[DIE_A]),
      .rx_in_reset (in_reset[DIE_A]),
      .inject_valid(inject_valid[DIE_B]),
      .inject_msg  (inject_msg[DIE_B])
  );

  always_comb begin
    for (int die = 0; die < DIES; die++) begin
      in_reset[die] = !rst_n[die];
    end
  end

  // Credit-flow model of replay buffers, main band, receive queues and returns
  int unsigned             cycle = 0;
  int unsigned             errors = 0;
  int                      latency = 30;
  bit                      traffic_on = 1'b0;
  bit                      conserve_on = 1'b1;
  bit                      allow_lreset = 1'b0;
  bit                      allow_overflow = 1'b0;
  int unsigned             send_pct = 70;
  int unsigned             free_pct = 15;
  bit                      send_phase = 1'b0;

  tb_flit_t                rbuf                  [DIES] [    $];
  tb_band_t                band                  [DIES] [    $];
  tb_ack_t                 acks                  [DIES] [    $];
  int                      replay_next           [DIES];
  logic        [SEQ_W-1:0] tx_seq                [DIES];
  logic        [SEQ_W-1:0] rx_exp                [DIES];
  int                      occ                   [DIES] [POOLS];
  int                      part                  [DIES] [POOLS];
  int                      owed                  [DIES] [POOLS];
  int                      freed_last            [DIES] [POOLS];
  int                      cap                   [DIES] [POOLS];
  int                      snap_init             [DIES] [POOLS];
  bit                      snap_valid            [DIES];
  bit                      snap_check            [DIES];
  bit                      was_active            [DIES];
  bit                      force_busy            [DIES];
  bit                      rx_hold               [DIES];

  // Sideband deliveries seen by each die, by epoch
  logic        [SEQ_W-1:0] peer_sync             [DIES] [   16];
  logic        [POOLS-1:0] peer_init             [DIES] [   16];
  bit                      peer_done             [DIES] [   16];

  // Counters for the scenarios
  int unsigned             lreset_count          [DIES];
  int unsigned             retrain_count         [DIES];
  int unsigned             fail_count            [DIES];
  int unsigned             active_count          [DIES];
  int unsigned             peer_rst_count        [DIES];
  int unsigned             early_sync            [DIES];
  int unsigned             early_drained         [DIES];
  int unsigned             loads_checked = 0;
  int unsigned             conserve_checks = 0;

  // One-cycle pulses requested by the scenarios
  bit                      req_retrain           [DIES];
  bit                      req_sw_retrain        [DIES];
  bit                      req_sw_reset          [DIES];
  bit                      req_fatal             [DIES];
  bit                      req_bad_stream        [DIES];
  bit                      req_bad_enc           [DIES];
  bit                      req_cp_ovf            [DIES];
  bit                      req_extra_ret         [DIES];

  task automatic fail(string text);
    errors++;
    if (errors < 60) begin
      $display("ERROR [%0d] %s", cycle, text);
    end
  endtask

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  task automatic model_clear(int die);
    rbuf[die].delete();
    replay_next[die] = -1;
    tx_seq[die]      = '0;
    rx_exp[die]      = '0;
    snap_valid[die]  = 1'b0;
    snap_check[die]  = 1'b0;
    for (int pool = 0; pool < POOLS; pool++) begin
      part[die][pool] = 0;
      owed[die][pool] = 0;
      freed_last[die][pool] = 0;
    end
    for (int epoch = 0; epoch < 16; epoch++) begin
      peer_init[die][epoch] = '0;
      peer_done[die][epoch] = 1'b0;
    end
  endtask

  task automatic drive_idle(int die);
    rp_lsm_retrain_req[die]  = 1'b0;
    rp_lsm_fatal[die]        = 1'b0;
    rp_lsm_bad_stream[die]   = 1'b0;
    up_lsm_bad_encoding[die] = 1'b0;
    cp_lsm_overflow[die]     = 1'b0;
    next_debit[die]          = '0;
    pk_crd_ret_taken[die]    = 1'b0;
    up_crd_ret_valid[die]    = 1'b0;
    up_crd_ret[die]          = (POOLS * RET_W)'($urandom());
    cp_crd_free[die]         = '0;
    cfg[die].sw_retrain      = 1'b0;
    cfg[die].sw_link_reset   = 1'b0;
  endtask

  // Messages from die 'from' of die 'to' that the peer has not accepted yet
  function automatic int msgs_in_flight(int from, int to, int pool);
    int total = 0;
    foreach (rbuf[from][idx]) begin
      if (seq_at_or_after(rbuf[from][idx].seq, rx_exp[to])) begin
        total += int'(rbuf[from][idx].msgs[pool]);
      end
    end
    return total;
  endfunction

  // Credits of a pool net of the packer's pending debit. The flags show only up to four, so the count is read
  // from the credit unit's register.
  function automatic int spendable(int die, int pool);
    int stored;
    stored = (die == DIE_A) ? int'(u_die_a.u_crd.credit_q[pool]) : int'(u_die_b.u_crd.credit_q[pool]);
    return stored - int'(pk_crd_debit[die][pool]);
  endfunction

  function automatic int rets_in_flight(int from, int to, int pool);
    int total = 0;
    foreach (rbuf[from][idx]) begin
      if (seq_at_or_after(rbuf[from][idx].seq, rx_exp[to])) begin
        total += int'(rbuf[from][idx].rets[pool]);
      end
    end
    return total;
  endfunction

  // Check what the design shows against the model, before this cycle's inputs are chosen
  task automatic observe(int die);
    int         peer = 1 - die;
    qd_sb_msg_t msg;
    qd_sb_crd_t body;
    int         total;
    int         epoch;

    if (!rst_n[die]) begin
      return;
    end

    // Events
    if (evt[die].link_reset) begin
      lreset_count[die]++;
      req_extra_ret[die] = 1'b0;
      if (!allow_lreset) begin
        fail($sformatf("die %0d: unexpected link reset, cause %0d", die, sts[die].last_fatal));
      end
    end
    if (evt[die].retrain) begin
      retrain_count[die]++;
    end
    if (evt[die].retrain_fail) begin
      fail_count[die]++;
    end
    if (evt[die].peer_reset) begin
      peer_rst_count[die]++;
    end
    if (crd_lsm_overflow[die] && !allow_overflow) begin
      fail($sformatf("die %0d: credit overflow", die));
    end

    // Sideband deliveries, sampled by the die at the last edge
    if (sb_rx_valid[die]) begin
      msg   = qd_sb_msg_t'(sb_rx_msg[die]);
      body  = qd_sb_crd_t'(msg.payload);
      epoch = int'(msg.epoch);
      case (msg.mtype)
        SB_SEQ_SYNC: begin
          peer_sync[die][epoch] = msg.payload[SEQ_W-1:0];
          peer_init[die][epoch] = '0;
          peer_done[die][epoch] = 1'b0;
          if (sts[die].state == LS_RETRAIN) begin
            early_sync[die]++;
          end
        end
        SB_DRAINED: begin
          if (sts[die].state == LS_RETRAIN) begin
            early_drained[die]++;
          end
        end
        SB_CRD_INIT: peer_init[die][epoch][body.pool] = 1'b1;
        SB_CRD_DONE: peer_done[die][epoch] = 1'b1;
        default: ;
      endcase
    end

    // Activation needs every CRD_INIT and the CRD_DONE of this round
    if (lsm_rp_active[die] && !was_active[die]) begin
      active_count[die]++;
      epoch = int'(sts[die].epoch);
      if (!peer_done[die][epoch] || peer_init[die][epoch] != '1) begin
        fail($sformatf(
             "die %0d: active in epoch %0d without the peer's CRD_INIT and CRD_DONE", die, epoch));
      end
    end
    was_active[die] = lsm_rp_active[die];

    // SEQ_SYNC hand-off carries the value the peer sent in this round
    if (lsm_rp_sync_valid[die]) begin
      epoch = int'(sts[die].epoch);
      if (lsm_rp_sync_seq[die] != peer_sync[die][epoch]) begin
        fail($sformatf(
             "die %0d: SEQ_SYNC %0d handed over, peer sent %0d",
             die,
             lsm_rp_sync_seq[die],
             peer_sync[die][epoch]
             ));
      end
    end

    // Loads carry the peer's snapshot
    if (lsm_crd_load_valid[die]) begin
      loads_checked++;
      if (!snap_valid[peer] ||
          int'(lsm_crd_load_count[die]) != snap_init[peer][int'(lsm_crd_load_pool[die])]) begin
        fail($sformatf(
             "die %0d: pool %0d loaded %0d, peer advertised %0d",
             die,
             lsm_crd_load_pool[die],
             lsm_crd_load_count[die],
             snap_init[peer][int'(lsm_crd_load_pool[die])]
             ));
      end
    end
    if (snap_check[die]) begin
      snap_check[die] = 1'b0;
      for (int pool = 0; pool < POOLS; pool++) begin
        if (int'(crd_lsm_init[die][pool]) != snap_init[die][pool]) begin
          fail($sformatf(
               "die %0d: pool %0d advertises %0d, expected %0d",
               die,
               pool,
               crd_lsm_init[die][pool],
               snap_init[die][pool]
               ));
        end
      end
    end

    // Returns on offer match the model's count, less the entries freed in the last cycle, which the credit unit
    // registers first
    if (!lsm_rp_flush[die]) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        if (int'(crd_pk_ret[die][pool]) != min_int(owed[die][pool] - freed_last[die][pool], 7)) begin
          fail($sformatf(
               "die %0d: pool %0d offers %0d returns, owes %0d",
               die,
               pool,
               crd_pk_ret[die][pool],
               owed[die][pool]
               ));
        end
      end
    end

    // Credits are conserved from this die's view of the peer's pools
    if (conserve_on && lsm_rp_active[die] && rst_n[peer] && !lsm_rp_flush[peer]) begin
      conserve_checks++;
      for (int pool = 0; pool < POOLS; pool++) begin
        total = spendable(die, pool) + msgs_in_flight(die, peer, pool) + occ[peer][pool] +
            part[peer][pool] + owed[peer][pool] + rets_in_flight(peer, die, pool);
        if (total != cap[peer][pool]) begin
          fail($sformatf(
               "die %0d: pool %0d holds %0d credits in all, expected %0d",
               die,
               pool,
               total,
               cap[peer][pool]
               ));
        end
      end
    end
  endtask

  // Move flits and acks, hand over SEQ_SYNC, send, free entries
  task automatic advance(int die);
    int       peer = 1 - die;
    tb_flit_t flit;
    bit       link_up;
    bit       any;
    int       count;
    int       taken;

    drive_idle(die);
    if (req_retrain[die]) begin
      rp_lsm_retrain_req[die] = 1'b1;
      req_retrain[die]        = 1'b0;
    end
    if (req_sw_retrain[die]) begin
      cfg[die].sw_retrain = 1'b1;
      req_sw_retrain[die] = 1'b0;
    end
    if (req_sw_reset[die]) begin
      cfg[die].sw_link_reset = 1'b1;
      req_sw_reset[die]      = 1'b0;
    end
    if (req_fatal[die]) begin
      rp_lsm_fatal[die] = 1'b1;
      req_fatal[die]    = 1'b0;
    end
    if (req_bad_stream[die]) begin
      rp_lsm_bad_stream[die] = 1'b1;
      req_bad_stream[die]    = 1'b0;
    end
    if (req_bad_enc[die]) begin
      up_lsm_bad_encoding[die] = 1'b1;
      req_bad_enc[die]         = 1'b0;
    end
    if (req_cp_ovf[die]) begin
      cp_lsm_overflow[die] = 1'b1;
      req_cp_ovf[die]      = 1'b0;
    end

    if (!rst_n[die]) begin
      model_clear(die);
      for (int pool = 0; pool < POOLS; pool++) begin
        occ[die][pool] = 0;
      end
      cp_crd_avail[die]    = '0;
      up_crd_partial[die]  = '0;
      rp_lsm_next_seq[die] = '0;
      rp_lsm_empty[die]    = 1'b1;
      return;
    end

    // Link reset discards the replay buffer and partly received lines
    if (lsm_cp_link_reset[die] || lsm_rp_flush[die]) begin
      model_clear(die);
    end

    // Free-entry counts as they stand at the start of the cycle
    for (int pool = 0; pool < POOLS; pool++) begin
      cp_crd_avail[die][pool]   = CRD_W'(cap[die][pool] - occ[die][pool]);
      up_crd_partial[die][pool] = (part[die][pool] != 0);
    end
    if (lsm_crd_snap[die]) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        snap_init[die][pool] = cap[die][pool] - occ[die][pool] - part[die][pool];
      end
      snap_valid[die] = 1'b1;
      snap_check[die] = 1'b1;
    end

    // Accept the next flit from the peer in sequence
    if (band[peer].size() > 0 && band[peer][0].due <= cycle) begin
      flit = band[peer][0].flit;
      void'(band[peer].pop_front());
      if (!lsm_rp_flush[die] && flit.seq == rx_exp[die]) begin
        rx_exp[die] = rx_exp[die] + 1'b1;
        for (int pool = 0; pool < POOLS; pool++) begin
          for (int msg = 0; msg < int'(flit.msgs[pool]); msg++) begin
            if (pool < POOL_C_SNP && part[die].sum() == 0 && $urandom_range(99) < 10) begin
              part[die][pool]++;
            end else begin
              occ[die][pool]++;
            end
          end
          if (occ[die][pool] + part[die][pool] > cap[die][pool]) begin
            fail($sformatf("die %0d: pool %0d receive queue overrun", die, pool));
          end
        end
        up_crd_ret_valid[die] = 1'b1;
        up_crd_ret[die]       = flit.rets;
        acks[peer].push_back('{due: cycle + latency, seq: flit.seq});
      end
    end
    if (req_extra_ret[die]) begin
      up_crd_ret_valid[die]       = 1'b1;
      up_crd_ret[die][POOL_C_RSP] = 3'd7;
    end

    // Acks free the replay buffer
    while (acks[die].size() > 0 && acks[die][0].due <= cycle) begin
      if (!lsm_rp_flush[die]) begin
        taken = 0;
        while (rbuf[die].size() > 0 && seq_at_or_after(
            acks[die][0].seq, rbuf[die][0].seq
        )) begin
          void'(rbuf[die].pop_front());
          taken++;
        end
        if (replay_next[die] >= 0) begin
          replay_next[die] = (replay_next[die] > taken) ? replay_next[die] - taken : 0;
          if (replay_next[die] >= rbuf[die].size()) begin
            replay_next[die] = -1;
          end
        end
      end
      void'(acks[die].pop_front());
    end

    // The peer's SEQ_SYNC frees what it has and replays the rest
    if (lsm_rp_sync_valid[die]) begin
      while (rbuf[die].size() > 0 && !seq_at_or_after(
          rbuf[die][0].seq, lsm_rp_sync_seq[die]
      )) begin
        void'(rbuf[die].pop_front());
      end
      replay_next[die] = (rbuf[die].size() > 0) ? 0 : -1;
    end

    // Send one flit every other cycle, a replay before new messages or returns
    link_up = u_phy.up && phy_link_up[die] && phy_link_up[peer];
    if (send_phase == 1'(die) && link_up && !lsm_rp_flush[die]) begin
      if (replay_next[die] >= 0) begin
        band[die].push_back('{due: cycle + latency, flit: rbuf[die][replay_next[die]]});
        replay_next[die]++;
        if (replay_next[die] >= rbuf[die].size()) begin
          replay_next[die] = -1;
        end
      end else if (lsm_rp_active[die] && rbuf[die].size() < RPLY_FLITS && $urandom_range(
              99
          ) < send_pct) begin
        flit = '0;
        any  = 1'b0;
        if (traffic_on) begin
          for (int pool = 0; pool < POOLS; pool++) begin
            if (crd_pk_avail[die][pool][0] && $urandom_range(1) == 1) begin
              // The packer never debits a pool more than twice a cycle, and debits a cycle after its take
              count = $urandom_range(crd_pk_avail[die][pool][1] ? 2 : 1, 1);
              flit.msgs[pool] = DEBIT_W'(count);
              next_debit[die][pool] = DEBIT_W'(count);
              any = 1'b1;
            end
          end
        end
        if (crd_pk_ret_pending[die] && $urandom_range(99) < 70) begin
          flit.rets             = crd_pk_ret[die];
          pk_crd_ret_taken[die] = 1'b1;
          for (int pool = 0; pool < POOLS; pool++) begin
            owed[die][pool] -= int'(crd_pk_ret[die][pool]);
          end
          any = 1'b1;
        end
        if (any) begin
          flit.seq    = tx_seq[die];
          tx_seq[die] = tx_seq[die] + 1'b1;
          rbuf[die].push_back(flit);
          band[die].push_back('{due: cycle + latency, flit: flit});
        end
      end
    end

    // The port frees receive entries and completes partly received lines
    for (int pool = 0; pool < POOLS; pool++) begin
      count = 0;
      if (occ[die][pool] > 0 && $urandom_range(99) < free_pct) begin
        count = $urandom_range(min_int(occ[die][pool], 2), 1);
      end
      cp_crd_free[die][pool] = 2'(count);
      occ[die][pool] -= count;
      freed_last[die][pool] = lsm_rp_flush[die] ? 0 : count;
      if (lsm_rp_flush[die]) begin
        owed[die][pool] = 0;
      end else if (lsm_crd_snap[die]) begin
        owed[die][pool] = count;
      end else begin
        owed[die][pool] += count;
      end
      if (part[die][pool] > 0 && $urandom_range(99) < 5) begin
        part[die][pool]--;
        occ[die][pool]++;
      end
    end

    rp_lsm_next_seq[die] = rx_exp[die];
    rp_lsm_empty[die]    = (rbuf[die].size() == 0) && !force_busy[die];
  endtask

  task automatic step();
    cycle++;

    // Debit the last cycle's take from the packer's register, and let the credit flags follow it
    for (int die = 0; die < DIES; die++) begin
      pk_crd_debit[die] = next_debit[die];
    end
    #0.1;

    for (int die = 0; die < DIES; die++) begin
      observe(die);
    end

    // A retrain drops everything in flight on the main band
    if (!u_phy.up) begin
      for (int die = 0; die < DIES; die++) begin
        band[die].delete();
        acks[die].delete();
        if (rx_hold[die] && rst_n[DIE_A] && rst_n[DIE_B]) begin
          rx_hold[die]     = 1'b0;
          rx_check_en[die] = 1'b1;
        end
      end
    end

    for (int die = 0; die < DIES; die++) begin
      advance(die);
    end
    send_phase = !send_phase;
  endtask

  // Run the model just after each edge, once the design's registers have settled
  always @(posedge clk) begin
    #0.2;
    step();
  end

  // Scenario helpers
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned phase_base = 0;
  string       phase_name;

  function automatic int unsigned all_errors();
    return errors + u_phy.errors + u_die_a.rx_errors + u_die_b.rx_errors + u_sb_ab.errors + u_sb_ba.errors +
        u_die_a.u_lsm.u_lsm_chk.failures + u_die_b.u_lsm.u_lsm_chk.failures +
        u_die_a.u_crd.u_crd_chk.failures + u_die_b.u_crd.u_crd_chk.failures;
  endfunction

  task automatic tick(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  task automatic phase_start(string name);
    phase_name = name;
    phase_base = all_errors();
    $display("[%0d] %s", cycle, name);
  endtask

  task automatic phase_end(bit ok);
    int unsigned found;
    found = all_errors() - phase_base;
    if (ok && found == 0) begin
      passed++;
      $display("[%0d] %s passed (epoch %0d, %0d loads, %0d conservation checks so far)", cycle,
               phase_name, sts[DIE_A].epoch, loads_checked, conserve_checks);
    end else begin
      failed++;
      $display("[%0d] %s FAILED (%0d errors)", cycle, phase_name, found);
    end
  endtask

  task automatic expect_true(bit cond, string text, inout bit ok);
    if (!cond) begin
      fail(text);
      ok = 1'b0;
    end
  endtask

  task automatic wait_active(int unsigned limit, inout bit ok);
    int unsigned waited = 0;
    while (!(lsm_rp_active[DIE_A] && lsm_rp_active[DIE_B]) && waited < limit) begin
      tick(1);
      waited++;
    end
    expect_true(lsm_rp_active[DIE_A] && lsm_rp_active[DIE_B], "link did not become active", ok);
    expect_true(sts[DIE_A].epoch == sts[DIE_B].epoch, "dies ended in different epochs", ok);
  endtask

  task automatic wait_state(int die, qd_lstate_e state, int unsigned limit, inout bit ok);
    int unsigned waited = 0;
    while (sts[die].state != state && waited < limit) begin
      tick(1);
      waited++;
    end
    expect_true(sts[die].state == state, $sformatf("die %0d never reached state %0d", die, state),
                ok);
  endtask

  task automatic reset_dies(bit hold_a, bit hold_b);
    if (hold_a) begin
      rst_n[DIE_A]       = 1'b0;
      rx_check_en[DIE_A] = 1'b0;
      rx_check_en[DIE_B] = 1'b0;
      rx_hold[DIE_A]     = 1'b1;
      rx_hold[DIE_B]     = 1'b1;
    end
    if (hold_b) begin
      rst_n[DIE_B]       = 1'b0;
      rx_check_en[DIE_A] = 1'b0;
      rx_check_en[DIE_B] = 1'b0;
      rx_hold[DIE_A]     = 1'b1;
      rx_hold[DIE_B]     = 1'b1;
    end
  endtask

  // Fail one die and check that both reset the link and only that die sends ERROR
  task automatic fatal_case(string name, int die, int kind, qd_fatal_e cause);
    bit          ok = 1'b1;
    int          peer = 1 - die;
    int unsigned resets_a;
    int unsigned resets_b;
    int unsigned errors_a;
    int unsigned errors_b;
    int unsigned waited = 0;
    phase_start(name);
    allow_lreset = 1'b1;
    resets_a     = lreset_count[DIE_A];
    resets_b     = lreset_count[DIE_B];
    errors_a     = u_sb_ab.sent_count[SB_ERROR];
    errors_b     = u_sb_ba.sent_count[SB_ERROR];
    case (kind)
      0: req_fatal[die] = 1'b1;
      1: req_bad_stream[die] = 1'b1;
      2: req_bad_enc[die] = 1'b1;
      3: req_cp_ovf[die] = 1'b1;
      4: req_sw_reset[die] = 1'b1;
      default: begin
        conserve_on        = 1'b0;
        allow_overflow     = 1'b1;
        req_extra_ret[die] = 1'b1;
      end
    endcase
    while ((lreset_count[DIE_A] == resets_a || lreset_count[DIE_B] == resets_b) &&
           waited < 2000) begin
      tick(1);
      waited++;
    end
    expect_true(lreset_count[DIE_A] == resets_a + 1 && lreset_count[DIE_B] == resets_b + 1,
                "both dies must reset the link once", ok);
    expect_true(sts[die].last_fatal == cause, $sformatf(
                "cause %0d recorded, expected %0d", sts[die].last_fatal, cause), ok);
    expect_true(sts[peer].last_fatal == FATAL_PEER_ERROR, "peer must record a peer error", ok);
    tick(10);
    conserve_on    = 1'b1;
    allow_overflow = 1'b0;
    wait_active(20000, ok);
    expect_true(
        (die == DIE_A) ? (u_sb_ab.sent_count[SB_ERROR] == errors_a + 1 &&
                                  u_sb_ba.sent_count[SB_ERROR] == errors_b) :
                                 (u_sb_ba.sent_count[SB_ERROR] == errors_b + 1 &&
                                  u_sb_ab.sent_count[SB_ERROR] == errors_a),
        "only the detecting die sends ERROR", ok);
    allow_lreset = 1'b0;
    tick(1500);
    phase_end(ok);
  endtask

  // Watch die A after a release with its link up. It must send and receive nothing until its link falls and
  // rises, and its first half after the rise must be half 0, on the first beat at x8.
  bit          cut_watch = 1'b0;
  bit          cut_down = 1'b0;
  bit          cut_rose = 1'b0;
  bit          cut_started = 1'b0;
  int unsigned cut_early_tx = 0;
  int unsigned cut_early_rx = 0;

  always @(posedge clk) begin
    #0.3;
    if (cut_watch && rst_n[DIE_A]) begin
      if (!phy_link_up[DIE_A]) begin
        cut_down = 1'b1;
      end else if (cut_down) begin
        cut_rose = 1'b1;
      end
      if (!cut_rose) begin
        if (phy_tx_valid[DIE_A]) begin
          if (cut_early_tx == 0) begin
            fail("die A sends before its link has risen since reset");
          end
          cut_early_tx++;
        end
        if (u_die_a.lsm_rx_valid_r1) begin
          if (cut_early_rx == 0) begin
            fail("die A receives before its link has risen since reset");
          end
          cut_early_rx++;
        end
      end else if (phy_tx_valid[DIE_A]) begin
        if (u_die_a.cc_lsm_half1_s5 || (u_phy.x8 && lsm_tx_adv[DIE_A])) begin
          fail("die A's first transfer after the rise is not the first beat of a half 0");
        end
        cut_started = 1'b1;
        cut_watch   = 1'b0;
      end
    end
  end

  // Reset die A between the two halves of a flit while its link stays up, with both receive checks on
  task automatic reset_mid_flit(string name, bit x8);
    bit          ok = 1'b1;
    int unsigned peer_resets;
    int unsigned requested;
    int unsigned hold;
    int unsigned halves;
    int unsigned waited = 0;
    phase_start(name);
    allow_lreset = 1'b1;
    if (sts[DIE_A].width_x8 != x8) begin
      u_phy.next_x8       = x8;
      u_phy.force_retrain = 1'b1;
      tick(5);
      wait_active(4000, ok);
      tick(500);
    end
    expect_true(sts[DIE_A].width_x8 == x8 && rx_check_en[DIE_A] && rx_check_en[DIE_B],
                "link must run at the width under test with receive checks on", ok);
    peer_resets = peer_rst_count[DIE_B];
    requested = u_phy.requested;

    // Slow the sideband, so that die B is still active when die A's first halves after its release arrive
    u_sb_ab.latency = 100;
    u_sb_ba.latency = 100;

    // Find the last beat of a half 0 on die A's transmit pins
    while (!(phy_tx_valid[DIE_A] && !u_die_a.cc_lsm_half1_s5 && lsm_tx_adv[DIE_A]) && waited < 200)
    begin
      tick(1);
      waited++;
    end
    expect_true(waited < 200, "die A must send a half 0", ok);

    // Reset die A in the next cycle, so its half 1 is never sent
    @(posedge clk);
    #0.3;
    rst_n[DIE_A] = 1'b0;
    cut_watch    = 1'b1;
    cut_down     = 1'b0;
    cut_rose     = 1'b0;
    cut_started  = 1'b0;
    cut_early_tx = 0;
    cut_early_rx = 0;
    hold         = $urandom_range(12, 3);
    tick(hold);
    expect_true(u_phy.up && phy_link_up[DIE_A], "link must stay up through the reset", ok);
    rst_n[DIE_A] = 1'b1;
    $display("[%0d] die A released after %0d cycles", cycle, hold);

    wait_active(20000, ok);
    expect_true(cut_started, "die A must start sending after its link rises", ok);
    expect_true(
        cut_early_tx == 0 && cut_early_rx == 0, $sformatf(
        "die A sent %0d and received %0d transfers before its link rose", cut_early_tx, cut_early_rx
        ), ok);
    expect_true(peer_rst_count[DIE_B] == peer_resets + 1, "die B must see one peer reset", ok);
    expect_true(u_phy.requested > requested, "a retrain must restore the flit boundary", ok);
    expect_true(sts[DIE_A].width_x8 == x8, "link must come back at the same width", ok);
    cut_watch       = 1'b0;
    allow_lreset    = 1'b0;
    u_sb_ab.latency = 8;
    u_sb_ba.latency = 8;
    halves          = u_die_b.rx_halves;
    tick(2000);
    expect_true(u_die_b.rx_halves > halves + 500, "halves from die A must flow again", ok);

    // Return to x16 for the scenarios that follow
    if (x8) begin
      u_phy.next_x8       = 1'b0;
      u_phy.force_retrain = 1'b1;
      tick(5);
      wait_active(4000, ok);
      tick(1500);
    end
    phase_end(ok);
  endtask

  // NAKs taken from a die whose event is due by now, leaving out the one taken in the last cycle
  function automatic int unsigned nak_settled(int die);
    return u_phy.nak_taken[die] - int'(u_phy.nak_due[die]);
  endfunction

  // Run at one width and retrain until each die has lost a NAK on its way to the PHY. Every NAK taken must be
  // counted in the next cycle, which the PHY model checks, and no other.
  task automatic nak_width(bit x8, int unsigned least, inout bit ok);
    int unsigned taken  [DIES];
    int unsigned counted[DIES];
    int unsigned lost   [DIES];
    int unsigned half1  [DIES];
    int unsigned tries = 0;
    if (sts[DIE_A].width_x8 != x8) begin
      u_phy.next_x8       = x8;
      u_phy.force_retrain = 1'b1;
      tick(5);
      wait_active(4000, ok);
    end
    for (int die = 0; die < DIES; die++) begin
      taken[die]   = nak_settled(die);
      counted[die] = u_phy.nak_counted[die];
      lost[die]    = u_phy.nak_lost[die];
      half1[die]   = u_phy.nak_half1[die];
    end
    tick(2000);
    while ((u_phy.nak_lost[DIE_A] == lost[DIE_A] || u_phy.nak_lost[DIE_B] == lost[DIE_B]) && tries < 40) begin
      u_phy.force_retrain = 1'b1;
      tick(5);
      wait_active(4000, ok);
      tick($urandom_range(300, 100));
      tries++;
    end
    for (int die = 0; die < DIES; die++) begin
      $display("[%0d] die %0d at x%0d: %0d NAKs taken, %0d counted, %0d lost, %0d half 1s with the bit, %0d retrains",
               cycle, die + 1, x8 ? 8 : 16, nak_settled(die) - taken[die],
               u_phy.nak_counted[die] - counted[die], u_phy.nak_lost[die] - lost[die],
               u_phy.nak_half1[die] - half1[die], tries);
      expect_true(nak_settled(die) - taken[die] > least, "too few NAKs taken from the die", ok);
      expect_true(u_phy.nak_counted[die] - counted[die] == nak_settled(die) - taken[die],
                  "NAKs counted must equal the NAKs taken", ok);
      expect_true(u_phy.nak_lost[die] > lost[die], "a NAK must be handed over while the link is down", ok);
      expect_true(u_phy.nak_half1[die] > half1[die], "half 1s must carry the NAK bit too", ok);
    end
    expect_true(sts[DIE_A].width_x8 == x8, "link must run at the width under test", ok);
  endtask

  // Capacity of every pool at the die that receives it
  task automatic set_roles(bit role_a, bit role_b);
    role[DIE_A] = role_a;
    role[DIE_B] = role_b;
    for (int die = 0; die < DIES; die++) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        cap[die][pool] = int'(pool_entries(qd_pool_e'(pool), role[die]));
      end
    end
  endtask

  initial begin
    bit                        ok;
    logic        [EPOCH_W-1:0] epoch;
    int unsigned               count;
    int unsigned               resets;
    int unsigned               params;
    int unsigned               waited;

    for (int die = 0; die < DIES; die++) begin
      rst_n[die]             = 1'b0;
      cfg[die]               = '0;
      cfg[die].rp_timeout    = 16'd256;
      cfg[die].retrain_limit = 4'd4;
      rx_check_en[die]       = 1'b1;
      rx_hold[die]           = 1'b0;
      force_busy[die]        = 1'b0;
      was_active[die]        = 1'b0;
      lreset_count[die]      = 0;
      retrain_count[die]     = 0;
      fail_count[die]        = 0;
      active_count[die]      = 0;
      peer_rst_count[die]    = 0;
      early_sync[die]        = 0;
      early_drained[die]     = 0;
      req_retrain[die]       = 1'b0;
      req_sw_retrain[die]    = 1'b0;
      req_sw_reset[die]      = 1'b0;
      req_fatal[die]         = 1'b0;
      req_bad_stream[die]    = 1'b0;
      req_bad_enc[die]       = 1'b0;
      req_cp_ovf[die]        = 1'b0;
      req_extra_ret[die]     = 1'b0;
      inject_valid[die]      = 1'b0;
      inject_msg[die]        = '0;
      model_clear(die);
      drive_idle(die);
      pk_crd_debit[die] = '0;
      for (int pool = 0; pool < POOLS; pool++) begin
        occ[die][pool] = 0;
      end
    end
    set_roles(ROLE_HOST, ROLE_HOME);

    // Power-on with the link trained after both resets end
    phase_start("power_on");
    ok = 1'b1;
    tick(5);
    rst_n[DIE_A] = 1'b1;
    rst_n[DIE_B] = 1'b1;
    tick(100);
    expect_true(sts[DIE_A].state == LS_RETRAIN && sts[DIE_B].state == LS_RETRAIN,
                "dies must wait for the link after PARAM", ok);
    u_phy.hold_down = 1'b0;
    wait_active(3000, ok);
    expect_true(sts[DIE_A].epoch == EPOCH_ONE, "first round must be epoch 1", ok);
    expect_true(u_phy.requested == 0, "no retrain is needed when the link comes up later", ok);
    expect_true(sts[DIE_A].last_fatal == FATAL_NONE && sts[DIE_B].last_fatal == FATAL_NONE,
                "no fatal cause after power-on", ok);
    phase_end(ok);

    // Traffic at x16
    phase_start("traffic_x16");
    ok         = 1'b1;
    traffic_on = 1'b1;
    count      = u_die_b.rx_halves;
    tick(4000);
    expect_true(lsm_rp_active[DIE_A] && lsm_rp_active[DIE_B], "link must stay active", ok);
    expect_true(u_die_b.rx_halves > count + 3000, "halves must flow", ok);
    expect_true(conserve_checks > 1000, "conservation must be checked", ok);
    phase_end(ok);

    // PHY retrains on its own
    phase_start("phy_retrain");
    ok                  = 1'b1;
    epoch               = sts[DIE_A].epoch;
    count               = retrain_count[DIE_A];
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(3000, ok);
    expect_true(sts[DIE_A].epoch == epoch + 1'b1, "one retrain, one new epoch", ok);
    expect_true(retrain_count[DIE_A] == count + 1, "retrain event counted", ok);
    tick(2000);
    phase_end(ok);

    // Replay unit asks for a retrain
    phase_start("replay_retrain_request");
    ok    = 1'b1;
    count = u_phy.requested;
    epoch = sts[DIE_A].epoch;
    req_retrain[DIE_A] = 1'b1;
    tick(20);
    wait_active(3000, ok);
    expect_true(u_phy.requested == count + 1, "one request acknowledged", ok);
    expect_true(sts[DIE_B].epoch == epoch + 1'b1, "new epoch after the retrain", ok);
    tick(1500);
    phase_end(ok);

    // Software asks for a retrain
    phase_start("software_retrain");
    ok    = 1'b1;
    count = u_phy.requested;
    req_sw_retrain[DIE_B] = 1'b1;
    tick(20);
    wait_active(3000, ok);
    expect_true(u_phy.requested == count + 1, "one request acknowledged", ok);
    tick(1500);
    phase_end(ok);

    // Lane degrade to x8 and back
    phase_start("degrade_x8");
    ok                  = 1'b1;
    u_phy.next_x8       = 1'b1;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    expect_true(sts[DIE_A].width_x8 && sts[DIE_B].width_x8, "width must read x8", ok);
    count = u_die_a.rx_halves;
    tick(4000);
    expect_true(u_die_a.rx_halves > count + 1500, "halves must flow at x8", ok);
    u_phy.next_x8       = 1'b0;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    expect_true(!sts[DIE_A].width_x8, "width must read x16 again", ok);
    tick(1500);
    phase_end(ok);

    // NAK count at both widths, with halves lost at each fall of the link
    phase_start("nak_count");
    ok = 1'b1;
    nak_width(1'b0, 300, ok);
    nak_width(1'b1, 150, ok);
    u_phy.next_x8       = 1'b0;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    tick(1500);
    phase_end(ok);

    // A retrain while resynchronizing restarts the round
    phase_start("retrain_in_resync");
    ok                  = 1'b1;
    epoch               = sts[DIE_A].epoch;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_state(DIE_B, LS_RESYNC, 2000, ok);
    tick(3);
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    expect_true(sts[DIE_A].epoch == epoch + 2'd2, "two link-ups, two epochs", ok);
    tick(1500);
    phase_end(ok);

    // One die's link comes up later than the other's, with a fast sideband
    phase_start("skewed_link_up");
    ok                  = 1'b1;
    u_phy.skew_b        = 20;
    u_sb_ab.latency     = 2;
    u_sb_ba.latency     = 2;
    count               = early_sync[DIE_B];
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    expect_true(early_sync[DIE_B] > count, "SEQ_SYNC must reach die B before its link is up", ok);
    u_phy.skew_b    = 0;
    u_sb_ab.latency = 8;
    u_sb_ba.latency = 8;
    tick(1500);
    phase_end(ok);

    // Sideband slower than the main-band round trip
    phase_start("slow_sideband");
    ok              = 1'b1;
    u_sb_ab.latency = 200;
    u_sb_ba.latency = 150;
    for (int round = 0; round < 3; round++) begin
      u_phy.force_retrain = 1'b1;
      tick(5);
      wait_active(8000, ok);
      tick(1000);
    end
    u_sb_ab.latency = 8;
    u_sb_ba.latency = 8;
    phase_end(ok);

    // Messages of an older round are dropped
    phase_start("stale_epoch_dropped");
    ok                  = 1'b1;
    u_sb_ab.latency     = 40;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_state(DIE_B, LS_RESYNC, 2000, ok);
    epoch = sts[DIE_B].epoch - 1'b1;
    for (int msg = 0; msg < POOLS + 3; msg++) begin
      inject_valid[DIE_A] = 1'b1;
      if (msg < POOLS) begin
        inject_msg[DIE_A] = sb_make(SB_CRD_INIT, epoch, 24'({9'd5, 4'(msg)}));
      end else if (msg == POOLS) begin
        inject_msg[DIE_A] = sb_make(SB_DRAINED, epoch, '0);
      end else if (msg == POOLS + 1) begin
        inject_msg[DIE_A] = sb_make(SB_SEQ_SYNC, epoch, 24'(8'd77));
      end else begin
        inject_msg[DIE_A] = sb_make(SB_CRD_DONE, epoch, '0);
      end
      @(negedge clk);
      #0.1;
      inject_valid[DIE_A] = 1'b0;
    end
    tick(1);
    wait_active(4000, ok);
    u_sb_ab.latency = 8;
    tick(1500);
    phase_end(ok);

    // The peer starts a round this die has not seen, as after a retrain it missed
    phase_start("peer_round_ahead");
    ok    = 1'b1;
    epoch = sts[DIE_B].epoch + 1'b1;
    count = active_count[DIE_B];
    inject_valid[DIE_A] = 1'b1;
    inject_msg[DIE_A]   = sb_make(SB_SEQ_SYNC, epoch, 24'(rx_exp[DIE_A]));
    @(negedge clk);
    #0.1;
    inject_valid[DIE_A] = 1'b0;
    tick(40);
    wait_active(4000, ok);
    expect_true(sts[DIE_A].epoch == epoch && sts[DIE_B].epoch == epoch,
                "both dies must join the newer round", ok);
    expect_true(active_count[DIE_B] == count + 1, "die B must resynchronize once", ok);
    tick(1500);
    phase_end(ok);

    // Fatal errors of every cause
    fatal_case("fatal_replay_buffer", DIE_A, 0, FATAL_RB_UNCORR);
    fatal_case("fatal_bad_stream", DIE_B, 1, FATAL_ENCODING);
    fatal_case("fatal_bad_encoding", DIE_A, 2, FATAL_ENCODING);
    fatal_case("fatal_port_overflow", DIE_B, 3, FATAL_CRD_OVF);
    fatal_case("software_link_reset", DIE_A, 4, FATAL_NONE);
    fatal_case("fatal_credit_overflow", DIE_B, 5, FATAL_CRD_OVF);

    // Fail both dies at once, so each ignores the other's ERROR during PARAM
    phase_start("fatal_both");
    ok               = 1'b1;
    allow_lreset     = 1'b1;
    resets           = lreset_count[DIE_A];
    req_fatal[DIE_A] = 1'b1;
    req_fatal[DIE_B] = 1'b1;
    tick(20);
    wait_active(20000, ok);
    expect_true(lreset_count[DIE_A] == resets + 1, "one link reset each", ok);
    expect_true(
        sts[DIE_A].last_fatal == FATAL_RB_UNCORR && sts[DIE_B].last_fatal == FATAL_RB_UNCORR,
        "both record their own cause", ok);
    allow_lreset = 1'b0;
    tick(1500);
    phase_end(ok);

    // Failed retrains in a row become fatal
    phase_start("retrain_limit");
    ok                       = 1'b1;
    allow_lreset             = 1'b1;
    cfg[DIE_A].retrain_limit = 4'd2;
    count                    = fail_count[DIE_A];
    resets                   = lreset_count[DIE_A];
    force_busy[DIE_A]        = 1'b1;
    u_phy.force_retrain      = 1'b1;
    waited                   = 0;
    while (lreset_count[DIE_A] == resets && waited < 20000) begin
      tick(1);
      waited++;
    end
    expect_true(sts[DIE_A].last_fatal == FATAL_RETRAIN, "retrain limit must be fatal", ok);
    expect_true(fail_count[DIE_A] == count + 2, "two failed retrains counted", ok);
    force_busy[DIE_A]        = 1'b0;
    cfg[DIE_A].retrain_limit = 4'd4;
    wait_active(20000, ok);
    allow_lreset = 1'b0;
    tick(1500);
    phase_end(ok);

    // Reset of die A alone in mid-traffic
    phase_start("reset_host_die");
    ok           = 1'b1;
    allow_lreset = 1'b1;
    count        = peer_rst_count[DIE_B];
    params       = u_phy.requested;
    reset_dies(1'b1, 1'b0);
    tick(50);
    rst_n[DIE_A] = 1'b1;
    wait_active(20000, ok);
    expect_true(peer_rst_count[DIE_B] == count + 1, "home die must see a peer reset", ok);
    expect_true(sts[DIE_B].last_fatal == FATAL_PEER_RESET, "peer reset recorded", ok);
    expect_true(u_phy.requested > params, "a retrain must restore the flit boundary", ok);
    allow_lreset = 1'b0;
    tick(2000);
    expect_true(rx_check_en[DIE_A] && rx_check_en[DIE_B], "receive checks must be back on", ok);
    phase_end(ok);

    // Long reset of die B alone
    phase_start("reset_home_die");
    ok           = 1'b1;
    allow_lreset = 1'b1;
    count        = peer_rst_count[DIE_A];
    reset_dies(1'b0, 1'b1);
    tick(3000);
    rst_n[DIE_B] = 1'b1;
    wait_active(20000, ok);
    expect_true(sts[DIE_A].last_fatal == FATAL_PEER_RESET, "host records the peer reset", ok);
    allow_lreset = 1'b0;
    tick(2000);
    phase_end(ok);

    // Reset of die A between the halves of a flit, at both widths
    reset_mid_flit("reset_mid_flit_x16", 1'b0);
    reset_mid_flit("reset_mid_flit_x8", 1'b1);

    // Power-on with the link already up and resets released far apart
    phase_start("power_on_far_apart");
    ok           = 1'b1;
    allow_lreset = 1'b1;
    reset_dies(1'b1, 1'b1);
    tick(10);
    params       = u_phy.requested;
    rst_n[DIE_A] = 1'b1;
    tick(20);
    count = u_sb_ab.sent_count[SB_PARAM];
    tick(3000);
    expect_true(sts[DIE_A].state == LS_PARAM, "die A must wait in PARAM", ok);
    expect_true(u_sb_ab.sent_count[SB_PARAM] >= count + 40, "PARAM must repeat every 64 cycles",
                ok);
    rst_n[DIE_B] = 1'b1;
    wait_active(20000, ok);
    expect_true(u_phy.requested > params, "a retrain must find the flit boundary", ok);
    allow_lreset = 1'b0;
    tick(2000);
    phase_end(ok);

    // Both dies strapped as host
    phase_start("same_role");
    ok = 1'b1;
    reset_dies(1'b1, 1'b1);
    tick(10);
    set_roles(ROLE_HOST, ROLE_HOST);
    rst_n[DIE_A] = 1'b1;
    rst_n[DIE_B] = 1'b1;
    count        = active_count[DIE_A] + active_count[DIE_B];
    tick(3000);
    expect_true(sts[DIE_A].state == LS_PARAM && sts[DIE_B].state == LS_PARAM,
                "both dies must stay in PARAM", ok);
    expect_true(sts[DIE_A].last_fatal == FATAL_CONFIG && sts[DIE_B].last_fatal == FATAL_CONFIG,
                "configuration error reported", ok);
    expect_true(active_count[DIE_A] + active_count[DIE_B] == count, "never active", ok);
    reset_dies(1'b1, 1'b1);
    tick(10);
    set_roles(ROLE_HOST, ROLE_HOME);
    rst_n[DIE_A] = 1'b1;
    rst_n[DIE_B] = 1'b1;
    wait_active(20000, ok);
    tick(2000);
    phase_end(ok);

    // Link trained during a slow parameter exchange, so resynchronization follows it at once
    phase_start("link_up_during_param");
    ok = 1'b1;
    reset_dies(1'b1, 1'b1);
    u_phy.hold_down     = 1'b1;
    u_phy.force_retrain = 1'b1;
    u_sb_ab.latency     = 200;
    u_sb_ba.latency     = 200;
    tick(10);
    params             = u_phy.requested;
    rst_n[DIE_A]       = 1'b1;
    rst_n[DIE_B]       = 1'b1;
    rx_check_en[DIE_A] = 1'b1;
    rx_check_en[DIE_B] = 1'b1;
    rx_hold[DIE_A]     = 1'b0;
    rx_hold[DIE_B]     = 1'b0;
    u_phy.hold_down    = 1'b0;
    tick(150);
    expect_true(sts[DIE_A].state == LS_PARAM && sts[DIE_B].state == LS_PARAM && u_phy.up,
                "link must be up while both dies exchange parameters", ok);
    wait_active(20000, ok);
    expect_true(u_phy.requested == params, "no retrain is needed", ok);
    u_sb_ab.latency = 8;
    u_sb_ba.latency = 8;
    tick(2000);
    phase_end(ok);

    // The peer's DRAINED follows its SEQ_SYNC before this die's link is up, and the number handed over is still
    // the one that SEQ_SYNC carried. Die A sends nothing new, so that its replay buffer is empty at the retrain.
    phase_start("drained_ahead");
    ok       = 1'b1;
    send_pct = 0;
    waited   = 0;
    while (rbuf[DIE_A].size() != 0 && waited < 2000) begin
      tick(1);
      waited++;
    end
    expect_true(rbuf[DIE_A].size() == 0, "die A's replay buffer must empty", ok);
    expect_true(rx_exp[DIE_A] != '0, "die A's next expected number must not be zero", ok);
    count               = early_drained[DIE_B];
    // Keep the skew at the main band's latency, because the PHY model drops halves that arrive before a die's
    // link is up
    u_phy.skew_b        = 30;
    u_sb_ab.latency     = 2;
    u_sb_ba.latency     = 2;
    u_phy.force_retrain = 1'b1;
    tick(5);
    wait_active(4000, ok);
    expect_true(early_drained[DIE_B] > count, "DRAINED must reach die B before its link is up", ok);
    u_phy.skew_b    = 0;
    u_sb_ab.latency = 8;
    u_sb_ba.latency = 8;
    send_pct        = 70;
    tick(1500);
    phase_end(ok);

    // Stop traffic and check every credit comes home
    phase_start("drain");
    ok         = 1'b1;
    traffic_on = 1'b0;
    waited     = 0;
    while (waited < 20000 && (occ[DIE_A].sum() + occ[DIE_B].sum() + owed[DIE_A].sum() +
                              owed[DIE_B].sum() + part[DIE_A].sum() + part[DIE_B].sum() != 0 ||
                              rbuf[DIE_A].size() + rbuf[DIE_B].size() != 0)) begin
      tick(1);
      waited++;
    end
    tick(200);
    for (int die = 0; die < DIES; die++) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        expect_true(spendable(die, pool) == cap[1-die][pool], $sformatf(
                    "die %0d pool %0d ends with %0d credits, expected %0d",
                    die,
                    pool,
                    spendable(die, pool),
                    cap[1-die][pool]
                    ), ok);
      end
    end
    phase_end(ok);

    $display("%0d passed, %0d failed", passed, failed);

    // End with an error status, so that make sees a failed scenario
    if (failed != 0) begin
      $fatal(1, "%0d of %0d scenarios failed", failed, passed + failed);
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2000000;
    $display("ERROR timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "the run did not finish");
  end

endmodule
