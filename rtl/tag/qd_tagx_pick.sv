// Round-robin pick of one request

module qd_tagx_pick
  import qd_tagx_pkg::*;
#(
    localparam int unsigned WIDTH = TRK_ROWS,
    localparam int unsigned IDX_W = TRK_ROW_W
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
  logic             upper_any;
  logic             lower_any;

  logic [IDX_W-1:0] next_q;

  // Prefer requests at or after the pointer
  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      above[i] = (IDX_W'(i) >= next_q);
    end
  end

  assign upper = req & above;

  // Find the lowest request at or after the pointer, or else the lowest of all
  assign {upper_any, upper_idx} = first_set(upper);
  assign {lower_any, lower_idx} = first_set(req);

  assign pick_valid = lower_any;
  assign pick_idx = upper_any ? upper_idx : lower_idx;

  // Move the pointer past a taken pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (take && pick_valid) begin
      next_q <= pick_idx + IDX_W'(1);
    end
  end

endmodule
