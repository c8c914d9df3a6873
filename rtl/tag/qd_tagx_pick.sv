// Round-robin pick of one request

module qd_tagx_pick #(
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned IDX_W = unsigned'($clog2(WIDTH))
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] req,
    input  logic             take,
    output logic             pick_valid,
    output logic [IDX_W-1:0] pick_idx
);

  logic [WIDTH-1:0] above;
  logic [WIDTH-1:0] upper;
  logic [IDX_W-1:0] upper_idx;
  logic [IDX_W-1:0] lower_idx;

  logic [IDX_W-1:0] next_q;

  // Prefer requests at or after the pointer
  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      above[i] = (IDX_W'(i) >= next_q);
    end
  end

  assign upper = req & above;

  // Find the lowest set bit of each half of the search
  always_comb begin
    upper_idx = '0;
    lower_idx = '0;
    for (int i = int'(WIDTH) - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_idx = IDX_W'(i);
      end
      if (req[i]) begin
        lower_idx = IDX_W'(i);
      end
    end
  end

  assign pick_valid = (req != '0);
  assign pick_idx   = (upper != '0) ? upper_idx : lower_idx;

  // Move the pointer past a taken pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (take && pick_valid) begin
      next_q <= pick_idx + IDX_W'(1);
    end
  end

endmodule
