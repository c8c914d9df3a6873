// Registered pick of a bank's next memory request

module qd_tagx_issue
  import qd_tagx_pkg::*;
#(
    localparam int unsigned WIDTH = TRK_ROWS,
    localparam int unsigned IDX_W = TRK_ROW_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] req,
    input  logic             load,
    input  logic             fresh_valid,
    input  logic [IDX_W-1:0] fresh_idx,
    output logic             next_valid,
    output logic [IDX_W-1:0] next_idx,
    output logic             pick_valid_q,
    output logic [IDX_W-1:0] pick_idx_q
);

  logic [WIDTH-1:0] above;
  logic [WIDTH-1:0] req_skip;
  logic [IDX_W-1:0] keep_upper_idx;
  logic [IDX_W-1:0] keep_lower_idx;
  logic [IDX_W-1:0] skip_upper_idx;
  logic [IDX_W-1:0] skip_lower_idx;
  logic             keep_upper_any;
  logic             keep_lower_any;
  logic             skip_upper_any;
  logic             skip_lower_any;
  logic             older_any;
  logic [IDX_W-1:0] older_idx;
  logic [IDX_W-1:0] next_q;

  // Prefer requests at or after the pointer
  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      above[i] = (IDX_W'(i) >= next_q);
    end
  end

  // Search with and without the registered pick, and let the late load choose. A loaded pick still
  // requests in its own cycle, so the search for the next cycle must leave it out.
  assign req_skip = req & ~(WIDTH'(1) << pick_idx_q);

  assign {keep_upper_any, keep_upper_idx} = first_set(req & above);
  assign {keep_lower_any, keep_lower_idx} = first_set(req);
  assign {skip_upper_any, skip_upper_idx} = first_set(req_skip & above);
  assign {skip_lower_any, skip_lower_idx} = first_set(req_skip);

  assign older_any = load ? skip_lower_any : keep_lower_any;
  assign older_idx = load ? (skip_upper_any ? skip_upper_idx : skip_lower_idx) :
      (keep_upper_any ? keep_upper_idx : keep_lower_idx);

  // Offer a request allocated now when no older one asks, so an idle bank loses no cycle to the register
  assign next_valid = older_any || fresh_valid;
  assign next_idx = older_any ? older_idx : fresh_idx;

  // Register the pick, and move the pointer past a loaded one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
      next_q       <= '0;
    end else begin
      pick_valid_q <= next_valid;
      pick_idx_q   <= next_idx;
      if (load) begin
        next_q <= pick_idx_q + IDX_W'(1);
      end
    end
  end

endmodule
