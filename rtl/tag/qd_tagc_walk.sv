// Tag cache range walker

module qd_tagc_walk
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [RANGE_W-1:0] prot_base,
    input  logic                       rop_valid,
    input  qd_tag_rop_t                rop,
    output logic                       busy,
    output qd_tc_range_t               walk_range,
    // View of the set being walked
    output logic         [  SET_W-1:0] view_set,
    input  logic         [TC_WAYS-1:0] view_valid,
    input  logic         [TC_WAYS-1:0] view_dirty,
    // Operations
    output logic                       req_valid,
    output logic         [  SET_W-1:0] req_set,
    output logic         [  WAY_W-1:0] req_way,
    input  logic                       req_taken,
    input  logic                       op_done,
    input  logic                       op_again,
    // Write-backs
    input  logic                       wb_walk_pending,
    output logic                       marking,
    output logic                       range_done
);

  typedef enum logic [2:0] {
    WK_IDLE  = 3'd0,
    WK_START = 3'd1,
    WK_RANGE = 3'd2,
    WK_WALK  = 3'd3,
    WK_DRAIN = 3'd4
  } qd_wk_state_e;

  localparam int unsigned LINE_SHIFT = TLINE_NUM_W - RANGE_W;
  localparam int unsigned LOW_W = RANGE_W / 2;
  localparam int unsigned HIGH_W = RANGE_W - LOW_W;

  // Low half of a range register minus the protected base, with its borrow on top
  function automatic logic [LOW_W:0] low_offset(logic [LOW_W-1:0] value, logic [LOW_W-1:0] base);
    return {1'b0, value} - {1'b0, base};
  endfunction

  // Tag line number from the high half, clamped at the protected base
  function automatic logic [TLINE_NUM_W-1:0] tline_of_range(
      logic [HIGH_W-1:0] value, logic [HIGH_W-1:0] base, logic [LOW_W:0] low);
    logic [HIGH_W:0] high;
    high = {1'b0, value} - {1'b0, base} - (HIGH_W + 1)'(low[LOW_W]);
    if (high[HIGH_W]) return '0;
    return {high[HIGH_W-1:0], low[LOW_W-1:0], {LINE_SHIFT{1'b0}}};
  endfunction

  qd_wk_state_e               state_q;
  qd_tag_rop_t                rop_q;
  logic         [RANGE_W-1:0] prot_base_q;
  logic         [    LOW_W:0] low_base_q;
  logic         [    LOW_W:0] low_limit_q;
  logic         [  SET_W-1:0] set_q;
  logic         [TC_WAYS-1:0] visited_q;
  logic                       inflight_q;
  logic         [  WAY_W-1:0] way_q;
  logic         [TC_WAYS-1:0] candidates;
  logic         [  WAY_W-1:0] first;

  assign view_set = set_q;

  // Ways still to visit in this set
  assign candidates = view_valid & (walk_range.op == ROP_FLUSH ? view_dirty : '1) & ~visited_q;

  always_comb begin
    first = '0;
    for (int w = TC_WAYS - 1; w >= 0; w--) begin
      if (candidates[w]) first = WAY_W'(w);
    end
  end

  assign req_valid = state_q == WK_WALK && !inflight_q && |candidates;
  assign req_set = set_q;
  assign req_way = first;

  assign range_done = state_q == WK_DRAIN && !wb_walk_pending;

  // Mark the lines that enter the write-back buffer until every set has been visited
  assign marking = state_q == WK_START || state_q == WK_RANGE || state_q == WK_WALK;

  // Take the command and the protected base into flops before the subtractions
  always_ff @(posedge clk) begin
    if (state_q == WK_IDLE && rop_valid) begin
      rop_q       <= rop;
      prot_base_q <= prot_base;
    end
  end

  // Subtract the low halves a cycle ahead of the high halves
  always_ff @(posedge clk) begin
    if (state_q == WK_START) begin
      low_base_q  <= low_offset(rop_q.base[LOW_W-1:0], prot_base_q[LOW_W-1:0]);
      low_limit_q <= low_offset(rop_q.limit[LOW_W-1:0], prot_base_q[LOW_W-1:0]);
    end
  end

  // Keep busy in a flop as its complement, set and cleared with the moves out of and into WK_IDLE.
  // Busy then leaves the flop's inverted output for the register block with no gate after it. Stored
  // as it is, it passed an inverter and came within 100 ps of its budget.
  logic idle_q;

  assign busy = !idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= 1'b1;
      state_q    <= WK_IDLE;
      set_q      <= '0;
      visited_q  <= '0;
      inflight_q <= 1'b0;
      way_q      <= '0;
      walk_range <= '{op: ROP_NONE, default: '0};
    end else begin
      case (state_q)
        WK_IDLE: begin
          if (rop_valid && rop.op != ROP_NONE) begin
            idle_q  <= 1'b0;
            state_q <= WK_START;
          end
        end
        WK_START: begin
          state_q <= WK_RANGE;
        end
        WK_RANGE: begin
          state_q <= WK_WALK;
          set_q <= '0;
          visited_q <= '0;
          walk_range.op <= rop_q.op;
          walk_range.low <= tline_of_range(
              rop_q.base[RANGE_W-1:LOW_W], prot_base_q[RANGE_W-1:LOW_W], low_base_q
          );
          walk_range.high <= tline_of_range(
              rop_q.limit[RANGE_W-1:LOW_W], prot_base_q[RANGE_W-1:LOW_W], low_limit_q
          );
        end
        WK_WALK: begin
          if (req_taken) begin
            inflight_q <= 1'b1;
            way_q      <= first;
          end else if (!inflight_q && !(|candidates)) begin
            visited_q <= '0;
            set_q     <= set_q + 1'b1;
            if (&set_q) state_q <= WK_DRAIN;
          end
          if (op_done) begin
            inflight_q       <= 1'b0;
            visited_q[way_q] <= 1'b1;
          end
          if (op_again) begin
            inflight_q <= 1'b0;
          end
        end
        default: begin
          if (!wb_walk_pending) begin
            idle_q  <= 1'b1;
            state_q <= WK_IDLE;
          end
        end
      endcase
    end
  end

endmodule
