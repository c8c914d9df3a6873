// Tag cache

module qd_tagc
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     role,
    // The cache needs only the protected and carve-out bases
    /* verilator lint_off UNUSEDSIGNAL */
    input  qd_tag_cfg_t              flt_tag_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Lookups from the tag checker
    input  logic        [       1:0] tx_tc_look_valid,
    output logic                     tc_tx_look_ready,
    input  qd_tlook_t   [       1:0] tx_tc_look,
    // Acceptance of lookups that wait for a fill, and results
    output logic        [       1:0] tc_tx_acc_valid,
    output logic        [       1:0][TICKET_W-1:0] tc_tx_acc,
    output logic        [       1:0] tc_tx_done_valid,
    output qd_tdone_t   [       1:0] tc_tx_done,
    // Range operations
    input  logic                     flt_tc_rop_valid,
    input  qd_tag_rop_t              flt_tc_rop,
    output logic                     tc_flt_rop_busy,
    // Counter events, with the reports of double errors taken while ready
    output qd_tc_evt_t               tc_flt_evt,
    input  logic                     flt_tc_report_ready,
    // Tag-line port
    output logic                     tl_req_valid,
    input  logic                     tl_req_ready,
    output logic                     tl_req_write,
    output logic        [ADDR_W-1:0] tl_req_addr,
    output logic        [LINE_W-1:0] tl_req_data,
    input  logic                     tl_rdata_valid,
    output logic                     tl_rdata_ready,
    input  logic        [LINE_W-1:0] tl_rdata,
    input  logic                     tl_wrsp_valid,
    output logic                     tl_wrsp_ready
);

  localparam int unsigned LOOK_W = $bits(qd_tlook_t);
  localparam int unsigned INPUT_DEPTH = 8;
  localparam int unsigned RESERVE_STAGES = 3;

  // Input FIFO
  logic      [1:0]           in_valid;
  // The first head's mark is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [1:0][LOOK_W:0] in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [1:0]           in_pop;
  qd_tlook_t [1:0]           in_look;
  logic                      in_same;

  // Queue with every lookup whether it names the tag line of the lookup queued just before it, which
  // is the lookup ahead of it at the FIFO's head. Compared after the FIFO's read, the two heads' tag
  // lines were the worst path into the banks' t1 registers.
  logic [            1:0]           push;
  logic [            1:0][LOOK_W:0] queue_in;
  logic [TLINE_NUM_W-1:0]           last_tline_q;

  assign push[0] = tx_tc_look_valid[0] && tc_tx_look_ready;
  assign push[1] = tx_tc_look_valid[1] && push[0];
  assign queue_in[0] = {tx_tc_look[0].tline == last_tline_q, tx_tc_look[0]};
  assign queue_in[1] = {tx_tc_look[1].tline == tx_tc_look[0].tline, tx_tc_look[1]};

  always_ff @(posedge clk) begin
    if (push[1]) begin
      last_tline_q <= tx_tc_look[1].tline;
    end else if (push[0]) begin
      last_tline_q <= tx_tc_look[0].tline;
    end
  end

  qd_fifo_2w #(
      .WIDTH(LOOK_W + 1),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (tx_tc_look_valid),
      .in_ready (tc_tx_look_ready),
      .in_data  (queue_in),
      .out_valid(in_valid),
      .out_data (in_data),
      .out_pop  (in_pop),
      // The occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  for (genvar l = 0; l < 2; l++) begin : g_in_look
    assign in_look[l] = in_data[l][LOOK_W-1:0];
  end

  assign in_same = in_data[1][LOOK_W];

  // Units around the banks
  logic         [            1:0]                  again_valid;
  qd_tc_park_t  [            1:0]                  again_look;
  logic         [            1:0][   TICKET_W-1:0] again_ticket;
  logic         [            1:0][     BANK_W-1:0] again_bank;
  logic         [            1:0]                  again_taken;
  logic                                            answer_gap;

  logic                                            fill_valid;
  logic         [     MSHR_W-1:0]                  fill_mshr;
  logic         [    TLINE_W-1:0]                  fill_data;
  logic         [   TC_MSHRS-1:0][TLINE_NUM_W-1:0] mshr_tline;
  logic         [   TC_MSHRS-1:0][      WAY_W-1:0] mshr_way;
  logic         [TLINE_NUM_W-1:0]                  fill_tline;
  logic         [      WAY_W-1:0]                  fill_way;

  logic                                            walk_req_valid;
  logic         [      SET_W-1:0]                  walk_req_set;
  logic         [      WAY_W-1:0]                  walk_req_way;
  logic                                            walk_req_taken;
  logic                                            report_hold;
  qd_tc_range_t                                    walk_range;
  logic                                            walk_marking;

  // Dispatch: a fill, then lookups that run again, then input lookups, then the walker. A cycle
  // asked for by a waiting answer carries no lookup, so that its result lanes are free at t6.
  qd_tc_op_t    [   TC_BANKS-1:0]                  op_t0;

  always_comb begin
    logic [TC_BANKS-1:0] taken;
    logic [         1:0] used;
    logic [  BANK_W-1:0] bank;
    logic [  BANK_W-1:0] first_bank;

    op_t0          = '0;
    taken          = '0;
    used           = '0;
    again_taken    = '0;
    in_pop         = '0;
    walk_req_taken = 1'b0;

    if (fill_valid) begin
      bank              = fill_tline[BANK_W-1:0];
      taken[bank]       = 1'b1;
      op_t0[bank].valid = 1'b1;
      op_t0[bank].kind  = TOP_FILL;
      op_t0[bank].tline = fill_tline;
      op_t0[bank].way   = fill_way;
      op_t0[bank].mshr  = fill_mshr;
    end

    // Hold lookups and the walker while the report queue lacks room for what they could add
    if (report_hold) taken = '1;

    for (int s = 0; s < 2; s++) begin
      bank = again_bank[s];
      if (again_valid[s] && !answer_gap && !taken[bank] && used < 2'd2) begin
        taken[bank]                = 1'b1;
        used                       = used + 1'b1;
        again_taken[s]             = 1'b1;
        op_t0[bank].valid          = 1'b1;
        op_t0[bank].kind           = TOP_LOOK;
        op_t0[bank].tline          = again_look[s].tline;
        op_t0[bank].look[0].valid  = 1'b1;
        op_t0[bank].look[0].store  = again_look[s].store;
        op_t0[bank].look[0].chunk  = again_look[s].chunk;
        op_t0[bank].look[0].gmask  = again_look[s].gmask;
        op_t0[bank].look[0].stag   = again_look[s].stag;
        op_t0[bank].look[0].ticket = again_ticket[s];
      end
    end

    first_bank = in_look[0].tline[BANK_W-1:0];
    if (in_valid[0] && !answer_gap && !taken[first_bank] && used < 2'd2) begin
      taken[first_bank]                = 1'b1;
      used                             = used + 1'b1;
      in_pop[0]                        = 1'b1;
      op_t0[first_bank].valid          = 1'b1;
      op_t0[first_bank].kind           = TOP_LOOK;
      op_t0[first_bank].tline          = in_look[0].tline;
      op_t0[first_bank].look[0].valid  = 1'b1;
      op_t0[first_bank].look[0].store  = in_look[0].store;
      op_t0[first_bank].look[0].chunk  = in_look[0].chunk;
      op_t0[first_bank].look[0].gmask  = in_look[0].gmask;
      op_t0[first_bank].look[0].stag   = in_look[0].stag;
      op_t0[first_bank].look[0].ticket = in_look[0].ticket;

      bank                             = in_look[1].tline[BANK_W-1:0];
      if (in_valid[1] && used < 2'd2) begin
        if (in_same) begin
          in_pop[1]                        = 1'b1;
          op_t0[first_bank].look[1].valid  = 1'b1;
          op_t0[first_bank].look[1].store  = in_look[1].store;
          op_t0[first_bank].look[1].chunk  = in_look[1].chunk;
          op_t0[first_bank].look[1].gmask  = in_look[1].gmask;
          op_t0[first_bank].look[1].stag   = in_look[1].stag;
          op_t0[first_bank].look[1].ticket = in_look[1].ticket;
        end else if (!taken[bank]) begin
          taken[bank]                = 1'b1;
          in_pop[1]                  = 1'b1;
          op_t0[bank].valid          = 1'b1;
          op_t0[bank].kind           = TOP_LOOK;
          op_t0[bank].tline          = in_look[1].tline;
          op_t0[bank].look[0].valid  = 1'b1;
          op_t0[bank].look[0].store  = in_look[1].store;
          op_t0[bank].look[0].chunk  = in_look[1].chunk;
          op_t0[bank].look[0].gmask  = in_look[1].gmask;
          op_t0[bank].look[0].stag   = in_look[1].stag;
          op_t0[bank].look[0].ticket = in_look[1].ticket;
        end
      end
    end

    bank = walk_req_set[BANK_W-1:0];
    if (walk_req_valid && !taken[bank]) begin
      walk_req_taken    = 1'b1;
      op_t0[bank].valid = 1'b1;
      op_t0[bank].kind  = TOP_WALK;
      op_t0[bank].tline = TLINE_NUM_W'(walk_req_set);
      op_t0[bank].way   = walk_req_way;
    end
  end

  // Carry the fill data to t4 for the merge, and to t5 for the answers, which take it raw
  logic [TLINE_W-1:0] fill_data_t1;
  logic [TLINE_W-1:0] fill_data_t2;
  logic [TLINE_W-1:0] fill_data_t3;
  logic [TLINE_W-1:0] fill_data_t4;
  logic [TLINE_W-1:0] fill_data_t5;
  logic [        3:0] fill_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_move <= '0;
    end else begin
      fill_move <= {fill_move[2:0], fill_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) fill_data_t1 <= fill_data;
    if (fill_move[0]) fill_data_t2 <= fill_data_t1;
    if (fill_move[1]) fill_data_t3 <= fill_data_t2;
    if (fill_move[2]) fill_data_t4 <= fill_data_t3;
    if (fill_move[3]) fill_data_t5 <= fill_data_t4;
  end

  // Write-back entries: one bank a cycle may take one in t2, in turn, while two are free beyond
  // those taken in t3 to t5, which covers a take in the current cycle. The turn rotates, but stays
  // up to HOLD_MAX cycles with a bank that was refused for want of it, because a lookup that runs
  // again could otherwise keep step with the rotation and never find its turn.
  localparam int unsigned HOLD_W = 4;

  logic [      TC_BANKS-1:0] wb_allow_t2;
  logic [      TC_BANKS-1:0] wb_take_t2;
  logic [      TC_BANKS-1:0] wb_want_t2;
  logic                      wb_full_t2;
  logic [            WB_W:0] wb_free_entries;
  logic                      take_t3_q;
  logic [      TC_BANKS-1:0] want_t3_q;
  logic [RESERVE_STAGES-2:0] reserved_q;
  logic [            WB_W:0] reserved_count;
  logic [      TC_BANKS-1:0] want_q;
  logic [      TC_BANKS-1:0] want_next;
  logic [        BANK_W-1:0] turn_q;
  logic [        BANK_W-1:0] turn_next;
  logic [        HOLD_W-1:0] hold_q;
  logic                      room_q;

  always_comb begin
    reserved_count = (WB_W + 1)'(take_t3_q);
    for (int s = 0; s < RESERVE_STAGES - 1; s++) begin
      reserved_count = reserved_count + (WB_W + 1)'(reserved_q[s]);
    end
  end

  // Pass the turn to the next bank that wants it, else to the next bank
  assign want_next = want_q | want_t3_q;

  always_comb begin
    turn_next = turn_q + 1'b1;
    for (int k = TC_BANKS - 1; k >= 1; k--) begin
      if (want_next[turn_q+BANK_W'(k)]) turn_next = turn_q + BANK_W'(k);
    end
  end

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_allow
    assign wb_allow_t2[b] = room_q && turn_q == BANK_W'(b);
  end

  assign wb_full_t2 = !room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_t3_q  <= 1'b0;
      want_t3_q  <= '0;
      reserved_q <= '0;
      want_q     <= '0;
      turn_q     <= '0;
      hold_q     <= '0;
      room_q     <= 1'b0;
    end else begin
      take_t3_q  <= |wb_take_t2;
      want_t3_q  <= wb_want_t2;
      reserved_q <= {reserved_q[RESERVE_STAGES-3:0], take_t3_q};
      want_q     <= want_next;
      room_q     <= wb_free_entries > reserved_count + 1'b1;
      if (want_next[turn_q] && !(&hold_q) && !take_t3_q) begin
        hold_q <= hold_q + 1'b1;
      end else begin
        turn_q <= turn_next;
        hold_q <= '0;
        want_q[turn_q] <= 1'b0;
      end
    end
  end

  // Banks
  logic        [TC_BANKS-1:0][  SET_W-1:0]             held_set;
  logic        [TC_BANKS-1:0][TC_WAYS-1:0]             held_ways;
  logic        [TC_BANKS-1:0][  SET_W-1:0]             find_set;
  logic        [TC_BANKS-1:0][  WAY_W-1:0]             find_way;
  logic        [TC_BANKS-1:0]                          find_hit;
  logic        [TC_BANKS-1:0][ MSHR_W-1:0]             find_mshr;
  qd_tc_mq_t   [TC_BANKS-1:0]                          mq_t5;
  qd_tc_ma_t   [TC_BANKS-1:0]                          ma_t5;
  qd_tc_end_t  [TC_BANKS-1:0][        1:0]             end_t5;
  qd_tc_copy_t [TC_BANKS-1:0]                          copy_t5;
  logic        [TC_BANKS-1:0]                          fill_done_t5;
  logic        [TC_BANKS-1:0][ MSHR_W-1:0]             fill_mshr_t5;
  logic        [TC_BANKS-1:0]                          fill_done_next_t4;
  logic        [TC_BANKS-1:0][ MSHR_W-1:0]             fill_mshr_next_t4;
  logic        [TC_BANKS-1:0]                          corrected_t5;
  logic        [TC_BANKS-1:0]                          report_valid_t5;
  qd_tc_report_t [TC_BANKS-1:0]                        report_t5;
  logic        [TC_BANKS-1:0][DMG_BANK_COUNT_W-1:0]    damaged_count;
  logic        [TC_BANKS-1:0]                          walk_done_t5;
  logic        [TC_BANKS-1:0]                          walk_again_t5;
  logic        [TC_BANKS-1:0][TC_WAYS-1:0]             walk_valid;
  logic        [TC_BANKS-1:0][TC_WAYS-1:0]             walk_dirty;
  logic        [   SET_W-1:0]                          view_set;

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_bank
    qd_tagc_bank u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .op_t0            (op_t0[b]),
        .fill_data_t4     (fill_data_t4),
        .walk_range       (walk_range),
        .set_t1           (held_set[b]),
        .held_t1          (held_ways[b]),
        .wb_allow_t2      (wb_allow_t2[b]),
        .wb_take_t2       (wb_take_t2[b]),
        .wb_want_t2       (wb_want_t2[b]),
        .wb_full_t2       (wb_full_t2),
        .find_set_t4      (find_set[b]),
        .find_way_t4      (find_way[b]),
        .find_hit_t4      (find_hit[b]),
        .find_mshr_t4     (find_mshr[b]),
        .mq_t5            (mq_t5[b]),
        .ma_t5            (ma_t5[b]),
        .end_t5           (end_t5[b]),
        .copy_t5          (copy_t5[b]),
        .fill_done_t5     (fill_done_t5[b]),
        .fill_mshr_t5     (fill_mshr_t5[b]),
        .fill_done_next_t4(fill_done_next_t4[b]),
        .fill_mshr_next_t4(fill_mshr_next_t4[b]),
        .walk_done_t5     (walk_done_t5[b]),
        .walk_again_t5    (walk_again_t5[b]),
        .corrected_t5     (corrected_t5[b]),
        .report_valid_t5  (report_valid_t5[b]),
        .report_t5        (report_t5[b]),
        .damaged_count    (damaged_count[b]),
        .walk_set         (view_set[SET_W-1:BANK_W]),
        .walk_valid       (walk_valid[b]),
        .walk_dirty       (walk_dirty[b])
    );
  end

  // Pick the lanes of t6 in t5 and register them, so the results, acceptances and parks of t6 start
  // at flops. The first lookup goes to lane 0 and the last to lane 1. Selected in t6 by registered
  // picks, the lanes were the worst path into the waiting table.
  localparam int unsigned ENDS = TC_BANKS * 2;

  logic       [ENDS-1:0]               end_valid;
  logic       [ENDS-1:0]               first_pick;
  logic       [ENDS-1:0]               last_pick;
  qd_tc_end_t [     1:0]               lane_t5;
  qd_tc_end_t [     1:0]               lane_t6;

  for (genvar e = 0; e < ENDS; e++) begin : g_end_valid
    assign end_valid[e] = end_t5[e/2][e%2].valid;
  end

  always_comb begin
    logic below;
    logic above;
    below      = 1'b0;
    first_pick = '0;
    for (int e = 0; e < ENDS; e++) begin
      first_pick[e] = end_valid[e] && !below;
      below         = below || end_valid[e];
    end
    above     = 1'b0;
    last_pick = '0;
    for (int e = ENDS - 1; e >= 0; e--) begin
      last_pick[e] = end_valid[e] && !first_pick[e] && !above;
      above        = above || (end_valid[e] && !first_pick[e]);
    end
  end

  always_comb begin
    lane_t5 = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < 2; l++) begin
        lane_t5[0] = lane_t5[0] | (end_t5[b][l] & {$bits(qd_tc_end_t) {first_pick[b*2+l]}});
        lane_t5[1] = lane_t5[1] | (end_t5[b][l] & {$bits(qd_tc_end_t) {last_pick[b*2+l]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_t6 <= '0;
    end else begin
      lane_t6 <= lane_t5;
    end
  end

  // Take the chunk of the fill in t4 for every lookup of t5, and pick the lanes' chunks as above. A
  // lookup that parks in t6 is answered from the fill that is then in t5, the one now in t4. Taken
  // after the picks, the chunk's select came within 100 ps of the clock.
  logic [ENDS-1:0][ATAG_W-1:0] end_raw;
  logic [     1:0][ATAG_W-1:0] lane_raw_t5;

  for (genvar e = 0; e < ENDS; e++) begin : g_end_raw
    assign end_raw[e] = fill_data_t4[end_t5[e/2][e%2].park.chunk*ATAG_W+:ATAG_W];
  end

  always_comb begin
    lane_raw_t5 = '0;
    for (int e = 0; e < ENDS; e++) begin
      lane_raw_t5[0] = lane_raw_t5[0] | (end_raw[e] & {ATAG_W{first_pick[e]}});
      lane_raw_t5[1] = lane_raw_t5[1] | (end_raw[e] & {ATAG_W{last_pick[e]}});
    end
  end

  // Gather the fill and the copy of t5
  logic                     fill_done;
  logic        [MSHR_W-1:0] fill_done_mshr;
  logic                     fill_done_next;
  logic        [MSHR_W-1:0] fill_done_mshr_next;
  qd_tc_copy_t              copy;

  always_comb begin
    fill_done           = 1'b0;
    fill_done_mshr      = '0;
    fill_done_next      = 1'b0;
    fill_done_mshr_next = '0;
    copy                = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      if (fill_done_t5[b]) begin
        fill_done      = 1'b1;
        fill_done_mshr = fill_mshr_t5[b];
      end
      if (fill_done_next_t4[b]) begin
        fill_done_next      = 1'b1;
        fill_done_mshr_next = fill_mshr_next_t4[b];
      end
      if (copy_t5[b].valid) copy = copy_t5[b];
    end
  end

  // Miss buffers
  logic                mshr_free_event;
  logic [TC_MSHRS-1:0] wb_holds;
  logic [TC_MSHRS-1:0] wb_complete;
  logic                read_valid;
  logic [  MSHR_W-1:0] read_mshr;
  logic [TC_MSHRS-1:0] read_hot;
  logic                read_taken;
  logic                copy_valid;
  logic [  MSHR_W-1:0] copy_mshr;
  logic                copy_taken;
  logic                rdata_fill;
  logic [  MSHR_W-1:0] rdata_mshr;

  qd_tagc_mshr u_mshr (
      .clk           (clk),
      .rst_n         (rst_n),
      .held_set      (held_set),
      .held_ways     (held_ways),
      .find_set      (find_set),
      .find_way      (find_way),
      .find_hit      (find_hit),
      .find_mshr     (find_mshr),
      .mq            (mq_t5),
      .ma            (ma_t5),
      .fill_done     (fill_done),
      .fill_done_mshr(fill_done_mshr),
      .entry_tline   (mshr_tline),
      .entry_way     (mshr_way),
      .wb_holds      (wb_holds),
      .wb_complete   (wb_complete),
      .read_valid    (read_valid),
      .read_mshr     (read_mshr),
      .read_hot      (read_hot),
      .read_taken    (read_taken),
      .copy_valid    (copy_valid),
      .copy_mshr     (copy_mshr),
      .copy_taken    (copy_taken),
      .rdata_fill    (rdata_fill),
      .rdata_mshr    (rdata_mshr),
      .free_event    (mshr_free_event)
  );

  // Keep the fill's line and way beside the fill register, which is dispatched in the cycle after it
  // loads, so the dispatcher does not index the miss buffers. A copy is taken only for the miss
  // buffer that was asked for a cycle earlier, so its registered number selects the line. The
  // flops load every cycle, because the copy's take decides too late to enable them.
  logic [MSHR_W-1:0] copy_mshr_q;

  always_ff @(posedge clk) begin
    copy_mshr_q <= copy_mshr;
    fill_tline  <= rdata_fill ? mshr_tline[rdata_mshr] : mshr_tline[copy_mshr_q];
    fill_way    <= rdata_fill ? mshr_way[rdata_mshr] : mshr_way[copy_mshr_q];
  end

  // Write-back buffer and tag-line port
  logic wb_free_event;
  logic walk_start;
  logic walk_pending;
  logic tl_read_event;
  logic tl_write_event;

  logic home;
  logic rop_valid;
  logic wb_req_valid;
  logic wb_rdata_ready;
  logic wb_wrsp_ready;

  // Hold the range operations and the tag-line port idle on the host
  assign home           = (role == ROLE_HOME);
  assign rop_valid      = flt_tc_rop_valid && home;
  assign tl_req_valid   = wb_req_valid && home;
  assign tl_rdata_ready = wb_rdata_ready && home;
  assign tl_wrsp_ready  = wb_wrsp_ready && home;

  assign walk_start = rop_valid && flt_tc_rop.op != ROP_NONE && !tc_flt_rop_busy;

  qd_tagc_wb u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .carve_base     (flt_tag_cfg.carve_base),
      .copy_in        (copy),
      .walk_start     (walk_start),
      .walk_marking   (walk_marking),
      .free_entries   (wb_free_entries),
      .mshr_tline     (mshr_tline),
      .mshr_holds     (wb_holds),
      .mshr_complete  (wb_complete),
      .mshr_read_valid(read_valid),
      .mshr_read_id   (read_mshr),
      .mshr_read_hot  (read_hot),
      .mshr_read_taken(read_taken),
      .mshr_copy_valid(copy_valid),
      .mshr_copy_id   (copy_mshr),
      .mshr_copy_taken(copy_taken),
      .fill_valid     (fill_valid),
      .fill_mshr      (fill_mshr),
      .fill_data      (fill_data),
      .rdata_fill     (rdata_fill),
      .rdata_mshr     (rdata_mshr),
      .free_event     (wb_free_event),
      .walk_pending   (walk_pending),
      .tl_read_event  (tl_read_event),
      .tl_write_event (tl_write_event),
      .tl_req_valid   (wb_req_valid),
      .tl_req_ready   (tl_req_ready && home),
      .tl_req_write   (tl_req_write),
      .tl_req_addr    (tl_req_addr),
      .tl_req_data    (tl_req_data),
      .tl_rdata_valid (tl_rdata_valid && home),
      .tl_rdata_ready (wb_rdata_ready),
      .tl_rdata       (tl_rdata),
      .tl_wrsp_valid  (tl_wrsp_valid && home),
      .tl_wrsp_ready  (wb_wrsp_ready)
  );

  // Waiting table, given the parks and the fill's raw data a cycle ahead as well
  qd_tc_end_t [1:0] park_t5;
  qd_tc_end_t [1:0] park_t6;

  always_comb begin
    park_t5 = lane_t5;
    park_t6 = lane_t6;
    for (int l = 0; l < 2; l++) begin
      park_t5[l].valid = lane_t5[l].valid && lane_t5[l].outcome != OUT_DONE;
      park_t6[l].valid = lane_t6[l].valid && lane_t6[l].outcome != OUT_DONE;
    end
  end

  // Register the free events, which the waiting table's window allows for
  logic free_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_event_q <= 1'b0;
    end else begin
      free_event_q <= mshr_free_event || wb_free_event;
    end
  end

  logic [1:0]                 answer_valid;
  logic [1:0][  TICKET_W-1:0] answer_ticket;
  logic [1:0][    ATAG_W-1:0] answer_atag;
  logic [1:0][  GRANULES-1:0] answer_uncorr;
  logic [1:0]                 answer_taken;

  qd_tagc_wait u_wait (
      .clk             (clk),
      .rst_n           (rst_n),
      .park            (park_t6),
      .park_next       (park_t5),
      .fill_done_next  (fill_done_next),
      .fill_mshr_next  (fill_done_mshr_next),
      .fill_raw        (fill_data_t5),
      .park_raw_next   (lane_raw_t5),
      .free_event      (free_event_q),
      .answer_valid    (answer_valid),
      .answer_ticket   (answer_ticket),
      .answer_atag     (answer_atag),
      .answer_uncorr   (answer_uncorr),
      .answer_taken    (answer_taken),
      .answer_gap      (answer_gap),
      .again_valid     (again_valid),
      .again_look      (again_look),
      .again_ticket    (again_ticket),
      .again_bank      (again_bank),
      .again_taken     (again_taken)
  );

  // Range walker
  logic range_done;
  logic walk_done;
  logic walk_again;

  assign walk_done  = |walk_done_t5;
  assign walk_again = |walk_again_t5;

  qd_tagc_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .prot_base      (flt_tag_cfg.prot_base),
      .rop_valid      (rop_valid),
      .rop            (flt_tc_rop),
      .busy           (tc_flt_rop_busy),
      .walk_range     (walk_range),
      .view_set       (view_set),
      .view_valid     (walk_valid[view_set[BANK_W-1:0]]),
      .view_dirty     (walk_dirty[view_set[BANK_W-1:0]]),
      .req_valid      (walk_req_valid),
      .req_set        (walk_req_set),
      .req_way        (walk_req_way),
      .req_taken      (walk_req_taken),
      .op_done        (walk_done),
      .op_again       (walk_again),
      .wb_walk_pending(walk_pending),
      .marking        (walk_marking),
      .range_done     (range_done)
  );

  // Reports of double errors, and the damaged words held in every bank
  logic                               report_waiting;
  logic                               report_valid;
  qd_tc_report_t                      report;
  logic          [TC_DMG_COUNT_W-1:0] damaged_words;

  qd_tagc_rpt u_rpt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (report_valid_t5),
      .in_report (report_t5),
      .out_valid (report_waiting),
      .out_ready (flt_tc_report_ready),
      .out_report(report),
      .hold      (report_hold)
  );

  assign report_valid = report_waiting && flt_tc_report_ready;

  always_comb begin
    damaged_words = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      damaged_words = damaged_words + TC_DMG_COUNT_W'(damaged_count[b]);
    end
  end

  // Results and events, registered, with the first result on lane 0
  logic       [1:0] done_t6;
  logic       [1:0] result_valid;
  qd_tc_end_t [1:0] result;

  for (genvar l = 0; l < 2; l++) begin : g_result
    assign done_t6[l] = lane_t6[l].valid && lane_t6[l].outcome == OUT_DONE;
  end

  // Build the answers of accepted lookups
  qd_tc_end_t [1:0] answer;

  always_comb begin
    answer = '0;
    for (int s = 0; s < 2; s++) begin
      answer[s].valid   = answer_valid[s];
      answer[s].ticket  = answer_ticket[s];
      answer[s].atag    = answer_atag[s];
      answer[s].uncorr  = answer_uncorr[s];
      answer[s].damaged = |answer_uncorr[s];
    end
  end

  // Accept the lookups parked on a miss buffer, lane 0 first
  logic [1:0] accept_t6;

  for (genvar l = 0; l < 2; l++) begin : g_accept
    assign accept_t6[l] = lane_t6[l].valid && lane_t6[l].outcome == OUT_WAIT_FILL;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_tx_acc_valid <= '0;
    end else begin
      tc_tx_acc_valid <= {&accept_t6, |accept_t6};
    end
  end

  always_ff @(posedge clk) begin
    if (|accept_t6) begin
      tc_tx_acc[0] <= accept_t6[0] ? lane_t6[0].ticket : lane_t6[1].ticket;
      tc_tx_acc[1] <= lane_t6[1].ticket;
    end
  end

  // Fill the lanes that t6 leaves free with answers, oldest slot first
  always_comb begin
    result_valid = done_t6;
    result       = lane_t6;
    if (!done_t6[0]) begin
      result_valid = {1'b0, done_t6[1]};
      result[0]    = lane_t6[1];
    end
    answer_taken = '0;
    for (int s = 0; s < 2; s++) begin
      if (answer_valid[s]) begin
        if (!result_valid[0]) begin
          result_valid[0] = 1'b1;
          result[0]       = answer[s];
          answer_taken[s] = 1'b1;
        end else if (!result_valid[1]) begin
          result_valid[1] = 1'b1;
          result[1]       = answer[s];
          answer_taken[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_tx_done_valid <= '0;
      tc_flt_evt       <= '0;
    end else begin
      tc_tx_done_valid <= result_valid;
      tc_flt_evt.corrected     <= corrected_t5;
      tc_flt_evt.uncorrectable <= report_valid;
      tc_flt_evt.table_full    <= report_valid && report.dirty && report.fault.not_held;
      tc_flt_evt.fault_valid   <= report_valid && report.dirty;
      tc_flt_evt.fault         <= report.fault;
      tc_flt_evt.damaged_words <= damaged_words;
      tc_flt_evt.tl_read       <= tl_read_event;
      tc_flt_evt.tl_write      <= tl_write_event;
      tc_flt_evt.range_done    <= range_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (result_valid[l]) begin
        tc_tx_done[l].ticket <= result[l].ticket;
        tc_tx_done[l].atag   <= result[l].atag;
        tc_tx_done[l].uncorr <= result[l].uncorr;
      end
    end
  end

endmodule
