// Checker for qd_txpk

module qd_txpk_chk
  import qd_pkg::*;
#(
    parameter int unsigned POS_W   = 6,
    parameter int unsigned OWE_W   = 2,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned CARRY_W = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 lsm_tx_adv,
    input logic                                 lsm_pk_flush,
    input logic      [   SRCS-1:0][        1:0] src_pk_valid,
    input qd_txmsg_t [   SRCS-1:0][        1:0] src_pk_msg,
    input logic      [   SRCS-1:0][        1:0] pk_src_pop,
    input logic      [  POOLS-1:0][  CRD_W-1:0] crd_pk_credit,
    input logic      [  POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    input logic                                 crd_pk_ret_pending,
    input logic                                 pk_crd_ret_taken,
    input logic                                 rp_pk_plan_s1,
    input logic                                 rp_pk_grant_s1,
    input logic                                 pk_rp_valid_s3,
    input logic                                 pk_rp_half1_s3,
    input logic      [ HALF_W-1:0]              pk_rp_data_s3,
    // Open frame state
    input logic                                 open_buf_q,
    input logic      [  POS_W-1:0]              open_pos_q,
    input logic      [  OWE_W-1:0]              open_owe_q,
    input logic                                 open_busy_q,
    input logic      [CARRY_W-1:0]              open_carry_q,
    input logic      [        1:0][COUNT_W-1:0] buf_count_q,
    input logic      [        1:0][CARRY_W-1:0] buf_carry_in_q
);

  localparam int unsigned OWED_W = 6;
  localparam int unsigned NUM_W = 5;

  logic armed;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Check the queue lanes
  for (genvar source = 0; source < SRCS; source++) begin : g_src
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pk_src_pop[source] & ~src_pk_valid[source]) == '0);

    a_pop_lane1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        pk_src_pop[source][1] |-> pk_src_pop[source][0]);
  end

  logic [SRCS-1:0] src_popped;

  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      src_popped[source] = |pk_src_pop[source];
    end
  end

  a_pop_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_popped));

  a_pop_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_src_pop != '0) || (pk_crd_debit != '0) |-> lsm_tx_adv && !lsm_pk_flush);

  // Debits follow the pops and never exceed the credits
  logic [POOLS-1:0][DEBIT_W-1:0] debit_expected;

  localparam qd_pool_e SRC_POOL[SRCS] = '{
      POOL_C_REQ,
      POOL_C_SNP,
      POOL_C_RSP,
      POOL_C_DAT,
      POOL_A_REQ,
      POOL_A_RSP,
      POOL_A_DAT,
      POOL_S_DAT
  };

  always_comb begin
    debit_expected = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (pk_src_pop[source][lane]) begin
          debit_expected[SRC_POOL[source]] += DEBIT_W'(1);
          if (src_pk_msg[source][lane].line && (source == 32'(SRC_C_REQ))) begin
            debit_expected[POOL_C_WD] += DEBIT_W'(1);
          end
          if (src_pk_msg[source][lane].line && (source == 32'(SRC_A_REQ))) begin
            debit_expected[POOL_A_WD] += DEBIT_W'(1);
          end
        end
      end
    end
  end

  a_debit_pops :
  assert property (@(posedge clk) disable iff (!rst_n) pk_crd_debit == debit_expected);

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    a_debit_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        CRD_W'(pk_crd_debit[pool]) <= crd_pk_credit[pool]);
  end

  // Check the replay unit's flit phase
  a_grant_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_tx_adv && rp_pk_grant_s1 |-> rp_pk_plan_s1);

  a_plan_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsm_tx_adv && rp_pk_plan_s1 |=> !(lsm_tx_adv && rp_pk_plan_s1));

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
      content = pk_rp_half1_s3 ? pk_rp_data_s3[index*SLOT_W+:SLOT_W] :
          pk_rp_data_s3[SLOT0_LSB+index*SLOT_W+:SLOT_W];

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
  assert property (@(posedge clk) disable iff (!rst_n)
      sample && pk_rp_half1_s3 |-> owed_d <= OWED_W'(LINE_SLOTS));

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_class
    a_class_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample |-> class_d[pool] <= NUM_W'(CLASS_MAX));
  end

  // Check the open frame flags against the frame state they stand for
  int unsigned open_end;
  int unsigned open_carry_expected;

  always_comb begin
    open_end = int'(open_pos_q) / 2;
    if (open_pos_q[0]) begin
      open_end = open_end + 1 + int'(open_owe_q) * LINE_SLOTS;
    end
    open_carry_expected = (open_end > SLOTS) ? open_end - SLOTS : 0;
  end

  a_open_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_busy_q == ((buf_count_q[open_buf_q] != '0) || (buf_carry_in_q[open_buf_q] != '0)));

  a_open_carry :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_carry_q) == open_carry_expected);

  // Keep the output quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) armed && !rst_n |-> !pk_rp_valid_s3);

endmodule

bind qd_txpk qd_txpk_chk #(
    .POS_W  (POS_W),
    .OWE_W  (OWE_W),
    .COUNT_W(COUNT_W),
    .CARRY_W(CARRY_W)
) u_qd_txpk_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lsm_tx_adv        (lsm_tx_adv),
    .lsm_pk_flush      (lsm_pk_flush),
    .src_pk_valid      (src_pk_valid),
    .src_pk_msg        (src_pk_msg),
    .pk_src_pop        (pk_src_pop),
    .crd_pk_credit     (crd_pk_credit),
    .pk_crd_debit      (pk_crd_debit),
    .crd_pk_ret_pending(crd_pk_ret_pending),
    .pk_crd_ret_taken  (pk_crd_ret_taken),
    .rp_pk_plan_s1     (rp_pk_plan_s1),
    .rp_pk_grant_s1    (rp_pk_grant_s1),
    .pk_rp_valid_s3    (pk_rp_valid_s3),
    .pk_rp_half1_s3    (pk_rp_half1_s3),
    .pk_rp_data_s3     (pk_rp_data_s3),
    .open_buf_q        (open_buf_q),
    .open_pos_q        (open_pos_q),
    .open_owe_q        (open_owe_q),
    .open_busy_q       (open_busy_q),
    .open_carry_q      (open_carry_q),
    .buf_count_q       (buf_count_q),
    .buf_carry_in_q    (buf_carry_in_q)
);
