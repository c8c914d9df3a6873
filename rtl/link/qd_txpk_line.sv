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

  // A taken line waits one cycle in the staging register and is then written into its frame, so the write
  // enables come from registers. Reads see a staged line before it is written.
  logic [      BUFS-1:0][     LINES-1:0][LINE_W-1:0] line_data_q;
  logic [      BUFS-1:0][     LINES-1:0][ATAG_W-1:0] line_atag_q;
  logic [      BUFS-1:0][     LINES-1:0][ KEY_W-1:0] line_key_q;
  logic [      BUFS-1:0][LINE_CNT_W-1:0]             buf_lines_q;
  logic [     LANES-1:0][    LINE_W-1:0]             stage_data_q;
  logic [     LANES-1:0][    ATAG_W-1:0]             stage_atag_q;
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

  // Stage every line lane, and the place in the frame of those taken
  always_ff @(posedge clk) begin
    if (lsm_tx_adv) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (SRC_LINE[lane/2]) begin
          stage_data_q[lane] <= lane_data[lane];
          stage_atag_q[lane] <= lane_atag[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_line_q <= '0;
      stage_base_q <= '0;
      stage_key_q  <= '0;
      stage_buf_q  <= 1'b0;
    end else if (lsm_pk_flush) begin
      stage_line_q <= '0;
    end else if (lsm_tx_adv) begin
      stage_line_q <= lane_line;
      stage_base_q <= take_base;
      stage_buf_q  <= take_buf;
      stage_key_q  <= lane_key;
    end
  end

  // Number the staged lines after the frame's own, and count them into their frame at the next advance
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      stage_idx[lane] = stage_base_q +
          LINE_CNT_W'($countones(stage_line_q & ((LANES'(1) << lane) - LANES'(1))));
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
    end else if (lsm_tx_adv) begin
      buf_lines_q <= frame_lines;
      if (clear_valid) begin
        buf_lines_q[clear_buf] <= '0;
      end
    end
  end

  // Select the staged line of each frame line
  always_comb begin
    stage_hit  = '0;
    stage_data = '0;
    stage_atag = '0;
    stage_key  = '0;
    for (int unsigned line = 0; line < LINES; line++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (SRC_LINE[lane/2] && stage_line_q[lane] && (stage_idx[lane] == LINE_CNT_W'(line))) begin
          stage_hit[line] = 1'b1;
          stage_data[line] |= stage_data_q[lane];
          stage_atag[line] |= stage_atag_q[lane];
          stage_key[line] |= stage_key_q[lane];
        end
      end
    end
  end

  // Write the staged lines, and read them through until written
  always_ff @(posedge clk) begin
    for (int unsigned line = 0; line < LINES; line++) begin
      if (stage_hit[line]) begin
        line_data_q[stage_buf_q][line] <= stage_data[line];
        line_atag_q[stage_buf_q][line] <= stage_atag[line];
        line_key_q[stage_buf_q][line]  <= stage_key[line];
      end
    end
  end

  always_comb begin
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        if (stage_hit[line] && (stage_buf_q == 1'(frame))) begin
          line_data[frame][line] = stage_data[line];
          line_atag[frame][line] = stage_atag[line];
          line_key[frame][line]  = stage_key[line];
        end else begin
          line_data[frame][line] = line_data_q[frame][line];
          line_atag[frame][line] = line_atag_q[frame][line];
          line_key[frame][line]  = line_key_q[frame][line];
        end
      end
    end
  end

endmodule
