// Replay buffer with SECDED

module qd_rply_rb
  import qd_pkg::*;
#(
    localparam int unsigned ROWS  = 2 * RPLY_FLITS,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              lsm_tx_adv,
    input  logic              rp_rb_read,
    input  logic              rp_rb_write,
    input  logic [ ROW_W-1:0] rp_rb_row,
    input  logic              rp_rb_read_next,
    input  logic [ ROW_W-1:0] rp_rb_row_next,
    input  logic [HALF_W-1:0] rp_rb_wdata,
    output logic [HALF_W-1:0] rb_rp_rdata,
    output logic              rb_rp_rdata_bad,
    output logic              rb_rp_corrected,
    output logic              rb_rp_uncorrectable
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = HALF_W / WORD_W;
  localparam int unsigned CHECK_W = qd_secded_pkg::check_width(WORD_W);
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned RAM_W = WORDS * CODE_W;

  logic [ RAM_W-1:0] ram_wdata;
  logic [ RAM_W-1:0] ram_rdata;
  logic [HALF_W-1:0] fixed_data;
  logic [ WORDS-1:0] word_single;
  logic [ WORDS-1:0] word_double;
  logic              read_pending_q;
  logic [HALF_W-1:0] rdata_q;
  logic              rdata_bad_q;
  logic              corrected_q;
  logic              uncorrectable_q;

  // Encode and decode each word
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    qd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_in  (rp_rb_wdata[w*WORD_W+:WORD_W]),
        .check_out(ram_wdata[w*CODE_W+WORD_W+:CHECK_W])
    );

    assign ram_wdata[w*CODE_W+:WORD_W] = rp_rb_wdata[w*WORD_W+:WORD_W];

    qd_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data_in     (ram_rdata[w*CODE_W+:WORD_W]),
        .check_in    (ram_rdata[w*CODE_W+WORD_W+:CHECK_W]),
        .data_out    (fixed_data[w*WORD_W+:WORD_W]),
        .single_error(word_single[w]),
        .double_error(word_double[w])
    );
  end

  // Every read is announced a cycle ahead. A write that meets an announced read waits for the next
  // cycle without one, and a read of its row is answered from the waiting write.
  qd_ram_1p_copy #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (lsm_tx_adv && (rp_rb_read || rp_rb_write)),
      .we        (rp_rb_write),
      .addr      (rp_rb_row),
      .wdata     (ram_wdata),
      .ren_next  (rp_rb_read_next),
      .raddr_next(rp_rb_row_next),
      .rdata     (ram_rdata)
  );

  // Track the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      read_pending_q <= rp_rb_read;
    end
  end

  // Register the corrected half at the next stage advance. The RAM holds its output until
  // the next access, which also waits for an advance.
  always_ff @(posedge clk) begin
    if (lsm_tx_adv && read_pending_q) begin
      rdata_q <= fixed_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_bad_q <= 1'b0;
    end else if (lsm_tx_adv && read_pending_q) begin
      rdata_bad_q <= |word_double;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      corrected_q     <= lsm_tx_adv && read_pending_q && (|word_single);
      uncorrectable_q <= lsm_tx_adv && read_pending_q && (|word_double);
    end
  end

  assign rb_rp_rdata         = rdata_q;
  assign rb_rp_rdata_bad     = rdata_bad_q;
  assign rb_rp_corrected     = corrected_q;
  assign rb_rp_uncorrectable = uncorrectable_q;

endmodule
