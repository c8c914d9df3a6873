// SECDED decoder

module qd_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = qd_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_in,
    input  logic [CHECK_W-1:0] check_in,
    output logic [ DATA_W-1:0] data_out,
    output logic               single_error,
    output logic               double_error
);

  localparam qd_secded_pkg::columns_t COLUMNS = qd_secded_pkg::columns(DATA_W);

  logic [CHECK_W-1:0] check_data;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;
  logic               odd;

  qd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_in  (data_in),
      .check_out(check_data)
  );

  // Compare the check bits
  assign syndrome = check_data ^ check_in;

  // Flip the data bit whose column matches
  for (genvar d = 0; d < DATA_W; d++) begin : g_flip
    assign flip[d] = (syndrome == COLUMNS[d][CHECK_W-1:0]);
  end

  assign data_out = data_in ^ flip;

  // Classify the error. An odd syndrome that names no bit comes from three or more errors.
  assign odd = ^syndrome;
  assign check_bit_error = $onehot(syndrome);
  assign single_error = odd && ((|flip) || check_bit_error);
  assign double_error = (|syndrome) && !single_error;

endmodule
