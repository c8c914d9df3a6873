// PHY framing and x8 gearbox

module qd_lsm_phy
  import qd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY data and status
    output logic [HALF_W-1:0] phy_tx_data,
    output logic              phy_tx_valid,
    input  logic [HALF_W-1:0] phy_rx_data,
    input  logic              phy_rx_valid,
    input  logic              phy_link_up,
    input  logic              phy_width_x8,

    // Transmit pipeline
    output logic              lsm_tx_adv,
    input  logic              cc_lsm_valid_s5,
    input  logic              cc_lsm_half1_s5,
    input  logic [HALF_W-1:0] cc_lsm_data_s5,
    input  logic              st_fr_tx_stop,

    // Receive pipeline
    output logic              lsm_rx_valid_r1,
    output logic              lsm_rx_half1_r1,
    output logic [HALF_W-1:0] lsm_rx_data_r1,

    // Link status to the state machine
    output logic fr_st_link_up,
    output logic fr_st_link_rise,
    output logic fr_st_link_fall,
    output logic fr_st_width_x8,
    output logic fr_st_tx_nak
);

  localparam int unsigned BEAT_W = HALF_W / 2;

  logic              link_rise_now;
  logic              link_framed;
  logic              down_seen_q;
  logic              up_q;
  logic              framed_q;
  logic              rise_q;
  logic              fall_q;
  logic              x8_q;

  logic              tx_x8_d;
  logic              tx_beat_d;
  logic              tx_x8_q;
  logic              tx_beat_q;
  logic              tx_adv_q;
  logic              tx_start;
  logic              tx_stop;
  logic              tx_on_q;

  logic              rx_x8;
  logic              rx_take;
  logic              rx_low_en;
  logic              rx_high_en;
  logic              rx_half_done;
  logic              rx_beat_q;
  logic              rx_half_q;
  logic              rx_valid_q;
  logic              rx_half1_q;
  logic [BEAT_W-1:0] rx_low_q;
  logic [BEAT_W-1:0] rx_high_q;

  // Track the link and sample the width as it comes up
  assign link_rise_now = phy_link_up && !up_q;

  // A link already up when reset ends has no known flit boundary in either direction. Send, receive and
  // report a rise only once it has fallen and come up again, because the peer may still be waiting for the
  // half 1 of a flit that the reset cut.
  assign link_framed   = phy_link_up && down_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_seen_q <= 1'b0;
      up_q        <= 1'b0;
      framed_q    <= 1'b0;
      rise_q      <= 1'b0;
      fall_q      <= 1'b0;
      x8_q        <= 1'b0;
    end else begin
      if (!phy_link_up) begin
        down_seen_q <= 1'b1;
      end
      up_q     <= phy_link_up;
      framed_q <= link_framed;
      rise_q   <= link_rise_now && down_seen_q;
      fall_q   <= !phy_link_up && up_q;
      if (link_rise_now) begin
        x8_q <= phy_width_x8;
      end
    end
  end

  // Advance the transmit pipeline after the second beat of a half at x8
  assign tx_x8_d   = phy_link_up && (link_rise_now ? phy_width_x8 : x8_q);
  assign tx_beat_d = tx_x8_d && tx_x8_q && !tx_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_x8_q   <= 1'b0;
      tx_beat_q <= 1'b0;
      tx_adv_q  <= 1'b1;
    end else begin
      tx_x8_q   <= tx_x8_d;
      tx_beat_q <= tx_beat_d;
      tx_adv_q  <= !tx_x8_d || tx_beat_d;
    end
  end

  // Start at the first half 0 after link-up, then follow the pipeline's own valid
  // Stop at the next flit boundary while low power holds st_fr_tx_stop
  assign tx_start     = !cc_lsm_half1_s5 && !tx_beat_q;
  assign tx_stop      = st_fr_tx_stop && tx_start;
  assign phy_tx_valid = framed_q && cc_lsm_valid_s5 && !tx_stop && (tx_on_q || tx_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_on_q <= 1'b0;
    end else begin
      tx_on_q <= framed_q && !tx_stop && (tx_on_q || (cc_lsm_valid_s5 && tx_start));
    end
  end

  // Send the CRC stage register as it is, or one beat of it at x8
  always_comb begin
    phy_tx_data = cc_lsm_data_s5;
    if (tx_x8_q) begin
      phy_tx_data[HALF_W-1:BEAT_W] = '0;
      phy_tx_data[BEAT_W-1:0]      = tx_beat_q ? cc_lsm_data_s5[HALF_W-1:BEAT_W] :
          cc_lsm_data_s5[BEAT_W-1:0];
    end
  end

  assign lsm_tx_adv   = tx_adv_q;

  // A NAK is sent when the last beat of a half 0 that carries it goes to the PHY while the link is up. Halves
  // handed over while the PHY is down, or cut by its fall, are lost.
  assign fr_st_tx_nak = phy_tx_valid && phy_link_up && !cc_lsm_half1_s5 && (!tx_x8_q || tx_beat_q) &&
      cc_lsm_data_s5[HDR_NAK_BIT];

  // Count received halves and beats from link-up
  assign rx_x8        = up_q ? x8_q : phy_width_x8;
  assign rx_take      = link_framed && phy_rx_valid;
  assign rx_low_en    = rx_take && !(rx_x8 && rx_beat_q);
  assign rx_high_en   = rx_take && !(rx_x8 && !rx_beat_q);
  assign rx_half_done = rx_high_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_q  <= 1'b0;
      rx_half_q  <= 1'b0;
      rx_valid_q <= 1'b0;
      rx_half1_q <= 1'b0;
    end else if (!link_framed) begin
      rx_beat_q  <= 1'b0;
      rx_half_q  <= 1'b0;
      rx_valid_q <= 1'b0;
      rx_half1_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_half_done;
      if (rx_take && rx_x8) begin
        rx_beat_q <= !rx_beat_q;
      end
      if (rx_half_done) begin
        rx_half1_q <= rx_half_q;
        rx_half_q  <= !rx_half_q;
      end
    end
  end

  // Gather a half, at x8 the low beat one cycle before the high one
  always_ff @(posedge clk) begin
    if (rx_low_en) begin
      rx_low_q <= phy_rx_data[BEAT_W-1:0];
    end
    if (rx_high_en) begin
      rx_high_q <= rx_x8 ? phy_rx_data[BEAT_W-1:0] : phy_rx_data[HALF_W-1:BEAT_W];
    end
  end

  assign lsm_rx_valid_r1 = rx_valid_q;
  assign lsm_rx_half1_r1 = rx_half1_q;
  assign lsm_rx_data_r1  = {rx_high_q, rx_low_q};

  assign fr_st_link_up   = up_q;
  assign fr_st_link_rise = rise_q;
  assign fr_st_link_fall = fall_q;
  assign fr_st_width_x8  = x8_q;

endmodule
