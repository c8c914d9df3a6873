// SECDED encoder

module qd_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = qd_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_in,
    output logic [CHECK_W-1:0] check_out
);

  localparam qd_secded_pkg::columns_t COLUMNS = qd_secded_pkg::columns(DATA_W);

  // Check the parameters
  if (DATA_W > qd_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("qd_secded_enc supports at most MAX_DATA_W data bits");
  end

  // Take each check bit as the parity of the data bits whose column has its row set
  for (genvar r = 0; r < CHECK_W; r++) begin : g_check
    logic [DATA_W-1:0] row_mask;

    for (genvar d = 0; d < DATA_W; d++) begin : g_bit
      assign row_mask[d] = COLUMNS[d][r];
    end

    assign check_out[r] = ^(data_in & row_mask);
  end

endmodule
