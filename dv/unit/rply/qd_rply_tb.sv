// Replay unit test top: two dies, each a replay unit and a CRC stage

module qd_rply_tb
  import qd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [ 1:0]             adv,
    input  logic [15:0]             cfg_timeout,
    input  logic [ 1:0]             active,
    input  logic [ 1:0]             flush,
    input  logic [ 1:0]             sync_valid,
    input  logic [ 1:0]             ack_hold,
    input  logic [ 1:0][ SEQ_W-1:0] sync_seq,
    input  logic [ 1:0]             pk_valid,
    input  logic [ 1:0]             pk_half1,
    input  logic [ 1:0][HALF_W-1:0] pk_data,
    input  logic [ 1:0]             rx_valid,
    input  logic [ 1:0]             rx_half1,
    input  logic [ 1:0][HALF_W-1:0] rx_data,
    output logic [ 1:0]             plan,
    output logic [ 1:0]             grant,
    output logic [ 1:0]             tx_valid,
    output logic [ 1:0]             tx_half1,
    output logic [ 1:0][HALF_W-1:0] tx_data,
    output logic [ 1:0][ SEQ_W-1:0] next_seq,
    output logic [ 1:0]             empty,
    output logic [ 1:0]             retrain_req,
    output logic [ 1:0]             fatal,
    output logic [ 1:0]             bad_stream,
    output logic [ 1:0]             done,
    output logic [ 1:0]             accept,
    output logic [ 1:0][       7:0] evt
);

  // Check the event width against the harness's list of events
  if ($bits(qd_rp_evt_t) != 8) begin : g_evt_check
    $error("qd_rply_tb: the harness reads 8 replay events");
  end

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic                    rp_cc_valid_s3;
    logic                    rp_cc_half1_s3;
    logic       [HALF_W-1:0] rp_cc_data_s3;
    logic       [ SEQ_W-1:0] rp_cc_ack_s4;
    logic                    rp_cc_nak_s4;
    logic                    cc_rx_valid_r3;
    logic                    cc_rx_half1_r3;
    logic                    cc_rx_good_r3;
    qd_rp_evt_t              rp_flt_evt;

    qd_rply u_rply (
        .clk               (clk),
        .rst_n             (rst_n),
        .lsm_tx_adv        (adv[side]),
        .cfg_rp_timeout    (cfg_timeout),
        .lsm_rp_active     (active[side]),
        .lsm_rp_flush      (flush[side]),
        .lsm_rp_sync_valid (sync_valid[side]),
        .lsm_rp_ack_hold   (ack_hold[side]),
        .lsm_rp_sync_seq   (sync_seq[side]),
        .rp_lsm_next_seq   (next_seq[side]),
        .rp_lsm_empty      (empty[side]),
        .rp_lsm_retrain_req(retrain_req[side]),
        .rp_lsm_fatal      (fatal[side]),
        .rp_pk_plan_s1     (plan[side]),
        .rp_pk_grant_s1    (grant[side]),
        .pk_rp_valid_s3    (pk_valid[side]),
        .pk_rp_half1_s3    (pk_half1[side]),
        .pk_rp_data_s3     (pk_data[side]),
        .rp_cc_valid_s3    (rp_cc_valid_s3),
        .rp_cc_half1_s3    (rp_cc_half1_s3),
        .rp_cc_data_s3     (rp_cc_data_s3),
        .rp_cc_ack_s4      (rp_cc_ack_s4),
        .rp_cc_nak_s4      (rp_cc_nak_s4),
        .lsm_rp_rx_valid_r1(rx_valid[side]),
        .lsm_rp_rx_half1_r1(rx_half1[side]),
        .lsm_rp_rx_hdr_r1  (rx_data[side][HDR_W-1:0]),
        .cc_rx_valid_r3    (cc_rx_valid_r3),
        .cc_rx_half1_r3    (cc_rx_half1_r3),
        .cc_rx_good_r3     (cc_rx_good_r3),
        .rp_up_done_r3     (done[side]),
        .rp_up_accept_r3   (accept[side]),
        .rp_lsm_bad_stream (bad_stream[side]),
        .rp_flt_evt        (rp_flt_evt)
    );

    qd_crc u_crc (
        .clk               (clk),
        .rst_n             (rst_n),
        .lsm_cc_tx_adv     (adv[side]),
        .rp_cc_valid_s3    (rp_cc_valid_s3),
        .rp_cc_half1_s3    (rp_cc_half1_s3),
        .rp_cc_data_s3     (rp_cc_data_s3),
        .rp_cc_ack_s4      (rp_cc_ack_s4),
        .rp_cc_nak_s4      (rp_cc_nak_s4),
        .cc_lsm_valid_s5   (tx_valid[side]),
        .cc_lsm_half1_s5   (tx_half1[side]),
        .cc_lsm_data_s5    (tx_data[side]),
        .lsm_cc_rx_valid_r1(rx_valid[side]),
        .lsm_cc_rx_half1_r1(rx_half1[side]),
        .lsm_cc_rx_data_r1 (rx_data[side]),
        .cc_rx_valid_r3    (cc_rx_valid_r3),
        .cc_rx_half1_r3    (cc_rx_half1_r3),
        .cc_rx_good_r3     (cc_rx_good_r3)
    );

    assign evt[side] = rp_flt_evt;
  end

  `define QD_RB_MACRO(side, column) \
  g_side[side].u_rply.u_rb.u_ram.g_macro.g_row[0].g_col[column].g_256x256.u_macro

  // Flip one stored bit of a replay buffer row. Bit b of the row sits in macro column b / 256.
  localparam int unsigned MACRO_W = 256;

  function automatic void flip_bit(input int side, input int row, input int bit_index);
    int column;
    int offset;
    column = bit_index / MACRO_W;
    offset = bit_index % MACRO_W;
    case ({
      side[0], column[2:0]
    })
      4'h0: `QD_RB_MACRO(0, 0).mem_q[row][offset] ^= 1'b1;
      4'h1: `QD_RB_MACRO(0, 1).mem_q[row][offset] ^= 1'b1;
      4'h2: `QD_RB_MACRO(0, 2).mem_q[row][offset] ^= 1'b1;
      4'h3: `QD_RB_MACRO(0, 3).mem_q[row][offset] ^= 1'b1;
      4'h4: `QD_RB_MACRO(0, 4).mem_q[row][offset] ^= 1'b1;
      4'h8: `QD_RB_MACRO(1, 0).mem_q[row][offset] ^= 1'b1;
      4'h9: `QD_RB_MACRO(1, 1).mem_q[row][offset] ^= 1'b1;
      4'hA: `QD_RB_MACRO(1, 2).mem_q[row][offset] ^= 1'b1;
      4'hB: `QD_RB_MACRO(1, 3).mem_q[row][offset] ^= 1'b1;
      4'hC: `QD_RB_MACRO(1, 4).mem_q[row][offset] ^= 1'b1;
      default: $error("flip_bit: no column %0d", column);
    endcase
  endfunction

  export "DPI-C" function flip_bit;

  `undef QD_RB_MACRO

endmodule
