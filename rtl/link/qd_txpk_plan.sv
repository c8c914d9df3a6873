// Packer slot plan

module qd_txpk_plan
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic        [      SRCS-1:0][CNT_W-1:0] frame_count,
    input  logic        [   ENTRIES-1:0]            frame_ext,
    input  logic        [   CARRY_W-1:0]            frame_carry,
    input  logic        [LINE_CNT_W-1:0]            frame_lines,
    input  logic        [     LINES-1:0][KEY_W-1:0] frame_key,
    output qd_pk_base_t                             plan_base
);

  // The layout is fixed by the frame's counts: the continued line, the full-slot messages by source with
  // each mask in the slot after its request, the half-slot messages by source, then the data slots of the
  // announced lines in the order of their headers.

  logic [ENTRIES-1:0][     POS_W-1:0] req_slot;
  logic [ENTRIES-1:0]                 req_ext;
  logic [FULL_SRCS:0][     POS_W-1:0] full_base;
  logic [HALF_SRCS:0][     POS_W-1:0] half_base;
  logic [  POS_W-1:0]                 data_base;
  logic [  LINES-1:0][LINE_IDX_W-1:0] line_rank;
  logic [  LINES-1:0][LINE_IDX_W-1:0] rank_line;
  logic [  LINES-1:0]                 line_live;

  // Lay out the requests and their masks
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      req_ext[entry] = frame_ext[entry] && (CNT_W'(entry) < frame_count[SRC_MASKED]);
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      req_slot[entry] = POS_W'(frame_carry) + POS_W'(entry) +
          POS_W'($countones(req_ext & ((ENTRIES'(1) << entry) - ENTRIES'(1))));
    end
  end

  // Find where each source's run starts. The sums are written as balanced trees, because a chain of adders
  // through all eight counts does not fit the plan cycle.
  always_comb begin
    logic [POS_W-1:0] masks;
    logic [POS_W-1:0] head_req;
    logic [POS_W-1:0] head_snp;
    logic [POS_W-1:0] full_end;
    logic [POS_W-1:0] half_one;
    logic [POS_W-1:0] half_two;
    logic [POS_W-1:0] half_three;
    logic [POS_W-1:0] half_four;
    logic [POS_W-1:0] half_all;

    masks = POS_W'($countones(req_ext));
    head_req = POS_W'(frame_carry) + POS_W'(frame_count[FULL_ORDER[0]]);
    head_snp = masks + POS_W'(frame_count[FULL_ORDER[1]]);
    full_base[0] = POS_W'(frame_carry);
    full_base[1] = head_req + masks;
    full_base[2] = head_req + head_snp;
    full_end = (head_req + head_snp) + POS_W'(frame_count[FULL_ORDER[2]]);
    full_base[3] = full_end;

    half_one = POS_W'(frame_count[HALF_ORDER[0]]);
    half_two = POS_W'(frame_count[HALF_ORDER[0]]) + POS_W'(frame_count[HALF_ORDER[1]]);
    half_three = half_two + POS_W'(frame_count[HALF_ORDER[2]]);
    half_four = half_two + (POS_W'(frame_count[HALF_ORDER[2]]) + POS_W'(frame_count[HALF_ORDER[3]]));
    half_all = half_four + POS_W'(frame_count[HALF_ORDER[4]]);
    half_base[0] = {full_end[POS_W-2:0], 1'b0};
    half_base[1] = {full_end[POS_W-2:0], 1'b0} + half_one;
    half_base[2] = {full_end[POS_W-2:0], 1'b0} + half_two;
    half_base[3] = {full_end[POS_W-2:0], 1'b0} + half_three;
    half_base[4] = {full_end[POS_W-2:0], 1'b0} + half_four;
    half_base[5] = {full_end[POS_W-2:0], 1'b0} + half_all;
    data_base = full_end + ((half_all + POS_W'(1)) >> 1);
  end

  // Rank the lines by the layout place of their headers
  always_comb begin
    for (int unsigned line = 0; line < LINES; line++) begin
      line_live[line] = LINE_CNT_W'(line) < frame_lines;
      line_rank[line] = '0;
      for (int unsigned other = 0; other < LINES; other++) begin
        if ((LINE_CNT_W'(other) < frame_lines) && (frame_key[other] < frame_key[line])) begin
          line_rank[line] = line_rank[line] + LINE_IDX_W'(1);
        end
      end
    end
    for (int unsigned rank = 0; rank < LINES; rank++) begin
      rank_line[rank] = '0;
      for (int unsigned line = 0; line < LINES; line++) begin
        if (line_live[line] && (line_rank[line] == LINE_IDX_W'(rank))) begin
          rank_line[rank] = LINE_IDX_W'(line);
        end
      end
    end
  end

  assign plan_base = '{
          carry: frame_carry,
          req_count: frame_count[SRC_MASKED],
          req_ext: req_ext,
          req_slot: req_slot,
          full_base: full_base,
          half_base: half_base,
          data_base: data_base,
          lines: frame_lines,
          rank_line: rank_line
      };

endmodule
