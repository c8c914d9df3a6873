// Sideband queue and receive register

module qd_lsm_sb
  import qd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sideband channel
    output logic [SB_W-1:0] sb_tx_msg,
    output logic            sb_tx_valid,
    input  logic            sb_tx_ready,
    input  logic [SB_W-1:0] sb_rx_msg,
    input  logic            sb_rx_valid,

    // State machine
    input  logic       st_sb_tx_valid,
    input  qd_sb_msg_t st_sb_tx_msg,
    output logic       sb_st_tx_ready,
    output logic       sb_st_rx_valid,
    output qd_sb_msg_t sb_st_rx_msg
);

  localparam int unsigned TX_DEPTH = 4;
  localparam int unsigned TX_COUNT_W = $clog2(TX_DEPTH + 1);

  logic       [TX_COUNT_W-1:0] tx_count;
  logic                        unused_count;
  logic                        rx_valid_q;
  qd_sb_msg_t                  rx_msg_q;

  // Queue outgoing messages in front of the channel
  qd_fifo #(
      .WIDTH(SB_W),
      .DEPTH(TX_DEPTH)
  ) u_tx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (st_sb_tx_valid),
      .in_ready (sb_st_tx_ready),
      .in_data  (st_sb_tx_msg),
      .out_valid(sb_tx_valid),
      .out_ready(sb_tx_ready),
      .out_data (sb_tx_msg),
      .count    (tx_count)
  );

  assign unused_count = ^tx_count;

  // Register every received message for decode in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= sb_rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sb_rx_valid) begin
      rx_msg_q <= sb_rx_msg;
    end
  end

  assign sb_st_rx_valid = rx_valid_q;
  assign sb_st_rx_msg   = rx_msg_q;

endmodule
