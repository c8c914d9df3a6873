// Tag cache bank pipeline

module qd_tagc_bank
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  qd_tc_op_t                              op_t0,
    input  logic         [TLINE_W-1:0]             fill_data_t4,
    input  qd_tc_range_t                           walk_range,
    // Miss buffers in t1, write-back entries in t2
    output logic         [  SET_W-1:0]             set_t1,
    input  logic         [TC_WAYS-1:0]             held_t1,
    input  logic                                   wb_allow_t2,
    input  logic                                   wb_full_t2,
    output logic                                   wb_take_t2,
    output logic                                   wb_want_t2,
    // Outcomes in t5
    output logic         [  SET_W-1:0]             find_set_t4,
    output logic         [  WAY_W-1:0]             find_way_t4,
    input  logic                                   find_hit_t4,
    input  logic         [ MSHR_W-1:0]             find_mshr_t4,
    output qd_tc_mq_t                              mq_t5,
    input  qd_tc_ma_t                              ma_t5,
    output qd_tc_end_t   [        1:0]             end_t5,
    output qd_tc_copy_t                            copy_t5,
    output logic                                   fill_done_t5,
    output logic         [ MSHR_W-1:0]             fill_mshr_t5,
    output logic                                   fill_done_next_t4,
    output logic         [ MSHR_W-1:0]             fill_mshr_next_t4,
    output logic                                   walk_done_t5,
    output logic                                   walk_again_t5,
    // Errors found in t5
    output logic                                   corrected_t5,
    output logic                                   report_valid_t5,
    output qd_tc_report_t                          report_t5,
    output logic         [DMG_BANK_COUNT_W-1:0]    damaged_count,
    // Walker view of one set
    input  logic         [ BSET_W-1:0]             walk_set,
    output logic         [TC_WAYS-1:0]             walk_valid,
    output logic         [TC_WAYS-1:0]             walk_dirty
);

  // Line state flops
  logic [BSETS-1:0][TC_WAYS-1:0] valid_q;
  logic [BSETS-1:0][TC_WAYS-1:0] dirty_q;
  logic [BSETS-1:0][ PLRU_W-1:0] plru_q;

  assign walk_valid = valid_q[walk_set];
  assign walk_dirty = dirty_q[walk_set];

  // ---------------------------------------------------------------- t1
  logic      busy_t1;
  qd_tc_op_t op_t1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t1 <= 1'b0;
    end else begin
      busy_t1 <= op_t0.valid;
    end
  end

  // Load op_t1 in every cycle, which is empty without a dispatch. The dispatch's valid was the last
  // signal to settle and enabled every bit of the register.
  always_ff @(posedge clk) begin
    op_t1 <= op_t0;
  end

  assign set_t1 = op_t1.tline[SET_W-1:0];

  // ---------------------------------------------------------------- t2
  logic      busy_t2;
  qd_tc_op_t op_t2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t2 <= 1'b0;
    end else begin
      busy_t2 <= busy_t1;
    end
  end

  logic [TC_WAYS-1:0] held_t2;

  always_ff @(posedge clk) begin
    if (busy_t1) begin
      op_t2   <= op_t1;
      held_t2 <= held_t1;
    end
  end

  // Later stages seen by t2
  logic      [TLINE_NUM_W-1:0] walk_line_t3;
  logic                        set_t3_t2_q;
  logic                        set_t4_t2_q;
  logic                        set_t5_t2_q;
  logic                        alloc_t3;
  logic                        evict_t3;
  logic                        again_t3;
  logic                        again_free_t3;
  logic                        act_t3;
  logic                        copy_t3;
  logic      [      DIR_W-1:0] dir_view_t3;
  logic      [TLINE_NUM_W-1:0] victim_t3;
  qd_tc_op_t                   op_t3;
  qd_tc_op_t                   op_t4;
  logic                        busy_t3;
  logic                        busy_t4;
  logic                        has_way_t3;
  logic                        has_way_t4;
  logic                        has_way_t5;
  logic      [     BSET_W-1:0] bset_t3;
  logic      [     BSET_W-1:0] bset_t4;
  logic      [     BSET_W-1:0] bset_t5;
  logic      [      WAY_W-1:0] way_t3;
  logic      [      WAY_W-1:0] way_t4;
  logic      [    TC_WAYS-1:0] way_hot_t3;
  logic      [      BSETS-1:0] set_hot_t3;
  logic      [    TC_WAYS-1:0] way_hot_t4;
  logic      [      WAY_W-1:0] way_t5;
  logic                        repair_t3;

  logic      [     BSET_W-1:0] bset_t2;
  logic      [      DIR_W-1:0] dir_view_t2;
  logic      [    TC_WAYS-1:0] valid_t2;
  logic      [    TC_WAYS-1:0] dirty_t2;
  logic      [    TC_WAYS-1:0] hit_ways_t2;
  logic      [    TC_WAYS-1:0] pinned_t2;
  logic      [    TC_WAYS-1:0] free_t2;
  logic      [    TC_WAYS-1:0] clean_free_t2;
  logic      [    TC_WAYS-1:0] empty_free_t2;
  logic      [      WAY_W-1:0] plru_way_t2;
  logic      [      WAY_W-1:0] prefer_way_t2;
  logic                        prefer_found_t2;
  logic                        prefer_dirty_t2;
  logic                        hit_t2;
  logic      [      WAY_W-1:0] hit_way_t2;
  logic                        look_t2;
  logic                        walk_t2;
  logic      [      WAY_W-1:0] way_t2;
  logic      [    TC_WAYS-1:0] way_hot_t2;
  logic      [    TC_WAYS-1:0] prefer_hot_t2;
  logic                        alloc_t2;
  logic                        evict_t2;
  logic                        again_t2;
  logic                        again_free_t2;
  logic                        act_t2;
  logic                        copy_t2;
  logic                        walk_dirty_t2;
  logic                        walk_behind_t2;

  assign bset_t2 = op_t2.tline[SET_W-1:BANK_W];

  assign look_t2 = busy_t2 && op_t2.kind == TOP_LOOK;
  assign walk_t2 = busy_t2 && op_t2.kind == TOP_WALK;

  // Replacement trees of t2 and t3, and the update of t4 still on its way into the trees
  logic              plru_wen_t3;
  logic [PLRU_W-1:0] plru_next_t3;
  logic              plru_wen_t4;
  logic [BSET_W-1:0] plru_set_t4;
  logic [ BSETS-1:0] plru_set_hot_t4;
  logic [PLRU_W-1:0] plru_next_t4;
  logic [PLRU_W-1:0] plru_tree_t2;
  logic [PLRU_W-1:0] plru_tree_t3;

  // Read the tree of t2 a cycle ahead, with the updates of t3 and t4 applied. The update of t3 is
  // the younger, and it already holds that of t4 when both touch the set.
  always_ff @(posedge clk) begin
    if (busy_t1) begin
      if (plru_wen_t3 && bset_t3 == op_t1.tline[SET_W-1:BANK_W]) begin
        plru_tree_t2 <= plru_next_t3;
      end else if (plru_wen_t4 && plru_set_t4 == op_t1.tline[SET_W-1:BANK_W]) begin
        plru_tree_t2 <= plru_next_t4;
      end else begin
        plru_tree_t2 <= plru_q[op_t1.tline[SET_W-1:BANK_W]];
      end
    end
  end

  // Read the valid and dirty bits of t2 a cycle ahead, with the writes of t3 and t5 in that cycle
  // applied. Indexing the bits by the set of t2 started the worst path of the bank, through the
  // victim choice into the directory write.
  logic [TC_WAYS-1:0] valid_read_t2;
  logic [TC_WAYS-1:0] dirty_read_t2;
  logic [TC_WAYS-1:0] valid_add_t3;
  logic [TC_WAYS-1:0] valid_drop_t3;
  logic               dirty_write_t5;
  logic               dirty_value_t5;
  logic [  BSETS-1:0] set_hot_t5;
  logic [TC_WAYS-1:0] way_hot_t5;

  always_ff @(posedge clk) begin
    if (busy_t1) begin
      valid_read_t2 <= valid_q[op_t1.tline[SET_W-1:BANK_W]];
      if (busy_t3 && bset_t3 == op_t1.tline[SET_W-1:BANK_W]) begin
        valid_read_t2 <= (valid_q[op_t1.tline[SET_W-1:BANK_W]] | valid_add_t3) & ~valid_drop_t3;
      end
      dirty_read_t2 <= dirty_q[op_t1.tline[SET_W-1:BANK_W]];
      for (int w = 0; w < TC_WAYS; w++) begin
        if (dirty_write_t5 && set_hot_t5[op_t1.tline[SET_W-1:BANK_W]] && way_hot_t5[w]) begin
          dirty_read_t2[w] <= dirty_value_t5;
        end
      end
    end
  end

  // Add the allocation of t3, kept one-hot like the ways of t3 and t4, so that the forwarding into
  // the way choice needs no decoder
  logic [TC_WAYS-1:0] fwd_hot_t3;

  assign valid_t2 = valid_read_t2 | fwd_hot_t3;
  assign dirty_t2 = dirty_read_t2;

  // Compare the tag lines a cycle ahead, while the operations are in t1, t2 and t3
  logic match_t3_t2;
  logic match_t4_t2;

  always_ff @(posedge clk) begin
    set_t3_t2_q <= op_t2.tline[SET_W-1:BANK_W] == op_t1.tline[SET_W-1:BANK_W];
    set_t4_t2_q <= op_t3.tline[SET_W-1:BANK_W] == op_t1.tline[SET_W-1:BANK_W];
    set_t5_t2_q <= op_t4.tline[SET_W-1:BANK_W] == op_t1.tline[SET_W-1:BANK_W];
    match_t3_t2 <= op_t2.tline[TLINE_NUM_W-1:SET_W] == op_t1.tline[TLINE_NUM_W-1:SET_W];
    match_t4_t2 <= op_t3.tline[TLINE_NUM_W-1:SET_W] == op_t1.tline[TLINE_NUM_W-1:SET_W];
  end

  assign hit_t2     = |hit_ways_t2;
  assign hit_way_t2 = first_way(hit_ways_t2);

  // Pin the ways that t4 to t6 will hold a cycle ahead, from the operations in t3 to t5
  logic [TC_WAYS-1:0] pinned_later_t2;

  always_ff @(posedge clk) begin
    pinned_later_t2 <= '0;
    if (has_way_t3 && bset_t3 == op_t1.tline[SET_W-1:BANK_W]) pinned_later_t2[way_t3] <= 1'b1;
    if (has_way_t4 && bset_t4 == op_t1.tline[SET_W-1:BANK_W]) pinned_later_t2[way_t4] <= 1'b1;
    if (has_way_t5 && bset_t5 == op_t1.tline[SET_W-1:BANK_W]) pinned_later_t2[way_t5] <= 1'b1;
  end

  // Pin the ways of t3 to t6. The held ways were asked for in t1, so a miss buffer allocated in
  // t5 meanwhile is covered by the pin of its lookup in t6.
  assign pinned_t2     = pinned_later_t2 | ({TC_WAYS{has_way_t3 && set_t3_t2_q}} & way_hot_t3);

  // Choose a victim: an empty way, then the tree's way, then the lowest free way
  assign free_t2       = ~pinned_t2 & ~held_t2;
  assign empty_free_t2 = free_t2 & ~valid_t2;
  assign clean_free_t2 = free_t2 & ~(valid_t2 & dirty_t2);
  assign plru_way_t2   = plru_victim(plru_tree_t2);

  always_comb begin
    prefer_found_t2 = 1'b1;
    if (|empty_free_t2) begin
      prefer_way_t2 = first_way(empty_free_t2);
      prefer_hot_t2 = first_hot(empty_free_t2);
    end else if (free_t2[plru_way_t2]) begin
      prefer_way_t2 = plru_way_t2;
      prefer_hot_t2 = way_hot(plru_way_t2);
    end else begin
      prefer_way_t2   = first_way(free_t2);
      prefer_hot_t2   = first_hot(free_t2);
      prefer_found_t2 = |free_t2;
    end
  end

  assign prefer_dirty_t2 = |(prefer_hot_t2 & valid_t2 & dirty_t2);

  // Choose the way that a miss would take, whose directory row is built in t2
  logic [TC_WAYS-1:0] alloc_hot_t2;

  assign alloc_hot_t2 = (prefer_found_t2 && (!prefer_dirty_t2 || wb_allow_t2)) ? prefer_hot_t2 :
      first_hot(clean_free_t2);

  // The walker's line is compared with the range in t3. A lookup of a set whose line the walker
  // may drop in t3 runs again, because the valid bit it would need is decided after its compare.
  assign walk_dirty_t2 = dirty_t2[op_t2.way] && walk_range.op != ROP_INVALIDATE;
  assign walk_behind_t2 = busy_t3 && op_t3.kind == TOP_WALK && act_t3 && set_t3_t2_q &&
      walk_range.op != ROP_FLUSH;

  // Decide the way and the action. A dirty victim or a flush takes a write-back entry, which
  // only the bank allowed in this cycle may do. A lookup right behind a directory repair runs
  // again, because the repair takes the directory's write port in the cycle of its allocation.
  always_comb begin
    way_t2        = op_t2.way;
    way_hot_t2    = way_hot(op_t2.way);
    alloc_t2      = 1'b0;
    evict_t2      = 1'b0;
    again_t2      = 1'b0;
    again_free_t2 = 1'b0;
    act_t2        = 1'b0;
    copy_t2       = 1'b0;
    if (look_t2 && (walk_behind_t2 || repair_t3)) begin
      again_t2 = 1'b1;
    end else if (look_t2) begin
      if (hit_t2) begin
        way_t2     = hit_way_t2;
        way_hot_t2 = first_hot(hit_ways_t2);
      end else if (prefer_found_t2 && (!prefer_dirty_t2 || wb_allow_t2)) begin
        way_t2     = prefer_way_t2;
        way_hot_t2 = prefer_hot_t2;
        alloc_t2   = 1'b1;
        evict_t2   = prefer_dirty_t2;
      end else if (|clean_free_t2) begin
        way_t2     = first_way(clean_free_t2);
        way_hot_t2 = first_hot(clean_free_t2);
        alloc_t2   = 1'b1;
      end else begin
        again_t2      = 1'b1;
        again_free_t2 = |held_t2 || (prefer_dirty_t2 && wb_full_t2);
      end
    end else if (walk_t2) begin
      if (valid_t2[op_t2.way]) begin
        if (!free_t2[op_t2.way] || (walk_dirty_t2 && !wb_allow_t2)) begin
          again_t2 = 1'b1;
        end else begin
          act_t2  = 1'b1;
          copy_t2 = walk_dirty_t2;
        end
      end
    end
  end

  assign wb_take_t2 = evict_t2 || copy_t2;

  // Ask for the turn when only the missing turn stopped a dirty victim or a flush
  assign wb_want_t2 = !wb_allow_t2 && !wb_full_t2 &&
      ((look_t2 && !hit_t2 && prefer_found_t2 && prefer_dirty_t2 && !(|clean_free_t2)) ||
       (walk_t2 && valid_t2[op_t2.way] && free_t2[op_t2.way] && walk_dirty_t2));

  // Directory: read in t1, compared and allocated in t2, repaired in t3
  logic               repair_t2;
  logic               dir_blocked_t3;
  logic [TC_WAYS-1:0] dir_drop_t3;
  logic               dir_fix_t5;
  logic               dir_corrected_t4;
  logic [TC_WAYS-1:0] dir_drop_t4;
  logic [TC_WAYS-1:0] dir_dirty_t4;

  qd_tagc_bank_dir u_dir (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_t0     (op_t0.valid),
      .set_t0      (op_t0.tline[SET_W-1:BANK_W]),
      .busy_t2     (busy_t2),
      .look_t2     (look_t2),
      .walk_t2     (walk_t2),
      .set_t2      (bset_t2),
      .tag_t2      (op_t2.tline[TLINE_NUM_W-1:SET_W]),
      .valid_t2    (valid_t2),
      .dirty_t2    (dirty_t2),
      .busy_ways_t2(pinned_t2 | held_t2),
      .alloc_t2    (alloc_t2),
      .alloc_hot_t2(alloc_hot_t2),
      .hit_ways_t2 (hit_ways_t2),
      .view_t2     (dir_view_t2),
      .repair_t2   (repair_t2),
      .set_t3_t2_q (set_t3_t2_q),
      .set_t4_t2_q (set_t4_t2_q),
      .set_t5_t2_q (set_t5_t2_q),
      .match_t3_t2 (match_t3_t2),
      .match_t4_t2 (match_t4_t2),
      .fwd_hot_t3  (fwd_hot_t3),
      .tag_t3      (op_t3.tline[TLINE_NUM_W-1:SET_W]),
      .way_hot_t4  (way_hot_t4),
      .tag_t4      (op_t4.tline[TLINE_NUM_W-1:SET_W]),
      .busy_t3     (busy_t3),
      .set_t3      (bset_t3),
      .view_t3     (dir_view_t3),
      .repair_t3   (repair_t3),
      .blocked_t3  (dir_blocked_t3),
      .drop_t3     (dir_drop_t3),
      .corrected_t4(dir_corrected_t4),
      .drop_t4     (dir_drop_t4),
      .dirty_t4    (dir_dirty_t4),
      .fix_t5      (dir_fix_t5)
  );

  // Register the allocation of t3 that t2 sees as one flop a way. The way flops of t3 drove the
  // forwarding of every way through one unbuffered gate, which was the worst path of the bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hot_t3 <= '0;
    end else begin
      fwd_hot_t3 <= way_hot_t2 & {TC_WAYS{alloc_t2 && !repair_t2 &&
          op_t2.tline[SET_W-1:BANK_W] == op_t1.tline[SET_W-1:BANK_W]}};
    end
  end

  // ---------------------------------------------------------------- t3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t3 <= 1'b0;
    end else begin
      busy_t3 <= busy_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t2) begin
      op_t3         <= op_t2;
      way_t3        <= way_t2;
      way_hot_t3    <= way_hot_t2;
      set_hot_t3    <= BSETS'(1) << bset_t2;
      plru_tree_t3  <= plru_wen_t3 && set_t3_t2_q ? plru_next_t3 : plru_tree_t2;
      alloc_t3      <= alloc_t2;
      evict_t3      <= evict_t2;
      again_t3      <= again_t2;
      again_free_t3 <= again_free_t2;
      act_t3        <= act_t2;
      copy_t3       <= copy_t2;
      walk_line_t3  <= {dir_view_t2[op_t2.way*DTAG_W+:DTAG_W], op_t2.tline[SET_W-1:0]};
    end
  end

  assign bset_t3 = op_t3.tline[SET_W-1:BANK_W];

  // Select the victim's tag with the one-hot way, which keeps the load on the way flops low
  always_comb begin
    logic [DTAG_W-1:0] victim_tag;
    victim_tag = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      victim_tag = victim_tag | (dir_view_t3[w*DTAG_W+:DTAG_W] & {DTAG_W{way_hot_t3[w]}});
    end
    victim_t3 = {victim_tag, op_t3.tline[SET_W-1:0]};
  end

  // Walker's range check
  logic walk_t3;
  logic in_range_t3;

  assign walk_t3     = op_t3.kind == TOP_WALK;
  assign in_range_t3 = walk_line_t3 >= walk_range.low && walk_line_t3 < walk_range.high;

  // Update the tree of the one set that t3 touches and write it a cycle later. Writing the trees
  // straight from t3 made the way and set flops of t3 fan out to every set's tree, the worst path of
  // the design. Until the write, t1 and t2 take the new tree from the update registers.
  assign plru_wen_t3  = busy_t3 && op_t3.kind == TOP_LOOK && !again_t3 && !repair_t3;
  assign plru_next_t3 = plru_touch(plru_tree_t3, way_t3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_wen_t4 <= 1'b0;
    end else begin
      plru_wen_t4 <= plru_wen_t3;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t3) begin
      plru_set_t4     <= bset_t3;
      plru_set_hot_t4 <= set_hot_t3;
      plru_next_t4    <= plru_next_t3;
    end
  end

  // Write the registered tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= '0;
    end else if (plru_wen_t4) begin
      for (int b = 0; b < BSETS; b++) begin
        if (plru_set_hot_t4[b]) plru_q[b] <= plru_next_t4;
      end
    end
  end

  // Update valid bits a cycle after the decision, which t2 sees forwarded. An allocation, a walker
  // drop and a repair never come together.
  assign valid_add_t3 = way_hot_t3 & {TC_WAYS{alloc_t3 && !repair_t3}};
  assign valid_drop_t3 = (way_hot_t3 & {TC_WAYS{act_t3 && walk_t3 && in_range_t3 &&
      walk_range.op != ROP_FLUSH && !repair_t3}}) | (dir_drop_t3 & {TC_WAYS{repair_t3 && !dir_blocked_t3}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (busy_t3) begin
      for (int b = 0; b < BSETS; b++) begin
        if (set_hot_t3[b]) valid_q[b] <= (valid_q[b] | valid_add_t3) & ~valid_drop_t3;
      end
    end
  end

  assign has_way_t3 = busy_t3 && !again_t3 && !repair_t3;

  // Row arrays, read in t3 and written in t5
  logic                          read_next_t2;
  logic                          row_write_t4;
  logic [            BROW_W-1:0] row_addr_t4;
  logic [           TLINE_W-1:0] data_wdata_t4;
  logic [     TLINE_NIBBLES-1:0] mask_wdata_t4;
  logic [     WORDS*CHECK_W-1:0] data_check_t5;
  logic [WORDS*MASK_CHECK_W-1:0] mask_check_t5;
  logic [             ROW_W-1:0] data_rdata_t4;
  logic [        MASK_ROW_W-1:0] mask_raw_t4;

  assign read_next_t2 = busy_t2 && !again_t2 && !repair_t2;

  qd_tagc_rows u_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_load_t2      (busy_t2),
      .read_next_t2      (read_next_t2),
      .read_row_next_t2  ({bset_t2, way_t2}),
      .data_rdata_t4     (data_rdata_t4),
      .mask_rdata_t4     (mask_raw_t4),
      .write_load_t4     (busy_t4),
      .write_next_t4     (row_write_t4),
      .write_row_next_t4 (row_addr_t4),
      .data_wdata_next_t4(data_wdata_t4),
      .mask_wdata_next_t4(mask_wdata_t4),
      .data_check_t5     (data_check_t5),
      .mask_check_t5     (mask_check_t5)
  );

  // ---------------------------------------------------------------- t4
  logic                   alloc_t4;
  logic                   evict_t4;
  logic                   again_t4;
  logic                   again_free_t4;
  logic                   act_t4;
  logic                   copy_t4;
  logic [TLINE_NUM_W-1:0] victim_t4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t4 <= 1'b0;
    end else begin
      busy_t4 <= busy_t3;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t3) begin
      op_t4         <= op_t3;
      way_t4        <= way_t3;
      way_hot_t4    <= way_hot_t3;
      alloc_t4      <= alloc_t3 && !repair_t3;
      evict_t4      <= evict_t3 && !repair_t3;
      again_t4      <= (again_t3 && (!walk_t3 || in_range_t3)) || repair_t3;
      again_free_t4 <= again_free_t3 && !repair_t3;
      act_t4        <= act_t3 && in_range_t3 && !repair_t3;
      copy_t4       <= copy_t3 && in_range_t3 && !repair_t3;
      victim_t4     <= victim_t3;
    end

  end

  assign bset_t4    = op_t4.tline[SET_W-1:BANK_W];
  assign has_way_t4 = busy_t4 && !again_t4;

  assign find_set_t4 = op_t4.tline[SET_W-1:0];
  assign find_way_t4 = way_t4;

  // Give the fill of t5 a cycle ahead, for the waiting table's own registers
  assign fill_done_next_t4 = busy_t4 && op_t4.kind == TOP_FILL;
  assign fill_mshr_next_t4 = op_t4.mshr;

  // Row pipeline: decode, merge and encode in t4, outcomes in t5 and t6
  qd_tagc_bank_row u_row (
      .clk             (clk),
      .rst_n           (rst_n),
      .busy_t3         (busy_t3),
      .op_t3           (op_t3),
      .bset_t3         (bset_t3),
      .way_t3          (way_t3),
      .busy_t4         (busy_t4),
      .op_t4           (op_t4),
      .bset_t4         (bset_t4),
      .way_t4          (way_t4),
      .way_hot_t4      (way_hot_t4),
      .alloc_t4        (alloc_t4),
      .evict_t4        (evict_t4),
      .again_t4        (again_t4),
      .again_free_t4   (again_free_t4),
      .act_t4          (act_t4),
      .copy_t4         (copy_t4),
      .victim_t4       (victim_t4),
      .line_dirty_t4   (dirty_q[bset_t4][way_t4]),
      .data_rdata_t4   (data_rdata_t4),
      .mask_raw_t4     (mask_raw_t4),
      .fill_data_t4    (fill_data_t4),
      .find_hit_t4     (find_hit_t4),
      .find_mshr_t4    (find_mshr_t4),
      .dir_corrected_t4(dir_corrected_t4),
      .dir_drop_t4     (dir_drop_t4),
      .dir_dirty_t4    (dir_dirty_t4),
      .dir_fix_t5      (dir_fix_t5),
      .ma_t5           (ma_t5),
      .row_write_t4    (row_write_t4),
      .row_addr_t4     (row_addr_t4),
      .data_wdata_t4   (data_wdata_t4),
      .mask_wdata_t4   (mask_wdata_t4),
      .data_check_t5   (data_check_t5),
      .mask_check_t5   (mask_check_t5),
      .has_way_t5      (has_way_t5),
      .bset_t5         (bset_t5),
      .way_t5          (way_t5),
      .dirty_write_t5  (dirty_write_t5),
      .dirty_value_t5  (dirty_value_t5),
      .set_hot_t5      (set_hot_t5),
      .way_hot_t5      (way_hot_t5),
      .mq_t5           (mq_t5),
      .end_t5          (end_t5),
      .copy_t5         (copy_t5),
      .fill_done_t5    (fill_done_t5),
      .fill_mshr_t5    (fill_mshr_t5),
      .walk_done_t5    (walk_done_t5),
      .walk_again_t5   (walk_again_t5),
      .corrected_t5    (corrected_t5),
      .report_valid_t5 (report_valid_t5),
      .report_t5       (report_t5),
      .damaged_count   (damaged_count)
  );

  // Write the dirty bits through the set and way decoded in t4. Decoding the binary way in t5 was
  // the worst path of the bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      for (int s = 0; s < BSETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          if (dirty_write_t5 && set_hot_t5[s] && way_hot_t5[w]) dirty_q[s][w] <= dirty_value_t5;
        end
      end
    end
  end

endmodule
