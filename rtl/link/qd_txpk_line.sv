// Packer line store

module qd_txpk_line
  import qd_pkg::*;
  import qd_txpk_pkg::*;
#(
    parameter int unsigned BUFS  = 2,
    parameter int unsigned LANES = 2 * SRCS
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              lsm_tx_adv,
    input  logic                                              lsm_pk_flush,
    input  logic [     LANES-1:0][    LINE_W-1:0]             lane_data,
    input  logic [     LANES-1:0][    ATAG_W-1:0]             lane_atag,
    input  logic [     LANES-1:0][     KEY_W-1:0]             lane_key,
    input  logic [     LANES-1:0]                             lane_line,
    input  logic [LINE_CNT_W-1:0]                             take_base,
    input  logic                                              take_buf,
    input  logic                                              clear_valid,
    input  logic                                              clear_buf,
    output logic [      BUFS-1:0][LINE_CNT_W-1:0]             frame_lines,
    output logic [      BUFS-1:0][     LINES-1:0][LINE_W-1:0] line_data,
    output logic [      BUFS-1:0][     LINES-1:0][ATAG_W-1:0] line_atag,
    output logic [      BUFS-1:0][     LINES-1:0][ KEY_W-1:0] line_key
);

  // A taken line is written into its frame in the cycle after its take, when its payload arrives, so the
  // write enables come from registers. The count and key are read through until written, because the plan
  // of that cycle already counts the line.
  logic [      BUFS-1:0][     LINES-1:0][LINE_W-1:0] line_data_q;
  logic [      BUFS-1:0][     LINES-1:0][ATAG_W-1:0] line_atag_q;
  logic [      BUFS-1:0][     LINES-1:0][ KEY_W-1:0] line_key_q;
  logic [      BUFS-1:0][LINE_CNT_W-1:0]             buf_lines_q;
  logic [     LANES-1:0]                             stage_line_q;
  logic [     LANES-1:0][LINE_CNT_W-1:0]             stage_idx;
  logic [LINE_CNT_W-1:0]                             stage_base_q;
  logic [LINE_CNT_W-1:0]                             stage_count;
  logic [     LANES-1:0][     KEY_W-1:0]             stage_key_q;
  logic                                              stage_buf_q;
  logic [     LINES-1:0]                             stage_hit;
  logic [     LINES-1:0][    LINE_W-1:0]             stage_data;
  logic [     LINES-1:0][    ATAG_W-1:0]             stage_atag;
  logic [     LINES-1:0][     KEY_W-1:0]             stage_key;

  // Stage the place in the frame of every line taken. The stage is loaded in every cycle, so at x8 it is
  // empty again in the payload cycle's successor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_line_q <= '0;
      stage_base_q <= '0;
      stage_key_q  <= '0;
      stage_buf_q  <= 1'b0;
    end else if (lsm_pk_flush) begin
      stage_line_q <= '0;
    end else begin
      stage_line_q <= lane_line;
      stage_base_q <= take_base;
      stage_buf_q  <= take_buf;
      stage_key_q  <= lane_key;
    end
  end

  // Number the staged lines after the frame's own, and count them into their frame
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      stage_idx[lane] = stage_base_q + LINE_CNT_W'($countones(stage_line_q & ((LANES'(1) << lane) - LANES'(1))));
    end
    stage_count = LINE_CNT_W'($countones(stage_line_q));
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      frame_lines[frame] = buf_lines_q[frame] + ((stage_buf_q == 1'(frame)) ? stage_count : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_lines_q <= '0;
    end else if (lsm_pk_flush) begin
      buf_lines_q <= '0;
    end else begin
      buf_lines_q <= frame_lines;
      if (lsm_tx_adv && clear_valid) begin
        buf_lines_q[clear_buf] <= '0;
      end
    end
  end

  // Select the payload lane of each frame line
  always_comb begin
    stage_hit  = '0;
    stage_data = '0;
    stage_atag = '0;
    stage_key  = '0;
    for (int unsigned line = 0; line < LINES; line++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (SRC_LINE[lane/2] && stage_line_q[lane] && (stage_idx[lane] == LINE_CNT_W'(line))) begin
          stage_hit[line] = 1'b1;
          stage_data[line] |= lane_data[lane];
          stage_atag[line] |= lane_atag[lane];
          stage_key[line] |= stage_key_q[lane];
        end
      end
    end
  end

  // Write the staged lines, and read their keys through until written
  always_ff @(posedge clk) begin
    for (int unsigned line = 0; line < LINES; line++) begin
      if (stage_hit[line]) begin
        line_data_q[stage_buf_q][line] <= stage_data[line];
        line_atag_q[stage_buf_q][line] <= stage_atag[line];
        line_key_q[stage_buf_q][line]  <= stage_key[line];
      end
    end
  end

  assign line_data = line_data_q;
  assign line_atag = line_atag_q;

  always_comb begin
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        if (stage_hit[line] && (stage_buf_q == 1'(frame))) begin
          line_key[frame][line] = stage_key[line];
        end else begin
          line_key[frame][line] = line_key_q[frame][line];
        end
      end
    end
  end

endmodule
