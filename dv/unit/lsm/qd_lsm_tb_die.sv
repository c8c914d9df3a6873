// One die of the link state machine testbench

module qd_lsm_tb_die
  import qd_pkg::*;
  import qd_lsm_tb_pkg::*;
#(
    parameter int unsigned DIE  = 1,
    parameter int unsigned PEER = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       role,
    input  qd_cfg_t    cfg,
    output qd_ls_sts_t sts,
    output qd_ls_evt_t evt,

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

    // Replay unit stand-in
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

    // Packer, unpacker and port stand-ins
    output logic [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail,
    input  logic [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    output logic [POOLS-1:0][  RET_W-1:0] crd_pk_ret,
    output logic                          crd_pk_ret_pending,
    input  logic                          pk_crd_ret_taken,
    input  logic                          up_crd_ret_valid,
    input  logic [POOLS-1:0][  RET_W-1:0] up_crd_ret,
    input  logic [POOLS-1:0]              up_crd_partial,
    input  logic [POOLS-1:0][        1:0] cp_crd_free,
    input  logic [POOLS-1:0][  CRD_W-1:0] cp_crd_avail,
    input  logic                          up_lsm_bad_encoding,
    input  logic                          cp_lsm_overflow,
    output logic                          lsm_up_flush,
    output logic                          lsm_pk_flush,
    output logic                          lsm_cp_active,
    output logic                          lsm_cp_link_reset,

    // Credit hand-off, watched by the test
    output logic                            lsm_crd_snap,
    output logic                            lsm_crd_load_valid,
    output qd_pool_e                        lsm_crd_load_pool,
    output logic     [CRD_W-1:0]            lsm_crd_load_count,
    output logic                            lsm_crd_clear,
    output logic     [POOLS-1:0][CRD_W-1:0] crd_lsm_init,
    output logic                            crd_lsm_overflow,
    output logic                            lsm_tx_adv,

    // Receive checks
    input logic rx_check_en
);

  logic                     cc_lsm_valid_s5;
  logic                     cc_lsm_half1_s5;
  logic        [HALF_W-1:0] cc_lsm_data_s5;
  logic        [      31:0] cc_count_q;
  logic                     lsm_rx_valid_r1;
  logic                     lsm_rx_half1_r1;
  logic        [HALF_W-1:0] lsm_rx_data_r1;

  int unsigned              gap_pct = 5;
  int unsigned              rx_halves = 0;
  int unsigned              rx_errors = 0;
  bit                       rx_have_last = 1'b0;
  bit                       rx_last_half1 = 1'b0;
  int unsigned              rx_last_count = 0;

  qd_lsm u_lsm (
      .clk                (clk),
      .rst_n              (rst_n),
      .role               (role),
      .cfg                (cfg),
      .lsm_flt_sts        (sts),
      .lsm_flt_evt        (evt),
      .phy_tx_data        (phy_tx_data),
      .phy_tx_valid       (phy_tx_valid),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (phy_rx_valid),
      .phy_link_up        (phy_link_up),
      .phy_width_x8       (phy_width_x8),
      .phy_retrain_req    (phy_retrain_req),
      .phy_retrain_ack    (phy_retrain_ack),
      .sb_tx_msg          (sb_tx_msg),
      .sb_tx_valid        (sb_tx_valid),
      .sb_tx_ready        (sb_tx_ready),
      .sb_rx_msg          (sb_rx_msg),
      .sb_rx_valid        (sb_rx_valid),
      .lsm_tx_adv         (lsm_tx_adv),
      .cc_lsm_valid_s5    (cc_lsm_valid_s5),
      .cc_lsm_half1_s5    (cc_lsm_half1_s5),
      .cc_lsm_data_s5     (cc_lsm_data_s5),
      .lsm_rx_valid_r1    (lsm_rx_valid_r1),
      .lsm_rx_half1_r1    (lsm_rx_half1_r1),
      .lsm_rx_data_r1     (lsm_rx_data_r1),
      .lsm_rp_active      (lsm_rp_active),
      .lsm_rp_flush       (lsm_rp_flush),
      .lsm_rp_sync_valid  (lsm_rp_sync_valid),
      .lsm_rp_ack_hold    (lsm_rp_ack_hold),
      .lsm_rp_sync_seq    (lsm_rp_sync_seq),
      .rp_lsm_next_seq    (rp_lsm_next_seq),
      .rp_lsm_empty       (rp_lsm_empty),
      .rp_lsm_retrain_req (rp_lsm_retrain_req),
      .rp_lsm_fatal       (rp_lsm_fatal),
      .rp_lsm_bad_stream  (rp_lsm_bad_stream),
      .lsm_crd_snap       (lsm_crd_snap),
      .lsm_crd_load_valid (lsm_crd_load_valid),
      .lsm_crd_load_pool  (lsm_crd_load_pool),
      .lsm_crd_load_count (lsm_crd_load_count),
      .lsm_crd_clear      (lsm_crd_clear),
      .crd_lsm_init       (crd_lsm_init),
      .crd_lsm_overflow   (crd_lsm_overflow),
      .lsm_up_flush       (lsm_up_flush),
      .up_lsm_bad_encoding(up_lsm_bad_encoding),
      .lsm_pk_flush       (lsm_pk_flush),
      .lsm_cp_active      (lsm_cp_active),
      .lsm_cp_link_reset  (lsm_cp_link_reset),
      .cp_lsm_overflow    (cp_lsm_overflow),
      .ax_lsm_overflow    (1'b0),
      .st_lsm_overflow    (1'b0),
      .rp_lsm_acked       (1'b0),
      .rp_lsm_tx_next     ('0),
      .crd_lsm_ret_pending(crd_pk_ret_pending),
      .cp_lsm_idle        (1'b0),
      .ax_lsm_idle        (1'b0),
      .st_lsm_idle        (1'b0),
      .tx_lsm_req_valid   (2'b00),
      .lsm_cp_closed      (),
      .rq_req_valid       (2'b00),
      .mc_snp_valid       (1'b0),
      .s_axi_awvalid      (1'b0),
      .s_axi_arvalid      (1'b0),
      .st_in_valid        (1'b0)
  );

  qd_crd u_crd (
      .clk               (clk),
      .rst_n             (rst_n),
      .role              (role),
      .crd_pk_avail      (crd_pk_avail),
      .pk_crd_debit      (pk_crd_debit),
      .pk_crd_held       ('0),
      .crd_pk_ret        (crd_pk_ret),
      .crd_pk_ret_pending(crd_pk_ret_pending),
      .pk_crd_ret_taken  (pk_crd_ret_taken),
      .up_crd_ret_valid  (up_crd_ret_valid),
      .up_crd_ret        (up_crd_ret),
      .up_crd_partial    (up_crd_partial),
      .cp_crd_free       (cp_crd_free),
      .cp_crd_avail      (cp_crd_avail),
      .lsm_crd_snap      (lsm_crd_snap),
      .crd_lsm_init      (crd_lsm_init),
      .lsm_crd_load_valid(lsm_crd_load_valid),
      .lsm_crd_load_pool (lsm_crd_load_pool),
      .lsm_crd_load_count(lsm_crd_load_count),
      .lsm_crd_clear     (lsm_crd_clear),
      .crd_lsm_overflow  (crd_lsm_overflow)
  );

  // Stand in for the CRC stage register with numbered halves and some idle flit slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_lsm_valid_s5 <= 1'b0;
      cc_lsm_half1_s5 <= 1'b1;
      cc_count_q      <= '0;
    end else if (lsm_tx_adv) begin
      if (cc_lsm_half1_s5) begin
        cc_lsm_half1_s5 <= 1'b0;
        if ($urandom_range(99) < gap_pct) begin
          cc_lsm_valid_s5 <= 1'b0;
        end else begin
          cc_lsm_valid_s5 <= 1'b1;
          cc_count_q      <= cc_count_q + 1;
        end
      end else begin
        cc_lsm_half1_s5 <= 1'b1;
      end
    end
  end

  assign cc_lsm_data_s5 = tb_pattern(DIE, cc_count_q, cc_lsm_half1_s5);

  // Check every received half against the pattern and the order of halves
  always @(negedge clk) begin
    logic        [31:0] head;
    logic               half1;
    int unsigned        count;
    bit                 bad;
    if (!phy_link_up || !rst_n) begin
      rx_have_last = 1'b0;
    end
    if (rst_n && lsm_rx_valid_r1) begin
      head  = lsm_rx_data_r1[31:0];
      half1 = head[16];
      count = lsm_rx_data_r1[63:32];
      bad   = 1'b0;
      if (head[31:24] != 8'(PEER) || lsm_rx_data_r1 != tb_pattern(PEER, count, half1)) begin
        bad = 1'b1;
      end else if (half1 != lsm_rx_half1_r1) begin
        bad = 1'b1;
      end else if (!rx_have_last) begin
        bad = half1;
      end else if (!rx_last_half1) begin
        bad = !(half1 && count == rx_last_count);
      end else begin
        bad = !(!half1 && count == rx_last_count + 1);
      end
      if (rx_check_en) begin
        rx_halves++;
        if (bad) begin
          rx_errors++;
          if (rx_errors < 10) begin
            $display("ERROR die %0d: received half %0d of flit %0d out of order or corrupt", DIE,
                     half1, count);
          end
        end
      end
      rx_have_last  = 1'b1;
      rx_last_half1 = half1;
      rx_last_count = count;
    end
  end

endmodule
