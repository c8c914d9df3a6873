// Tag cache bank row pipeline

module qd_tagc_bank_row
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Operation of t3, for the checks made a cycle early. Only its line and chunks are used.
    input  logic                                       busy_t3,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qd_tc_op_t                                  op_t3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   BSET_W-1:0]              bset_t3,
    input  logic          [    WAY_W-1:0]              way_t3,
    // Operation of t4 and its row
    input  logic                                       busy_t4,
    input  qd_tc_op_t                                  op_t4,
    input  logic          [   BSET_W-1:0]              bset_t4,
    input  logic          [    WAY_W-1:0]              way_t4,
    input  logic          [  TC_WAYS-1:0]              way_hot_t4,
    input  logic                                       alloc_t4,
    input  logic                                       evict_t4,
    input  logic                                       again_t4,
    input  logic                                       again_free_t4,
    input  logic                                       act_t4,
    input  logic                                       copy_t4,
    input  logic          [TLINE_NUM_W-1:0]            victim_t4,
    input  logic                                       line_dirty_t4,
    input  logic          [    ROW_W-1:0]              data_rdata_t4,
    input  logic          [MASK_ROW_W-1:0]             mask_raw_t4,
    input  logic          [  TLINE_W-1:0]              fill_data_t4,
    input  logic                                       find_hit_t4,
    input  logic          [   MSHR_W-1:0]              find_mshr_t4,
    // Directory repair of the operation
    input  logic                                       dir_corrected_t4,
    input  logic          [  TC_WAYS-1:0]              dir_drop_t4,
    input  logic          [  TC_WAYS-1:0]              dir_dirty_t4,
    input  logic                                       dir_fix_t5,
    // Miss buffer answer
    input  qd_tc_ma_t                                  ma_t5,
    // Row write of t5, given a cycle ahead
    output logic                                       row_write_t4,
    output logic          [   BROW_W-1:0]              row_addr_t4,
    output logic          [  TLINE_W-1:0]              data_wdata_t4,
    output logic          [TLINE_NIBBLES-1:0]          mask_wdata_t4,
    output logic          [WORDS*CHECK_W-1:0]          data_check_t5,
    output logic          [WORDS*MASK_CHECK_W-1:0]     mask_check_t5,
    // Way of t5 and its dirty bit
    output logic                                       has_way_t5,
    output logic          [   BSET_W-1:0]              bset_t5,
    output logic          [    WAY_W-1:0]              way_t5,
    output logic                                       dirty_write_t5,
    output logic                                       dirty_value_t5,
    output logic          [    BSETS-1:0]              set_hot_t5,
    output logic          [  TC_WAYS-1:0]              way_hot_t5,
    // Outcomes
    output qd_tc_mq_t                                  mq_t5,
    output qd_tc_end_t    [          1:0]              end_t5,
    output qd_tc_copy_t                                copy_t5,
    output logic                                       fill_done_t5,
    output logic          [   MSHR_W-1:0]              fill_mshr_t5,
    output logic                                       walk_done_t5,
    output logic                                       walk_again_t5,
    output logic                                       corrected_t5,
    output logic                                       report_valid_t5,
    output qd_tc_report_t                              report_t5,
    output logic          [DMG_BANK_COUNT_W-1:0]       damaged_count
);

  localparam int unsigned NIBBLES = TLINE_NIBBLES;

  // Build the answer of a lookup that hits from the valid and damaged granules of its chunk
  function automatic qd_tc_end_t hit_end(qd_tc_end_t base, logic [GRANULES-1:0] valid,
                                         logic [GRANULES-1:0] damaged);
    qd_tc_end_t answer;
    answer         = base;
    answer.uncorr  = damaged;
    answer.damaged = damaged != '0;
    answer.known   = valid | damaged;
    answer.outcome = &(valid | damaged) ? OUT_DONE : OUT_WAIT_FILL;
    return answer;
  endfunction

  logic [NIBBLES-1:0] row_mask_t5;
  logic               row_wen_t5;
  logic [ BROW_W-1:0] row_addr_t5;
  logic [TLINE_W-1:0] row_data_t5;
  logic               busy_t5;
  logic               same_row_t6_t5_q;
  logic               got_t6;
  logic [ MSHR_W-1:0] got_mshr_t6;

  // Decode the word of each lookup a stage early, so that the late error flags of t4 meet a one-hot
  // select instead of a multiplexer
  logic [1:0][WORDS-1:0] look_word_t4;

  always_ff @(posedge clk) begin
    if (busy_t3) begin
      for (int l = 0; l < 2; l++) begin
        look_word_t4[l] <= WORDS'(1) << op_t3.look[l].chunk[TCHUNK_W-1-:WORD_SEL_W];
      end
    end
  end

  // Decode every word
  logic [TLINE_W-1:0] read_data_t4;
  logic [  WORDS-1:0] read_single_t4;
  logic [  WORDS-1:0] read_double_t4;

  for (genvar k = 0; k < WORDS; k++) begin : g_dec
    qd_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data_in     (data_rdata_t4[k*WORD_W+:WORD_W]),
        .check_in    (data_rdata_t4[TLINE_W+k*CHECK_W+:CHECK_W]),
        .data_out    (read_data_t4[k*WORD_W+:WORD_W]),
        .single_error(read_single_t4[k]),
        .double_error(read_double_t4[k])
    );
  end

  // Decode every mask word
  logic [NIBBLES-1:0] read_mask_t4;
  logic [  WORDS-1:0] mask_single_t4;
  logic [  WORDS-1:0] mask_double_t4;

  for (genvar k = 0; k < WORDS; k++) begin : g_mask_dec
    qd_secded_dec #(
        .DATA_W(WORD_NIBBLES)
    ) u_dec (
        .data_in     (mask_raw_t4[k*WORD_NIBBLES+:WORD_NIBBLES]),
        .check_in    (mask_raw_t4[NIBBLES+k*MASK_CHECK_W+:MASK_CHECK_W]),
        .data_out    (read_mask_t4[k*WORD_NIBBLES+:WORD_NIBBLES]),
        .single_error(mask_single_t4[k]),
        .double_error(mask_double_t4[k])
    );
  end

  // Forward the rows written in t5 and t6
  logic [TLINE_W-1:0] row_data_t6;
  logic [NIBBLES-1:0] row_mask_t6;

  logic [TLINE_W-1:0] cur_data_t4;
  logic [NIBBLES-1:0] cur_mask_t4;
  logic [  WORDS-1:0] cur_double_t4;
  logic [  WORDS-1:0] cur_single_t4;
  logic [  WORDS-1:0] cur_mask_lost_t4;

  assign row_addr_t4 = {bset_t4, way_t4};

  // Compare the row with the rows ahead a cycle early, in t3, to keep the wide selects short
  logic forward_t5_q;
  logic forward_t6_q;

  always_ff @(posedge clk) begin
    forward_t5_q <= row_addr_t4 == {bset_t3, way_t3};
    forward_t6_q <= row_wen_t5 && row_addr_t5 == {bset_t3, way_t3};
  end

  // Look up the line's miss buffer in t4, for t5
  logic              found_t5;
  logic [MSHR_W-1:0] found_mshr_t5;

  always_ff @(posedge clk) begin
    found_t5      <= find_hit_t4;
    found_mshr_t5 <= find_mshr_t4;
  end

  // Select the row word by word: the write of t5, then that of t6, then the array. A forwarded row
  // was written with a good code, so only the array can show an error.
  for (genvar k = 0; k < WORDS; k++) begin : g_forward
    localparam int unsigned DATA_LSB = k * WORD_W;
    localparam int unsigned MASK_LSB = k * WORD_NIBBLES;

    always_comb begin
      cur_data_t4[DATA_LSB+:WORD_W]       = read_data_t4[DATA_LSB+:WORD_W];
      cur_mask_t4[MASK_LSB+:WORD_NIBBLES] = read_mask_t4[MASK_LSB+:WORD_NIBBLES];
      cur_double_t4[k]                    = read_double_t4[k] || mask_double_t4[k];
      cur_single_t4[k]                    = read_single_t4[k] || mask_single_t4[k];
      cur_mask_lost_t4[k]                 = mask_double_t4[k];
      if (forward_t6_q) begin
        cur_data_t4[DATA_LSB+:WORD_W]       = row_data_t6[DATA_LSB+:WORD_W];
        cur_mask_t4[MASK_LSB+:WORD_NIBBLES] = row_mask_t6[MASK_LSB+:WORD_NIBBLES];
        cur_double_t4[k]                    = 1'b0;
        cur_single_t4[k]                    = 1'b0;
        cur_mask_lost_t4[k]                 = 1'b0;
      end
      if (row_wen_t5 && forward_t5_q) begin
        cur_data_t4[DATA_LSB+:WORD_W]       = row_data_t5[DATA_LSB+:WORD_W];
        cur_mask_t4[MASK_LSB+:WORD_NIBBLES] = row_mask_t5[MASK_LSB+:WORD_NIBBLES];
        cur_double_t4[k]                    = 1'b0;
        cur_single_t4[k]                    = 1'b0;
        cur_mask_lost_t4[k]                 = 1'b0;
      end
    end
  end

  // Find the double errors of a row that the operation uses: a lookup that hits, a fill, a flush
  // copy or a dirty victim. Their nibbles become invalid, and in a dirty line they are damaged.
  logic                   look_t4;
  logic                   fill_t4;
  logic                   walk_t4;
  logic                   used_t4;
  logic                   dirty_t4;
  logic [TLINE_NUM_W-1:0] row_line_t4;
  logic [      WORDS-1:0] lost_t4;
  logic [    NIBBLES-1:0] kept_mask_t4;
  logic [    NIBBLES-1:0] found_t4;
  logic [    NIBBLES-1:0] table_t4;

  assign look_t4 = busy_t4 && op_t4.kind == TOP_LOOK;
  assign fill_t4 = busy_t4 && op_t4.kind == TOP_FILL;
  assign walk_t4 = busy_t4 && op_t4.kind == TOP_WALK;
  assign used_t4 = (look_t4 && !again_t4 && (!alloc_t4 || evict_t4)) || fill_t4 || (walk_t4 && copy_t4);
  assign dirty_t4 = evict_t4 || copy_t4 || line_dirty_t4;
  assign row_line_t4 = (alloc_t4 || walk_t4) ? victim_t4 : op_t4.tline;
  assign lost_t4 = used_t4 ? cur_double_t4 : '0;

  for (genvar k = 0; k < WORDS; k++) begin : g_lost
    localparam int unsigned MASK_LSB = k * WORD_NIBBLES;

    assign kept_mask_t4[MASK_LSB+:WORD_NIBBLES] = lost_t4[k] ? '0 : cur_mask_t4[MASK_LSB+:WORD_NIBBLES];
    assign found_t4[MASK_LSB+:WORD_NIBBLES] = (lost_t4[k] && dirty_t4) ?
        (cur_mask_lost_t4[k] ? '1 : cur_mask_t4[MASK_LSB+:WORD_NIBBLES]) : '0;
  end

  // Merge a fill, keeping every valid nibble and taking the fill for the rest. A lost word takes the
  // whole fill, chosen last because the double-error flags come late from the decode.
  logic [TLINE_W-1:0] fill_row_t4;

  for (genvar k = 0; k < WORDS; k++) begin : g_fill
    logic [WORD_W-1:0] kept;

    for (genvar n = 0; n < WORD_NIBBLES; n++) begin : g_nibble
      localparam int unsigned LSB = (k * WORD_NIBBLES + n) * TAG_W;

      assign kept[n*TAG_W+:TAG_W] = cur_mask_t4[k*WORD_NIBBLES+n] ? cur_data_t4[LSB+:TAG_W] :
          fill_data_t4[LSB+:TAG_W];
    end

    assign fill_row_t4[k*WORD_W+:WORD_W] = lost_t4[k] ? fill_data_t4[k*WORD_W+:WORD_W] : kept;
  end

  // Merge
  logic       [TLINE_W-1:0] new_data_t4;
  logic       [NIBBLES-1:0] new_mask_t4;
  logic       [NIBBLES-1:0] stored_nibbles_t4;
  logic                     wen_t4;
  logic                     stored_t4;
  qd_tc_end_t [        1:0] end_t4;

  always_comb begin
    logic                word_lost;
    logic                mask_lost;
    logic [GRANULES-1:0] chunk_valid;
    logic [GRANULES-1:0] chunk_table;
    qd_tc_end_t          hit_kept;
    qd_tc_end_t          hit_data_lost;
    qd_tc_end_t          hit_mask_lost;
    new_data_t4       = cur_data_t4;
    new_mask_t4       = kept_mask_t4;
    stored_nibbles_t4 = '0;
    wen_t4            = 1'b0;
    stored_t4         = 1'b0;
    end_t4            = '0;
    word_lost         = 1'b0;
    mask_lost         = 1'b0;
    chunk_valid       = '0;
    chunk_table       = '0;
    hit_kept          = '0;
    hit_data_lost     = '0;
    hit_mask_lost     = '0;

    if (look_t4) begin
      if (again_t4) begin
        wen_t4 = 1'b0;
      end else if (alloc_t4) begin
        new_data_t4 = '0;
        new_mask_t4 = '0;
        wen_t4      = 1'b1;
      end else if (cur_single_t4 != '0 || lost_t4 != '0) begin
        wen_t4 = 1'b1;
      end

      for (int l = 0; l < 2; l++) begin
        word_lost            = |(lost_t4 & look_word_t4[l]);
        mask_lost            = |(cur_mask_lost_t4 & look_word_t4[l]);
        // Select the chunk before the late double-error flag of its word joins, as the wide
        // masks of the row would put a chunk select behind the decode
        chunk_valid          = cur_mask_t4[op_t4.look[l].chunk*GRANULES+:GRANULES];
        chunk_table          = table_t4[op_t4.look[l].chunk*GRANULES+:GRANULES];
        end_t4[l].valid      = op_t4.look[l].valid;
        end_t4[l].ticket     = op_t4.look[l].ticket;
        end_t4[l].park.store = op_t4.look[l].store;
        end_t4[l].park.tline = op_t4.tline;
        end_t4[l].park.chunk = op_t4.look[l].chunk;
        end_t4[l].park.gmask = op_t4.look[l].gmask;
        end_t4[l].park.stag  = op_t4.look[l].stag;
        end_t4[l].corrected  = !alloc_t4 && !again_t4 && |(cur_single_t4 & look_word_t4[l]);
        end_t4[l].outcome    = OUT_DONE;

        if (again_t4) begin
          end_t4[l].outcome = again_free_t4 ? OUT_WAIT_FREE : OUT_AGAIN;
        end else if (op_t4.look[l].store) begin
          for (int g = 0; g < GRANULES; g++) begin
            if (op_t4.look[l].gmask[g]) begin
              new_data_t4[(op_t4.look[l].chunk*GRANULES+g)*TAG_W+:TAG_W] =
                  op_t4.look[l].stag[g*TAG_W+:TAG_W];
              new_mask_t4[op_t4.look[l].chunk*GRANULES+g] = 1'b1;
              stored_nibbles_t4[op_t4.look[l].chunk*GRANULES+g] = 1'b1;
            end
          end
          wen_t4    = 1'b1;
          stored_t4 = 1'b1;
        end else if (alloc_t4) begin
          // A miss still answers the granules that the table holds as damaged
          end_t4[l].outcome = OUT_WAIT_FILL;
          end_t4[l].uncorr  = chunk_table;
          end_t4[l].damaged = chunk_table != '0;
          end_t4[l].known   = chunk_table;
        end else begin
          // Record the chunk as this lookup found it, in case it waits for the fill. A damaged
          // granule counts as present and is answered as damaged, with its tag cleared in t5. The
          // chunk is built for a kept word, a lost data word and a lost mask word, and the late
          // double-error flags only select among them. A lost word's valid nibbles become damaged
          // in a dirty line.
          end_t4[l].atag = cur_data_t4[op_t4.look[l].chunk*ATAG_W+:ATAG_W];
          hit_kept       = hit_end(end_t4[l], chunk_valid, chunk_table);
          hit_data_lost  = hit_end(end_t4[l], '0, dirty_t4 ? chunk_table | chunk_valid : chunk_table);
          hit_mask_lost  = hit_end(end_t4[l], '0, dirty_t4 ? '1 : chunk_table);
          end_t4[l]      = !word_lost ? hit_kept : (mask_lost ? hit_mask_lost : hit_data_lost);
        end
      end
    end

    // Take the merged fill
    if (fill_t4) begin
      new_data_t4 = fill_row_t4;
      new_mask_t4 = '1;
      wen_t4      = 1'b1;
    end

    // Scrub the row of a flush copy
    if (walk_t4 && copy_t4 && (cur_single_t4 != '0 || lost_t4 != '0)) begin
      wen_t4 = 1'b1;
    end
  end

  // Damaged-word table. The stores of the pass leave it, and damage found in a victim is kept
  // under the victim's tag line.
  logic not_held_t5;

  qd_tagc_dmg u_dmg (
      .clk              (clk),
      .rst_n            (rst_n),
      .view_load_t3     (busy_t3),
      .view_tline_t3    (op_t3.tline),
      .view_nibbles_t4  (table_t4),
      .update_t4        (stored_t4 || found_t4 != '0),
      .clear_tline_t4   (op_t4.tline),
      .clear_nibbles_t4 (stored_nibbles_t4),
      .insert_tline_t4  (row_line_t4),
      .insert_nibbles_t4(found_t4 & ~(alloc_t4 ? '0 : stored_nibbles_t4)),
      .not_held_t5      (not_held_t5),
      .count            (damaged_count)
  );

  // Hand the row write to the arrays, which register it for their pins
  assign data_wdata_t4 = new_data_t4;
  assign mask_wdata_t4 = new_mask_t4;
  assign row_write_t4  = busy_t4 && wen_t4;

  // ---------------------------------------------------------------- t5
  // The lookups of t5 travel in end_q_t5, so only the kind, line and miss buffer of op_t5 are used
  /* verilator lint_off UNUSEDSIGNAL */
  qd_tc_op_t                    op_t5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         alloc_t5;
  logic                         evict_t5;
  logic                         again_t5;
  logic                         act_t5;
  logic                         copy_t5_q;
  logic                         stored_t5;
  logic       [TLINE_NUM_W-1:0] victim_t5;
  qd_tc_end_t [            1:0] end_q_t5;
  logic       [    TLINE_W-1:0] copy_data_t5;
  logic       [    NIBBLES-1:0] copy_vmask_t5;
  logic       [TLINE_NUM_W-1:0] row_line_t5;
  logic                         dirty_t5;
  logic       [      WORDS-1:0] lost_t5;
  logic                         single_t5;
  logic                         dir_corrected_t5;
  logic                         dir_double_t5;
  logic                         dir_lost_t5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t5    <= 1'b0;
      row_wen_t5 <= 1'b0;
    end else begin
      busy_t5    <= busy_t4;
      row_wen_t5 <= row_write_t4;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t4) begin
      op_t5          <= op_t4;
      way_t5         <= way_t4;
      set_hot_t5     <= BSETS'(1) << bset_t4;
      way_hot_t5     <= way_hot_t4;
      alloc_t5       <= alloc_t4;
      evict_t5       <= evict_t4;
      again_t5       <= again_t4;
      act_t5         <= act_t4;
      copy_t5_q      <= copy_t4;
      stored_t5      <= stored_t4;
      victim_t5      <= victim_t4;
      end_q_t5       <= end_t4;
      row_addr_t5    <= row_addr_t4;
      row_data_t5    <= new_data_t4;
      row_mask_t5    <= new_mask_t4;
      row_line_t5    <= row_line_t4;
      dirty_t5       <= dirty_t4;
      lost_t5        <= lost_t4;
      single_t5      <= used_t4 && cur_single_t4 != '0;
      dir_corrected_t5 <= dir_corrected_t4;
      dir_double_t5  <= dir_drop_t4 != '0;
      dir_lost_t5    <= (dir_drop_t4 & dir_dirty_t4) != '0;
    end
    if (busy_t4 && (evict_t4 || copy_t4)) begin
      copy_data_t5  <= cur_data_t4;
      copy_vmask_t5 <= kept_mask_t4;
    end
  end

  // Encode the written row in t5, for the check bits of the row write
  for (genvar k = 0; k < WORDS; k++) begin : g_enc
    qd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_data_enc (
        .data_in  (row_data_t5[k*WORD_W+:WORD_W]),
        .check_out(data_check_t5[k*CHECK_W+:CHECK_W])
    );

    qd_secded_enc #(
        .DATA_W(WORD_NIBBLES)
    ) u_mask_enc (
        .data_in  (row_mask_t5[k*WORD_NIBBLES+:WORD_NIBBLES]),
        .check_out(mask_check_t5[k*MASK_CHECK_W+:MASK_CHECK_W])
    );
  end

  // Report the errors that the operation found
  assign corrected_t5 = (busy_t5 && single_t5) || (dir_fix_t5 && dir_corrected_t5);
  assign report_valid_t5 = (busy_t5 && lost_t5 != '0) || (dir_fix_t5 && dir_double_t5);

  always_comb begin
    report_t5.fault.tline    = row_line_t5;
    report_t5.fault.words    = lost_t5;
    report_t5.fault.set_only = 1'b0;
    report_t5.fault.not_held = not_held_t5;
    report_t5.dirty          = dirty_t5;
    if (dir_fix_t5) begin
      report_t5.fault.tline    = TLINE_NUM_W'(op_t5.tline[SET_W-1:0]);
      report_t5.fault.words    = '1;
      report_t5.fault.set_only = 1'b1;
      report_t5.fault.not_held = 1'b0;
      report_t5.dirty          = dir_lost_t5;
    end
  end

  assign bset_t5    = op_t5.tline[SET_W-1:BANK_W];
  assign has_way_t5 = busy_t5 && !again_t5;

  // Dirty bit write of t5, through the set and way decoded in t4

  assign dirty_write_t5 = busy_t5 && ((op_t5.kind == TOP_LOOK && (stored_t5 || alloc_t5)) ||
                                      (op_t5.kind == TOP_WALK && act_t5));
  assign dirty_value_t5 = op_t5.kind == TOP_LOOK && stored_t5;

  // Miss buffer of lookups that need a fill
  logic look_t5;

  assign look_t5 = busy_t5 && op_t5.kind == TOP_LOOK;

  always_comb begin
    mq_t5.need  = 1'b0;
    mq_t5.found = found_t5;
    mq_t5.mshr  = found_mshr_t5;
    mq_t5.tline = op_t5.tline;
    mq_t5.way   = way_t5;
    if (got_t6 && same_row_t6_t5_q) begin
      mq_t5.found = 1'b1;
      mq_t5.mshr  = got_mshr_t6;
    end
    for (int l = 0; l < 2; l++) begin
      if (look_t5 && end_q_t5[l].valid && end_q_t5[l].outcome == OUT_WAIT_FILL) begin
        mq_t5.need = 1'b1;
      end
    end
  end

  // Lookups leaving the pipeline, whose lanes are registered for t6 outside the banks
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      end_t5[l]       = end_q_t5[l];
      end_t5[l].valid = look_t5 && end_q_t5[l].valid;
      end_t5[l].mshr  = ma_t5.mshr;
      // Clear the tags of damaged granules here, because the damage flags of t4 come late
      for (int g = 0; g < GRANULES; g++) begin
        if (end_q_t5[l].uncorr[g]) end_t5[l].atag[g*TAG_W+:TAG_W] = '0;
      end
      if (end_q_t5[l].outcome == OUT_WAIT_FILL && !ma_t5.found && !ma_t5.granted) begin
        end_t5[l].outcome = ma_t5.none_free ? OUT_WAIT_FREE : OUT_AGAIN;
      end
    end
  end

  // Line into the write-back buffer
  assign copy_t5.valid = busy_t5 && (evict_t5 || (op_t5.kind == TOP_WALK && copy_t5_q));
  assign copy_t5.walk = op_t5.kind == TOP_WALK;
  assign copy_t5.tline = victim_t5;
  assign copy_t5.vmask = copy_vmask_t5;
  assign copy_t5.data = copy_data_t5;

  // Fill and walker outcomes
  assign fill_done_t5  = busy_t5 && op_t5.kind == TOP_FILL;
  assign fill_mshr_t5  = op_t5.mshr;
  assign walk_done_t5  = busy_t5 && op_t5.kind == TOP_WALK && !again_t5;
  assign walk_again_t5 = busy_t5 && op_t5.kind == TOP_WALK && again_t5;

  // ---------------------------------------------------------------- t6
  // Miss buffer that the lookups of t6 found or were given, which the t4 lookup of t5 missed. The
  // rows are compared a cycle ahead.

  always_ff @(posedge clk) begin
    same_row_t6_t5_q <= {bset_t5, way_t5} == {bset_t4, way_t4};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_t6 <= 1'b0;
    end else begin
      got_t6 <= look_t5 && mq_t5.need && (ma_t5.found || ma_t5.granted);
    end
  end

  always_ff @(posedge clk) begin
    got_mshr_t6 <= ma_t5.mshr;
  end



  always_ff @(posedge clk) begin
    if (row_wen_t5) begin
      row_data_t6 <= row_data_t5;
      row_mask_t6 <= row_mask_t5;
    end
  end

endmodule
