// Identifier picker for locally generated answers

module qd_cport_pick #(
    parameter int unsigned ENTRIES = 256,
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         load,
    input  logic [ENTRIES-1:0]           load_set,
    output logic [ENTRIES-1:0]           pick_clear,
    output logic [        1:0]           out_valid,
    output logic [        1:0][ID_W-1:0] out_id,
    input  logic                         out_take
);

  // Even identifiers feed one picker and odd ones the other, so two go out a cycle
  localparam int unsigned HALF = ENTRIES / 2;
  localparam int unsigned HALF_ID_W = ID_W - 1;

  if (ENTRIES < 4 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_entries_check
    $error("qd_cport_pick needs a power-of-two ENTRIES of at least 4");
  end

  function automatic logic [HALF-1:0] lowest_onehot(logic [HALF-1:0] set);
    logic [HALF-1:0] below;
    below = set << 1;
    for (int unsigned span = 1; span < HALF; span = span * 2) begin
      below = below | (below << span);
    end
    lowest_onehot = set & ~below;
  endfunction

  function automatic logic [HALF_ID_W-1:0] onehot_index(logic [HALF-1:0] onehot);
    onehot_index = '0;
    for (int unsigned i = 0; i < HALF; i++) begin
      if (onehot[i]) begin
        onehot_index = onehot_index | HALF_ID_W'(i);
      end
    end
  endfunction

  logic [  ENTRIES-1:0]           pend_d;
  logic [     HALF-1:0]           even_set;
  logic [     HALF-1:0]           odd_set;
  logic [     HALF-1:0]           even_onehot;
  logic [     HALF-1:0]           odd_onehot;
  logic                           even_any;
  logic                           odd_any;
  logic [HALF_ID_W-1:0]           even_index;
  logic [HALF_ID_W-1:0]           odd_index;
  logic                           pick_en;
  logic [          1:0]           out_valid_d;
  logic [          1:0][ID_W-1:0] out_id_d;

  logic [  ENTRIES-1:0]           pend_q;
  logic [          1:0]           out_valid_q;
  logic [          1:0][ID_W-1:0] out_id_q;

  // Split by parity and pick the lowest of each
  for (genvar i = 0; i < HALF; i++) begin : g_split
    assign even_set[i] = pend_q[2*i];
    assign odd_set[i]  = pend_q[2*i+1];
  end

  assign even_onehot = lowest_onehot(even_set);
  assign odd_onehot = lowest_onehot(odd_set);
  assign even_any = |even_set;
  assign odd_any = |odd_set;
  assign even_index = onehot_index(even_onehot);
  assign odd_index = onehot_index(odd_onehot);

  // Refill the output register when it is empty or taken
  assign pick_en = !out_valid_q[0] || out_take;

  for (genvar i = 0; i < HALF; i++) begin : g_clear
    assign pick_clear[2*i]   = pick_en && even_onehot[i];
    assign pick_clear[2*i+1] = pick_en && odd_onehot[i];
  end

  assign pend_d = (pend_q | (load ? load_set : '0)) & ~pick_clear;

  // Move an odd pick to lane 0 when no even one is pending
  always_comb begin
    out_valid_d = '0;
    out_id_d = '0;
    if (even_any) begin
      out_valid_d = {odd_any, 1'b1};
      out_id_d[0] = {even_index, 1'b0};
      out_id_d[1] = {odd_index, 1'b1};
    end else if (odd_any) begin
      out_valid_d = 2'b01;
      out_id_d[0] = {odd_index, 1'b1};
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= '0;
      out_valid_q <= '0;
    end else begin
      pend_q <= pend_d;
      if (pick_en) begin
        out_valid_q <= out_valid_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_en) begin
      out_id_q <= out_id_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_id = out_id_q;

endmodule
