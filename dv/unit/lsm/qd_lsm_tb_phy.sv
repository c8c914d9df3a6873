// PHY model for two dies

module qd_lsm_tb_phy
  import qd_pkg::*;
(
    input logic clk,

    // Die A
    input  logic [HALF_W-1:0] a_tx_data,
    input  logic              a_tx_valid,
    output logic [HALF_W-1:0] a_rx_data,
    output logic              a_rx_valid,
    output logic              a_link_up,
    output logic              a_width_x8,
    input  logic              a_retrain_req,
    output logic              a_retrain_ack,
    input  logic              a_rst_n,
    input  logic              a_nak_sent,

    // Die B
    input  logic [HALF_W-1:0] b_tx_data,
    input  logic              b_tx_valid,
    output logic [HALF_W-1:0] b_rx_data,
    output logic              b_rx_valid,
    output logic              b_link_up,
    output logic              b_width_x8,
    input  logic              b_retrain_req,
    output logic              b_retrain_ack,
    input  logic              b_rst_n,
    input  logic              b_nak_sent
);

  localparam int unsigned BEAT_W = HALF_W / 2;

  typedef struct packed {
    int unsigned       due;
    logic [HALF_W-1:0] data;
  } beat_t;

  int unsigned latency = 30;
  int unsigned train_cycles = 60;
  int unsigned ack_delay = 4;
  int unsigned skew_a = 0;
  int unsigned skew_b = 0;
  bit          next_x8 = 1'b0;
  bit          hold_down = 1'b1;
  bit          force_retrain = 1'b0;
  bit          up = 1'b0;
  bit          x8 = 1'b0;
  int unsigned cycle = 0;
  int unsigned up_cycles = 0;
  int unsigned train_left = 0;
  int unsigned a_req_wait = 0;
  int unsigned b_req_wait = 0;
  int unsigned retrains = 0;
  int unsigned requested = 0;
  beat_t       to_a                 [$];
  beat_t       to_b                 [$];

  // NAKs taken from each die, die A first
  int unsigned errors = 0;
  int unsigned nak_taken[2] = '{0, 0};
  int unsigned nak_counted[2] = '{0, 0};
  int unsigned nak_lost[2] = '{0, 0};
  int unsigned nak_half1[2] = '{0, 0};
  bit          nak_due[2] = '{1'b0, 1'b0};
  bit          first_held[2] = '{1'b0, 1'b0};
  bit          first_half1[2] = '{1'b0, 1'b0};
  bit          first_nak[2] = '{1'b0, 1'b0};

  initial begin
    a_rx_data     = '0;
    a_rx_valid    = 1'b0;
    a_link_up     = 1'b0;
    a_width_x8    = 1'b0;
    a_retrain_ack = 1'b0;
    b_rx_data     = '0;
    b_rx_valid    = 1'b0;
    b_link_up     = 1'b0;
    b_width_x8    = 1'b0;
    b_retrain_ack = 1'b0;
  end

  function automatic logic [HALF_W-1:0] lanes(logic [HALF_W-1:0] data);
    logic [HALF_W-1:0] out;
    out = data;
    if (x8) begin
      for (int unsigned word = BEAT_W / 32; word < HALF_W / 32; word++) begin
        out[32*word+:32] = $urandom();
      end
    end
    return out;
  endfunction

  task automatic go_down();
    up         = 1'b0;
    train_left = train_cycles;
    to_a.delete();
    to_b.delete();
    retrains++;
  endtask

  // Tell a half 0 header with the NAK bit set from the sending die's pattern
  function automatic bit nak_header(int unsigned die, logic [31:0] head);
    return head[31:24] == 8'(die + 1) && head[15:0] == 16'h5A5A && !head[16] && head[HDR_NAK_BIT];
  endfunction

  // Check the die's NAK event against the half 0 taken in the last cycle, then follow this cycle's transfer. A
  // half counts when its last beat is taken with the link up, which at x8 is the second beat since link-up. The
  // event of a die in reset is cleared, so it is not compared.
  task automatic watch_nak(int unsigned die, logic [HALF_W-1:0] data, logic valid, logic link_up, logic rst_n,
                           logic nak_sent);
    logic [31:0] head;
    bit          half1;
    bit          nak;

    if (rst_n && nak_sent != nak_due[die]) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR PHY: die %0d NAK event %0d, the half 0 taken in the last cycle gives %0d", die + 1,
                 nak_sent, nak_due[die]);
      end
    end
    if (rst_n && nak_sent) begin
      nak_counted[die]++;
    end
    nak_due[die] = 1'b0;
    head = data[31:0];

    // Halves handed over while the link is down, or cut by its fall between beats, are lost
    if (!rst_n || !up || !link_up) begin
      if (first_held[die] && !first_half1[die] && first_nak[die]) begin
        nak_lost[die]++;
      end else if (!first_held[die] && valid && nak_header(die, head)) begin
        nak_lost[die]++;
      end
      first_held[die] = 1'b0;
      return;
    end
    if (!valid) begin
      return;
    end
    if (x8 && !first_held[die]) begin
      first_held[die]  = 1'b1;
      first_half1[die] = head[16];
      first_nak[die]   = head[HDR_NAK_BIT];
      return;
    end
    half1 = x8 ? first_half1[die] : head[16];
    nak   = x8 ? first_nak[die] : head[HDR_NAK_BIT];
    first_held[die] = 1'b0;
    if (nak && !half1) begin
      nak_due[die] = 1'b1;
      nak_taken[die]++;
    end else if (nak) begin
      nak_half1[die]++;
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    a_retrain_ack = 1'b0;
    b_retrain_ack = 1'b0;

    // Acknowledge a held request after a short delay and retrain
    if (a_retrain_req) begin
      a_req_wait++;
    end else begin
      a_req_wait = 0;
    end
    if (b_retrain_req) begin
      b_req_wait++;
    end else begin
      b_req_wait = 0;
    end
    if (a_req_wait == ack_delay) begin
      a_retrain_ack = 1'b1;
      requested++;
      if (up) begin
        go_down();
      end
    end
    if (b_req_wait == ack_delay) begin
      b_retrain_ack = 1'b1;
      requested++;
      if (up) begin
        go_down();
      end
    end

    // Retrain on the test's command
    if (force_retrain) begin
      force_retrain = 1'b0;
      go_down();
    end

    // Train
    if (!up && !hold_down) begin
      if (train_left > 0) begin
        train_left--;
      end else begin
        up        = 1'b1;
        x8        = next_x8;
        up_cycles = 0;
      end
    end else if (up) begin
      up_cycles++;
    end

    a_link_up  = up && (up_cycles >= skew_a);
    b_link_up  = up && (up_cycles >= skew_b);
    a_width_x8 = x8;
    b_width_x8 = x8;

    watch_nak(0, a_tx_data, a_tx_valid, a_link_up, a_rst_n, a_nak_sent);
    watch_nak(1, b_tx_data, b_tx_valid, b_link_up, b_rst_n, b_nak_sent);

    // Carry data with a fixed latency, on lanes 0 to 7 only at x8
    if (up && a_tx_valid && a_link_up) begin
      to_b.push_back('{due: cycle + latency, data: a_tx_data});
    end
    if (up && b_tx_valid && b_link_up) begin
      to_a.push_back('{due: cycle + latency, data: b_tx_data});
    end

    a_rx_valid = 1'b0;
    b_rx_valid = 1'b0;
    if (to_a.size() > 0 && to_a[0].due <= cycle) begin
      a_rx_valid = a_link_up;
      a_rx_data  = lanes(to_a[0].data);
      to_a.pop_front();
    end else begin
      a_rx_data = {HALF_W / 32{$urandom()}};
    end
    if (to_b.size() > 0 && to_b[0].due <= cycle) begin
      b_rx_valid = b_link_up;
      b_rx_data  = lanes(to_b[0].data);
      to_b.pop_front();
    end else begin
      b_rx_data = {HALF_W / 32{$urandom()}};
    end
  end

endmodule
