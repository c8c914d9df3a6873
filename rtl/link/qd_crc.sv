// Flit CRC generator and checker

module qd_crc
  import qd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // Transmit
    input  logic              lsm_cc_tx_adv,
    input  logic              rp_cc_valid_s3,
    input  logic              rp_cc_half1_s3,
    // The CRC field of the replay stage's half is replaced, never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [HALF_W-1:0] rp_cc_data_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ SEQ_W-1:0] rp_cc_ack_s4,
    input  logic              rp_cc_nak_s4,
    output logic              cc_lsm_valid_s5,
    output logic              cc_lsm_half1_s5,
    output logic [HALF_W-1:0] cc_lsm_data_s5,
    // Receive
    input  logic              lsm_cc_rx_valid_r1,
    input  logic              lsm_cc_rx_half1_r1,
    input  logic [HALF_W-1:0] lsm_cc_rx_data_r1,
    output logic              cc_rx_valid_r3,
    output logic              cc_rx_half1_r3,
    output logic              cc_rx_good_r3
);

  localparam int unsigned MSG_W = CRC_LSB;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_W = MSG_W / GROUPS;
  localparam int unsigned LATE_LSB = HDR_ACK_LSB;
  localparam int unsigned LATE_W = HDR_NAK_BIT - HDR_ACK_LSB + 1;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [MSG_W-1:0] LATE_MASK = {
    {(MSG_W - LATE_LSB - LATE_W) {1'b0}}, {LATE_W{1'b1}}, {LATE_LSB{1'b0}}
  };

  // Check the layout
  if (GROUPS * GROUP_W != MSG_W || HDR_NAK_BIT != HDR_ACK_LSB + SEQ_W || CRC_W != 32) begin :
      g_layout_check
    $error("qd_crc expects equal groups, nak just above ack and a 32-bit CRC");
  end

  // Advance the reflected CRC register by one zero bit
  function automatic logic [CRC_W-1:0] step_zero(logic [CRC_W-1:0] state);
    return {1'b0, state[CRC_W-1:1]} ^ (state[0] ? POLY : '0);
  endfunction

  // List the message bits that feed one CRC bit, starting from zero
  function automatic logic [MSG_W-1:0] crc_row(logic [$clog2(CRC_W)-1:0] crc_bit);
    logic [CRC_W-1:0] state;
    logic [MSG_W-1:0] row;
    state = POLY;
    for (int unsigned k = MSG_W; k > 0; k--) begin
      row[k-1] = state[crc_bit];
      state = step_zero(state);
    end
    return row;
  endfunction

  // Compute the CRC of an all-zero message, which carries the preset and the final inversion
  function automatic logic [CRC_W-1:0] crc_of_zero();
    logic [CRC_W-1:0] state;
    state = '1;
    for (int unsigned k = 0; k < MSG_W; k++) begin
      state = step_zero(state);
    end
    return ~state;
  endfunction

  localparam logic [CRC_W-1:0] CRC_ZERO = crc_of_zero();

  // Transmit stage 1 signals
  logic [ MSG_W-1:0]             tx_msg_s3;
  logic [ CRC_W-1:0][GROUPS-1:0] tx_part_s3;
  logic                          tx_valid_s4;
  logic                          tx_half1_s4;
  logic [ MSG_W-1:0]             tx_msg_s4;
  logic [ CRC_W-1:0][GROUPS-1:0] tx_part_s4;

  // Transmit stage 2 signals
  logic [LATE_W-1:0]             tx_late_s4;
  logic [ CRC_W-1:0]             tx_crc_s4;
  logic [ MSG_W-1:0]             tx_placed_s4;
  logic                          tx_valid_s5;
  logic                          tx_half1_s5;
  logic [HALF_W-1:0]             tx_data_s5;

  // Receive signals
  logic [ CRC_W-1:0][GROUPS-1:0] rx_part_r1;
  logic                          rx_valid_r2;
  logic                          rx_half1_r2;
  logic [ CRC_W-1:0][GROUPS-1:0] rx_part_r2;
  logic [ CRC_W-1:0]             rx_syndrome_r2;
  logic                          rx_valid_r3;
  logic                          rx_half1_r3;
  logic                          rx_good_r3;

  // Clear the ack and nak fields of half 0, which are filled in a cycle later
  assign tx_msg_s3 = rp_cc_data_s3[MSG_W-1:0] & ~(rp_cc_half1_s3 ? '0 : LATE_MASK);

  // Split each CRC bit into group parities
  for (genvar o = 0; o < CRC_W; o++) begin : g_crc_bit
    localparam logic [MSG_W-1:0] ROW = crc_row($clog2(CRC_W)'(o));

    logic tx_late_s4_bit;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [GROUP_W-1:0] rx_bits;

      assign tx_part_s3[o][g] = ^(tx_msg_s3[g*GROUP_W+:GROUP_W] & ROW[g*GROUP_W+:GROUP_W]);
      assign rx_bits = lsm_cc_rx_data_r1[g*GROUP_W+:GROUP_W] & ROW[g*GROUP_W+:GROUP_W];

      // Fold the received CRC bit into the last group
      if (g == GROUPS - 1) begin : g_fold
        assign rx_part_r1[o][g] = ^rx_bits ^ lsm_cc_rx_data_r1[CRC_LSB+o];
      end else begin : g_plain
        assign rx_part_r1[o][g] = ^rx_bits;
      end
    end

    // Add ack and nak by linearity
    assign tx_late_s4_bit = ^(tx_late_s4 & ROW[LATE_LSB+:LATE_W]);
    assign tx_crc_s4[o] = CRC_ZERO[o] ^ (^tx_part_s4[o]) ^ (!tx_half1_s4 && tx_late_s4_bit);

    assign rx_syndrome_r2[o] = CRC_ZERO[o] ^ (^rx_part_r2[o]);
  end

  // Register transmit stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_s4 <= 1'b0;
    end else if (lsm_cc_tx_adv) begin
      tx_valid_s4 <= rp_cc_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (lsm_cc_tx_adv && rp_cc_valid_s3) begin
      tx_half1_s4 <= rp_cc_half1_s3;
      tx_msg_s4   <= tx_msg_s3;
      tx_part_s4  <= tx_part_s3;
    end
  end

  // Place ack, nak and the CRC
  assign tx_late_s4 = {rp_cc_nak_s4, rp_cc_ack_s4};

  always_comb begin
    tx_placed_s4 = tx_msg_s4;
    if (!tx_half1_s4) begin
      tx_placed_s4[LATE_LSB+:LATE_W] = tx_late_s4;
    end
  end

  // Register transmit stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_s5 <= 1'b0;
    end else if (lsm_cc_tx_adv) begin
      tx_valid_s5 <= tx_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (lsm_cc_tx_adv && tx_valid_s4) begin
      tx_half1_s5 <= tx_half1_s4;
      tx_data_s5  <= {tx_crc_s4, tx_placed_s4};
    end
  end

  // Register receive stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_r2 <= 1'b0;
      rx_valid_r3 <= 1'b0;
    end else begin
      rx_valid_r2 <= lsm_cc_rx_valid_r1;
      rx_valid_r3 <= rx_valid_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (lsm_cc_rx_valid_r1) begin
      rx_half1_r2 <= lsm_cc_rx_half1_r1;
      rx_part_r2  <= rx_part_r1;
    end
    if (rx_valid_r2) begin
      rx_half1_r3 <= rx_half1_r2;
      rx_good_r3  <= (rx_syndrome_r2 == '0);
    end
  end

  assign cc_lsm_valid_s5 = tx_valid_s5;
  assign cc_lsm_half1_s5 = tx_half1_s5;
  assign cc_lsm_data_s5  = tx_data_s5;
  assign cc_rx_valid_r3  = rx_valid_r3;
  assign cc_rx_half1_r3  = rx_half1_r3;
  assign cc_rx_good_r3   = rx_good_r3;

endmodule
