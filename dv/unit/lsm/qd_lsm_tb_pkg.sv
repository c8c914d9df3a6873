// Link state machine testbench definitions

package qd_lsm_tb_pkg;
  import qd_pkg::*;

  localparam int unsigned WORDS = HALF_W / 32;

  // Flit of the credit-flow model, with messages and returns per pool
  typedef struct packed {
    logic [SEQ_W-1:0]              seq;
    logic [POOLS-1:0][DEBIT_W-1:0] msgs;
    logic [POOLS-1:0][RET_W-1:0]   rets;
  } tb_flit_t;

  typedef struct packed {
    int unsigned due;
    tb_flit_t    flit;
  } tb_band_t;

  typedef struct packed {
    int unsigned      due;
    logic [SEQ_W-1:0] seq;
  } tb_ack_t;

  typedef struct packed {
    int unsigned     due;
    logic [SB_W-1:0] msg;
  } tb_sb_t;

  // NAK bit of a half, set in about half of the halves of either kind
  function automatic logic tb_nak(int unsigned count, logic half1);
    logic [31:0] mixed;
    mixed = count * 32'h9E37_79B1;
    return half1 ? mixed[20] : mixed[27];
  endfunction

  // Half-flit pattern that names its die, flit count and half. The NAK bit lies in the zero field above the
  // half flag, and half 1s carry it too, although only that of a half 0 is a NAK.
  function automatic logic [HALF_W-1:0] tb_pattern(int unsigned die, int unsigned count,
                                                   logic half1);
    logic [HALF_W-1:0] data;
    for (int unsigned word = 0; word < WORDS; word++) begin
      if (word == 0) begin
        data[32*word+:32] = {8'(die), 7'd0, half1, 16'h5A5A};
      end else if (word == 1) begin
        data[32*word+:32] = count;
      end else begin
        data[32*word+:32] = (count * 32'h9E37_79B1) ^ (word * 32'h85EB_CA6B) ^ {31'(die), half1};
      end
    end
    data[HDR_NAK_BIT] = tb_nak(count, half1);
    return data;
  endfunction

  // Sequence a lies in the window of 128 starting at b
  function automatic logic seq_at_or_after(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  function automatic logic [SB_W-1:0] sb_make(qd_sb_type_e mtype, logic [EPOCH_W-1:0] epoch,
                                              logic [23:0] payload);
    qd_sb_msg_t msg;
    msg.mtype   = mtype;
    msg.epoch   = epoch;
    msg.payload = payload;
    return msg;
  endfunction

endpackage
