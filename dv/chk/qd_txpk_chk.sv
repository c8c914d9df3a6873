// Checker for qd_txpk

module qd_txpk_chk
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               lsm_tx_adv,
    input logic                                               lsm_pk_flush,
    input logic       [  SRCS-1:0][ FIT_VIEWS-1:0]            src_pk_valid,
    input qd_txfit_t  [  SRCS-1:0][ FIT_VIEWS-1:0]            src_pk_fit,
    input qd_txmsg_t  [  SRCS-1:0][           1:0]            src_pk_msg,
    input logic       [  SRCS-1:0][           1:0]            pk_src_pop,
    input logic       [ POOLS-1:0][   AVAIL_W-1:0]            crd_pk_avail,
    input logic       [ POOLS-1:0][   DEBIT_W-1:0]            pk_crd_debit,
    input logic                                               crd_pk_ret_pending,
    input logic                                               pk_crd_ret_taken,
    input logic                                               rp_pk_plan_s1,
    input logic                                               rp_pk_grant_s1,
    input logic                                               pk_rp_valid_s3,
    input logic                                               pk_rp_half1_s3,
    input logic       [HALF_W-1:0]                            pk_rp_data_s3,
    // Frame state
    input logic                                               open_buf_q,
    input logic       [USED_W-1:0]                            open_used,
    input logic                                               open_line,
    input logic                                               open_busy,
    input logic       [       1:0][      SRCS-1:0][CNT_W-1:0] frame_count,
    input logic       [       1:0][   ENTRIES-1:0]            ent_ext_q,
    input logic       [       1:0][LINE_CNT_W-1:0]            frame_lines,
    input logic       [       1:0][   CARRY_W-1:0]            buf_carry_in_q,
    input logic       [       1:0][   CARRY_W-1:0]            buf_carry_out_q,
    // Plan
    input logic                                               img_half0_q,
    input logic                                               plan_empty_q,
    input logic                                               plan_buf_q,
    input qd_pk_sel_t [ SLOTS-1:0]                            plan_sel_q
);

  localparam int unsigned OWED_W = 6;
  localparam int unsigned NUM_W = 5;

  logic armed;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Keep the heads, flags and phase of the last cycle, whose take the pops and debits of this cycle carry. The
  // heads are the entries after the pop of that cycle.
  logic [ SRCS-1:0][        1:0] head_valid;
  logic [ SRCS-1:0][        1:0] head_line;
  logic [ SRCS-1:0][        1:0] valid_q;
  logic [ SRCS-1:0][        1:0] line_q;
  logic [POOLS-1:0][AVAIL_W-1:0] avail_q;
  logic                          take_ok_q;

  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      int unsigned popped;
      popped = 32'(pk_src_pop[source][0]) + 32'(pk_src_pop[source][1]);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        head_valid[source][lane] = src_pk_valid[source][popped+lane];
        head_line[source][lane]  = src_pk_fit[source][popped+lane].line;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      line_q    <= '0;
      avail_q   <= '0;
      take_ok_q <= 1'b0;
    end else begin
      valid_q   <= head_valid;
      line_q    <= head_line;
      avail_q   <= crd_pk_avail;
      take_ok_q <= lsm_tx_adv && !lsm_pk_flush;
    end
  end

  // Check the queue lanes
  for (genvar source = 0; source < SRCS; source++) begin : g_src
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (pk_src_pop[source] & ~valid_q[source]) == '0);

    a_pop_lane1 :
    assert property (@(posedge clk) disable iff (!rst_n) pk_src_pop[source][1] |-> pk_src_pop[source][0]);
  end

  // Every head has the size of its source, and only requests carry a mask
  for (genvar source = 0; source < SRCS; source++) begin : g_shape
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      a_head_shape :
      assert property (@(posedge clk) disable iff (!rst_n)
          src_pk_valid[source][lane] |-> src_pk_msg[source][lane].full == SRC_FULL[source] &&
          (!src_pk_msg[source][lane].ext || (source == SRC_MASKED)));

      a_fit_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
          src_pk_valid[source][lane] |-> src_pk_fit[source][lane].line == src_pk_msg[source][lane].line &&
          src_pk_fit[source][lane].ext == src_pk_msg[source][lane].ext);
    end
  end

  a_pop_advance :
  assert property (@(posedge clk) disable iff (!rst_n) (pk_src_pop != '0) || (pk_crd_debit != '0) |-> take_ok_q);

  // Debits follow the pops and never exceed the credits shown to the take
  logic [POOLS-1:0][DEBIT_W-1:0] debit_expected;

  always_comb begin
    debit_expected = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (pk_src_pop[source][lane]) begin
          debit_expected[SRC_POOL[source]] += DEBIT_W'(1);
          if (line_q[source][lane] && (source == 32'(SRC_C_REQ))) begin
            debit_expected[POOL_C_WD] += DEBIT_W'(1);
          end
          if (line_q[source][lane] && (source == 32'(SRC_A_REQ))) begin
            debit_expected[POOL_A_WD] += DEBIT_W'(1);
          end
        end
      end
    end
  end

  a_debit_pops :
  assert property (@(posedge clk) disable iff (!rst_n) pk_crd_debit == debit_expected);

  // Tell whether the flags show at least this many credits
  function automatic logic covered(logic [AVAIL_W-1:0] avail, logic [DEBIT_W-1:0] debit);
    covered = (debit == '0);
    for (int unsigned level = 0; level < AVAIL_W; level++) begin
      if (debit == DEBIT_W'(level + 1)) begin
        covered = avail[level];
      end
    end
  endfunction

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    a_debit_credit :
    assert property (@(posedge clk) disable iff (!rst_n) covered(avail_q[pool], pk_crd_debit[pool]));
  end

  // Check the replay unit's flit phase
  a_grant_plan :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_tx_adv && rp_pk_grant_s1 |-> rp_pk_plan_s1);

  a_plan_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_tx_adv && rp_pk_plan_s1 |=> !(lsm_tx_adv && rp_pk_plan_s1));

  // Credit returns ride on a plan and never wait for traffic
  a_taken_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_crd_ret_taken |-> lsm_tx_adv && rp_pk_plan_s1 && rp_pk_grant_s1 && !lsm_pk_flush);

  a_returns_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_tx_adv && rp_pk_plan_s1 && rp_pk_grant_s1 && !lsm_pk_flush && crd_pk_ret_pending |->
      pk_crd_ret_taken);

  // Expect half 0 two stage advances after the plan and half 1 one later
  logic plan_s2_q;
  logic plan_s3_q;
  logic plan_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_s2_q <= 1'b0;
      plan_s3_q <= 1'b0;
      plan_s4_q <= 1'b0;
    end else if (lsm_pk_flush) begin
      plan_s2_q <= 1'b0;
      plan_s3_q <= 1'b0;
      plan_s4_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      plan_s2_q <= pk_crd_ret_taken;
      plan_s3_q <= plan_s2_q;
      plan_s4_q <= plan_s3_q;
    end
  end

  a_half_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_rp_valid_s3 == (plan_s3_q || plan_s4_q) &&
      (!pk_rp_valid_s3 || (pk_rp_half1_s3 == plan_s4_q)));

  // Walk the slots of each half as the receiver does
  /* verilator lint_off UNUSEDSIGNAL */
  qd_hdr_t                         header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ SLOTS-1:0]            slot_map_q;
  logic    [ SLOTS-1:0]            slot_map;
  logic    [OWED_W-1:0]            owed_q;
  logic    [OWED_W-1:0]            owed_d;
  logic                            mask_next_q;
  logic                            mask_next_d;
  logic    [ POOLS-1:0][NUM_W-1:0] class_q;
  logic    [ POOLS-1:0][NUM_W-1:0] class_d;
  logic                            sample;
  logic                            bad_data_slot;
  logic                            bad_kind;
  logic                            bad_mask;
  logic                            bad_carry;

  assign header   = pk_rp_data_s3[HDR_W-1:0];
  assign sample   = lsm_tx_adv && pk_rp_valid_s3;
  assign slot_map = pk_rp_half1_s3 ? slot_map_q : header.slot_map;

  function automatic void count_kind(logic [3:0] kind, ref logic [POOLS-1:0][NUM_W-1:0] count,
                                     ref logic [OWED_W-1:0] owed, ref logic bad);
    if (kind != MK_NONE) begin
      if (!kind_valid(kind)) begin
        bad = 1'b1;
      end else begin
        count[kind_pool(qd_kind_e'(kind))] += NUM_W'(1);
        if (kind_line(kind)) begin
          owed += OWED_W'(LINE_SLOTS);
        end
      end
    end
  endfunction

  always_comb begin
    owed_d = owed_q;
    mask_next_d = pk_rp_half1_s3 ? mask_next_q : 1'b0;
    class_d = '0;
    if (pk_rp_half1_s3) begin
      class_d = class_q;
    end
    bad_data_slot = 1'b0;
    bad_kind = 1'b0;
    bad_mask = !pk_rp_half1_s3 && mask_next_q;
    bad_carry = 1'b0;

    for (int unsigned index = 0; index < HALF_SLOTS; index++) begin
      logic [SLOT_IDX_W-1:0] slot;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SLOT_W-1:0] content;
      /* verilator lint_on UNUSEDSIGNAL */

      slot = SLOT_IDX_W'(index + (pk_rp_half1_s3 ? HALF_SLOTS : 0));
      content = pk_rp_half1_s3 ? pk_rp_data_s3[index*SLOT_W+:SLOT_W] : pk_rp_data_s3[SLOT0_LSB+index*SLOT_W+:SLOT_W];

      if (!pk_rp_half1_s3 && (OWED_W'(slot) < owed_q) && !slot_map[slot]) begin
        bad_carry = 1'b1;
      end

      if (slot_map[slot]) begin
        if (mask_next_d) begin
          bad_mask = 1'b1;
        end
        if (owed_d == '0) begin
          bad_data_slot = 1'b1;
        end else begin
          owed_d -= OWED_W'(1);
        end
        mask_next_d = 1'b0;
      end else if (mask_next_d) begin
        mask_next_d = 1'b0;
        count_kind(content[HSLOT_W+3:HSLOT_W], class_d, owed_d, bad_kind);
      end else if (kind_full(content[3:0])) begin
        count_kind(content[3:0], class_d, owed_d, bad_kind);
        mask_next_d = (content[3:0] == MK_C_WREQ) && content[68];
      end else begin
        count_kind(content[3:0], class_d, owed_d, bad_kind);
        count_kind(content[HSLOT_W+3:HSLOT_W], class_d, owed_d, bad_kind);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_map_q  <= '0;
      owed_q      <= '0;
      mask_next_q <= 1'b0;
      class_q     <= '0;
    end else if (lsm_pk_flush) begin
      slot_map_q  <= '0;
      owed_q      <= '0;
      mask_next_q <= 1'b0;
      class_q     <= '0;
    end else if (sample) begin
      if (!pk_rp_half1_s3) begin
        slot_map_q <= header.slot_map;
      end
      owed_q      <= owed_d;
      mask_next_q <= mask_next_d;
      class_q     <= class_d;
    end
  end

  a_header_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample && !pk_rp_half1_s3 |-> header.stream == STREAM_PAYLOAD && header.seq == '0 &&
      header.ack == '0 && !header.nak && !header.rsvd);

  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !bad_kind);

  a_slot_map_lines :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !bad_data_slot);

  a_straddle_continues :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !bad_carry);

  a_mask_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !bad_mask);

  a_mask_in_flit :
  assert property (@(posedge clk) disable iff (!rst_n) sample && pk_rp_half1_s3 |-> !mask_next_d);

  a_one_incomplete_line :
  assert property (@(posedge clk) disable iff (!rst_n) sample && pk_rp_half1_s3 |-> owed_d <= OWED_W'(LINE_SLOTS));

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_class
    a_class_limit :
    assert property (@(posedge clk) disable iff (!rst_n) sample |-> class_d[pool] <= NUM_W'(CLASS_MAX));
  end

  // Keep the open frame within one flit, or one line's data slots past it
  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_used <= (open_line ? STRADDLE_HALVES : FLIT_HALVES));

  a_open_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_busy == ((frame_count[open_buf_q] != '0) || (buf_carry_in_q[open_buf_q] != '0)));


  for (genvar frame = 0; frame < 2; frame++) begin : g_frame
    for (genvar source = 0; source < SRCS; source++) begin : g_count
      a_class_room :
      assert property (@(posedge clk) disable iff (!rst_n) frame_count[frame][source] <= CNT_W'(ENTRIES));
    end

    a_line_room :
    assert property (@(posedge clk) disable iff (!rst_n) frame_lines[frame] <= LINE_CNT_W'(LINES));
  end

  // Find every message of the planned frame exactly once in the plan, so no two share a slot
  logic [   SRCS-1:0][ENTRIES-1:0][2:0] head_seen;
  logic [ENTRIES-1:0][        2:0]      mask_seen;
  logic [  LINES-1:0][        2:0]      granules_seen;
  logic                                 bad_mask_place;
  logic                                 bad_carry_place;

  always_comb begin
    head_seen = '0;
    mask_seen = '0;
    granules_seen = '0;
    bad_mask_place = 1'b0;
    bad_carry_place = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      case (plan_sel_q[slot].kind)
        SEL_FULL: head_seen[plan_sel_q[slot].src][plan_sel_q[slot].ent] += 3'd1;
        SEL_HALF: begin
          head_seen[plan_sel_q[slot].src][plan_sel_q[slot].ent] += 3'd1;
          if (plan_sel_q[slot].hi_valid) begin
            head_seen[plan_sel_q[slot].hi_src][plan_sel_q[slot].hi_ent] += 3'd1;
          end
        end
        SEL_MASK: begin
          mask_seen[plan_sel_q[slot].ent] += 3'd1;
          if ((slot == 0) || (plan_sel_q[slot-1].kind != SEL_FULL) ||
              (plan_sel_q[slot-1].src != SRC_W'(SRC_MASKED)) ||
              (plan_sel_q[slot-1].ent != plan_sel_q[slot].ent)) begin
            bad_mask_place = 1'b1;
          end
        end
        SEL_LINE: granules_seen[plan_sel_q[slot].line] += 3'd1;
        SEL_CARRY: begin
          if ((slot >= 32'(buf_carry_in_q[plan_buf_q])) ||
              (32'(plan_sel_q[slot].gran) != slot + LINE_SLOTS - 32'(buf_carry_in_q[plan_buf_q]))) begin
            bad_carry_place = 1'b1;
          end
        end
        default:  ;
      endcase
    end
  end

  for (genvar source = 0; source < SRCS; source++) begin : g_seen
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      a_head_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          img_half0_q && !plan_empty_q |->
          head_seen[source][entry] == ((entry < 32'(frame_count[plan_buf_q][source])) ? 3'd1 : 3'd0));
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_mask
    a_mask_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        img_half0_q && !plan_empty_q |->
        mask_seen[entry] == ((entry < 32'(frame_count[plan_buf_q][SRC_MASKED])) &&
        ent_ext_q[plan_buf_q][entry] ? 3'd1 : 3'd0));
  end

  a_mask_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) img_half0_q && !plan_empty_q |-> !bad_mask_place);

  a_carry_first :
  assert property (@(posedge clk) disable iff (!rst_n) img_half0_q && !plan_empty_q |-> !bad_carry_place);

  // Every line's four data slots are in the flit, but for those the last one leaves to the next
  int unsigned granules_total;

  always_comb begin
    granules_total = 0;
    for (int unsigned line = 0; line < LINES; line++) begin
      granules_total += 32'(granules_seen[line]);
    end
  end

  a_lines_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      img_half0_q && !plan_empty_q |->
      granules_total + 32'(buf_carry_out_q[plan_buf_q]) == LINE_SLOTS * 32'(frame_lines[plan_buf_q]));

  for (genvar line = 0; line < LINES; line++) begin : g_line
    a_line_granules :
    assert property (@(posedge clk) disable iff (!rst_n)
        img_half0_q && !plan_empty_q && (line >= 32'(frame_lines[plan_buf_q])) |-> granules_seen[line] == '0);
  end

  // Keep the output quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) armed && !rst_n |-> !pk_rp_valid_s3);

endmodule

bind qd_txpk qd_txpk_chk u_qd_txpk_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lsm_tx_adv        (lsm_tx_adv),
    .lsm_pk_flush      (lsm_pk_flush),
    .src_pk_valid      (src_pk_valid),
    .src_pk_fit        (src_pk_fit),
    .src_pk_msg        (src_pk_msg),
    .pk_src_pop        (pk_src_pop),
    .crd_pk_avail      (crd_pk_avail),
    .pk_crd_debit      (pk_crd_debit),
    .crd_pk_ret_pending(crd_pk_ret_pending),
    .pk_crd_ret_taken  (pk_crd_ret_taken),
    .rp_pk_plan_s1     (rp_pk_plan_s1),
    .rp_pk_grant_s1    (rp_pk_grant_s1),
    .pk_rp_valid_s3    (pk_rp_valid_s3),
    .pk_rp_half1_s3    (pk_rp_half1_s3),
    .pk_rp_data_s3     (pk_rp_data_s3),
    .open_buf_q        (open_buf_q),
    .open_used         (open_used),
    .open_line         (open_line),
    .open_busy         (open_busy),
    .frame_count       (frame_count),
    .ent_ext_q         (ent_ext),
    .frame_lines       (frame_lines),
    .buf_carry_in_q    (buf_carry_in_q),
    .buf_carry_out_q   (buf_carry_out_q),
    .img_half0_q       (img_half0_q),
    .plan_empty_q      (plan_empty_q),
    .plan_buf_q        (plan_buf_q),
    .plan_sel_q        (img_sel)
);
