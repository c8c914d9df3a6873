// Sideband channel model, one direction

module qd_lsm_tb_sb
  import qd_pkg::*;
  import qd_lsm_tb_pkg::*;
(
    input logic clk,

    // Sending die
    input  logic [ SB_W-1:0] tx_msg,
    input  logic             tx_valid,
    output logic             tx_ready,
    input  logic             tx_in_reset,
    input  logic [SEQ_W-1:0] tx_next_seq,

    // Receiving die
    output logic [SB_W-1:0] rx_msg,
    output logic            rx_valid,
    input  logic            rx_in_reset,

    // Messages added by the test as if the sender had sent them
    input logic            inject_valid,
    input logic [SB_W-1:0] inject_msg
);

  int unsigned latency = 8;
  int unsigned ready_pct = 80;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned sent_count     [16];
  int unsigned dropped = 0;
  tb_sb_t      queue          [ $];

  initial begin
    tx_ready = 1'b0;
    rx_valid = 1'b0;
    rx_msg   = '0;
    for (int idx = 0; idx < 16; idx++) begin
      sent_count[idx] = 0;
    end
  end

  // Handshake outputs are registers, so the transfer at the next edge is known here
  always @(negedge clk) begin
    qd_sb_msg_t msg;
    cycle++;
    tx_ready = ($urandom_range(99) < ready_pct);
    if (tx_valid && tx_ready) begin
      if (tx_in_reset) begin
        errors++;
        $display("ERROR sideband: message sent by a die in reset");
      end
      msg = qd_sb_msg_t'(tx_msg);
      sent_count[msg.mtype]++;
      // A SEQ_SYNC never claims a flit the sender has not received
      if (msg.mtype == SB_SEQ_SYNC && !seq_at_or_after(tx_next_seq, msg.payload[SEQ_W-1:0])) begin
        errors++;
        $display("ERROR sideband: SEQ_SYNC carries %0d, next expected is only %0d",
                 msg.payload[SEQ_W-1:0], tx_next_seq);
      end
      queue.push_back('{due: cycle + latency, msg: tx_msg});
    end
    if (inject_valid) begin
      queue.push_back('{due: cycle + latency, msg: inject_msg});
    end

    rx_valid = 1'b0;
    if (queue.size() > 0 && queue[0].due <= cycle) begin
      rx_msg = queue[0].msg;
      queue.pop_front();
      if (rx_in_reset) begin
        dropped++;
      end else begin
        rx_valid = 1'b1;
      end
    end
  end

endmodule
