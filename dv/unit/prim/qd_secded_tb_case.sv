// SECDED test case

module qd_secded_tb_case #(
    parameter int unsigned DATA_W         = 64,
    parameter int unsigned EXPECT_CHECK_W = 8,
    parameter int unsigned PATTERNS       = 12,
    parameter int unsigned TRIPLES        = 2000,
    parameter int unsigned SEED           = 1
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned CHECK_W = qd_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CODE_W-1:0] flips;
  logic [DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  logic [DATA_W-1:0] data_out;
  logic single_error;
  logic double_error;
  logic [CHECK_W-1:0] check_out;

  qd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_in  (data),
      .check_out(check)
  );

  assign {check_in, data_in} = {check, data} ^ flips;

  qd_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_in     (data_in),
      .check_in    (check_in),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Re-encode the corrected word to see how far it lies from what was received
  qd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc_out (
      .data_in  (data_out),
      .check_out(check_out)
  );

  initial begin
    qd_tb_rng rng;
    logic [31:0] word;
    qd_tb_tally tally;

    rng   = new(64'(SEED));
    tally = new($sformatf("qd_secded D%0d", DATA_W));
    done  = 1'b0;
    tally.check(CHECK_W == EXPECT_CHECK_W, "check width");

    for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
      // Fixed patterns first, then random words
      case (pattern)
        0: data = '0;
        1: data = '1;
        2: data = {(DATA_W / 2) {2'b01}};
        3: begin
          data = '0;
          data[0] = 1'b1;
        end
        default: begin
          for (int unsigned i = 0; i < DATA_W; i++) begin
            if (i % 32 == 0) word = rng.next();
            data[i] = word[i%32];
          end
        end
      endcase

      // No error
      flips = '0;
      #1;
      tally.check(data_out == data && !single_error && !double_error, "clean word");

      // Every single flip is corrected
      for (int unsigned a = 0; a < CODE_W; a++) begin
        flips = '0;
        flips[a] = 1'b1;
        #1;
        tally.check(data_out == data && single_error && !double_error, $sformatf(
                    "single flip of bit %0d corrected", a));
      end

      // Every double flip is flagged and never taken for a single error
      for (int unsigned a = 0; a < CODE_W; a++) begin
        for (int unsigned b = a + 1; b < CODE_W; b++) begin
          flips = '0;
          flips[a] = 1'b1;
          flips[b] = 1'b1;
          #1;
          tally.check(double_error && !single_error, $sformatf(
                      "double flip of bits %0d and %0d flagged", a, b));
        end
      end

      // Three flips: flagged, and a claimed correction must land one bit from what was received
      for (int unsigned t = 0; t < TRIPLES; t++) begin
        int unsigned positions[3];
        positions[0] = rng.below(CODE_W);
        do positions[1] = rng.below(CODE_W); while (positions[1] == positions[0]);
        do
        positions[2] = rng.below(CODE_W);
        while (positions[2] == positions[0] || positions[2] == positions[1]);
        flips = '0;
        foreach (positions[i]) flips[positions[i]] = 1'b1;
        #1;
        tally.check(single_error != double_error, "three flips flagged once");
        if (single_error) begin
          tally.check($countones(data_out ^ data_in) + $countones(check_out ^ check_in) == 1,
                      "a claimed correction moves one bit to a codeword");
        end
      end
    end

    $display("qd_secded D%0d C%0d: %0d patterns, %0d passed, %0d failed", DATA_W, CHECK_W,
             PATTERNS, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
