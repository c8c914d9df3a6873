// Stream unit looped back through a model link

module qd_strm_tb
  import qd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              link_reset,
    input  logic              closed,
    input  logic [       7:0] link_send_chance,
    input  logic              st_in_valid,
    output logic              st_in_ready,
    input  logic [LINE_W-1:0] st_in_data,
    input  logic              st_in_last,
    input  logic [       6:0] st_in_bytes,
    output logic              st_out_valid,
    input  logic              st_out_ready,
    output logic [LINE_W-1:0] st_out_data,
    output logic              st_out_last,
    output logic [       6:0] st_out_bytes,
    output logic              overflow,
    output logic              idle,
    output logic              credit_error
);

  localparam int unsigned DELAY = 10;
  localparam int unsigned CREDITS = 256;

  logic      [FIT_VIEWS-1:0] st_pk_valid;
  qd_txfit_t [FIT_VIEWS-1:0] st_pk_fit;
  qd_txmsg_t [          1:0] st_pk_msg;
  logic      [          1:0] pk_st_pop;
  logic      [          1:0] up_st_valid;
  qd_rxent_t [          1:0] up_st_ent;
  logic      [          1:0] up_st_commit;
  logic      [          1:0] st_crd_free;
  logic      [    CRD_W-1:0] st_crd_avail;
  logic      [    CRD_W-1:0] credit_q;
  logic      [          1:0] reinit_q;
  logic      [    DELAY-1:0] line_valid_q;
  qd_txmsg_t [    DELAY-1:0] line_msg_q;
  logic      [         15:0] lfsr_q;
  logic                      send;

  qd_strm u_strm (
      .clk              (clk),
      .rst_n            (rst_n),
      .st_in_valid      (st_in_valid),
      .st_in_ready      (st_in_ready),
      .st_in_data       (st_in_data),
      .st_in_last       (st_in_last),
      .st_in_bytes      (st_in_bytes),
      .st_out_valid     (st_out_valid),
      .st_out_ready     (st_out_ready),
      .st_out_data      (st_out_data),
      .st_out_last      (st_out_last),
      .st_out_bytes     (st_out_bytes),
      .st_pk_valid      (st_pk_valid),
      .st_pk_fit        (st_pk_fit),
      .st_pk_msg        (st_pk_msg),
      .pk_st_pop        (pk_st_pop),
      .up_st_valid      (up_st_valid),
      .up_st_ent        (up_st_ent),
      .up_st_commit     (up_st_commit),
      .st_crd_free      (st_crd_free),
      .st_crd_avail     (st_crd_avail),
      .st_lsm_overflow  (overflow),
      .st_lsm_idle      (idle),
      .lsm_st_link_reset(link_reset),
      .lsm_st_closed    (closed)
  );

  // Send the head behind the last take with a chance when a credit is left. The packer's pop register holds the
  // last take, and the head behind a pop of one lane is the second entry shown.
  assign send = (pk_st_pop[0] ? st_pk_valid[1] : st_pk_valid[0]) && (lfsr_q[7:0] < link_send_chance) &&
      (credit_q != '0) && !link_reset &&
      (reinit_q == '0);

  // Pop in the next cycle what was sent, as the packer does from its register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_st_pop <= '0;
    end else begin
      pk_st_pop <= {1'b0, send};
    end
  end

  // Commit every written beat in the next cycle, as the unpacker does for an accepted flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_st_commit <= '0;
    end else begin
      up_st_commit <= up_st_valid;
    end
  end

  always_comb begin
    up_st_valid = {1'b0, line_valid_q[DELAY-1]};
    up_st_ent = '0;
    up_st_ent[0].head = line_msg_q[DELAY-1].head;
    up_st_ent[0].data = line_msg_q[DELAY-1].data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      lfsr_q       <= 16'hACE1;
      credit_q     <= CRD_W'(CREDITS);
      reinit_q     <= '0;
    end else begin
      lfsr_q       <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      line_valid_q <= link_reset ? '0 : {line_valid_q[DELAY-2:0], pk_st_pop[0]};
      // Load the credits two cycles after the link reset, when the registered free entries have settled
      reinit_q     <= {reinit_q[0], link_reset};
      if (reinit_q[1]) begin
        credit_q <= st_crd_avail;
      end else begin
        credit_q <= credit_q - CRD_W'(send) + CRD_W'(st_crd_free);
      end
    end
  end

  // Read the payload of a take in the next cycle, as the oldest entry before its pop
  always_ff @(posedge clk) begin
    line_msg_q <= {line_msg_q[DELAY-2:0], st_pk_msg[0]};
  end

  assign credit_error = (credit_q > CRD_W'(CREDITS));

endmodule
