// Flit unpacker

module qd_rxup
  import qd_pkg::*;
#(
    parameter logic AXI_STR_EN = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              lsm_up_valid_r1,
    input  logic                              lsm_up_half1_r1,
    input  logic      [HALF_W-1:0]            lsm_up_data_r1,
    input  logic                              rp_up_done_r3,
    input  logic                              rp_up_accept_r3,
    input  logic                              lsm_up_flush,
    output logic      [ POOLS-1:0][      1:0] up_rx_valid,
    output qd_rxent_t [ POOLS-1:0][      1:0] up_rx_ent,
    output logic      [ POOLS-1:0][      1:0] up_rx_commit,
    output logic                              up_crd_ret_valid,
    output logic      [ POOLS-1:0][RET_W-1:0] up_crd_ret,
    output logic      [ POOLS-1:0]            up_crd_partial,
    output logic                              up_lsm_bad_encoding
);

  localparam int unsigned POS = 2 * SLOTS;
  localparam int unsigned HALF_POS = 2 * HALF_SLOTS;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned ORD_W = 4;
  localparam int unsigned CONT_W = 3;
  localparam int unsigned NEED_W = 8;
  localparam int unsigned MSGS = 4;
  localparam int unsigned NEW_LINES = 4;
  localparam int unsigned DATA_LANES = 4;
  localparam int unsigned PEND_GRANS = LINE_SLOTS - 1;
  localparam int unsigned GRAN_W = TAG_W + SLOT_W;
  localparam int unsigned MSG_MAX = 4;
  localparam int unsigned ERRS = 7;

  // Data lanes, pending line first
  localparam int unsigned LANE_P = 0;
  localparam int unsigned LANE_N0 = 1;
  localparam int unsigned LANE_N1 = 2;
  localparam int unsigned LANE_N2 = 3;

  // Encoding error flags
  localparam int unsigned ERR_KIND = 0;
  localparam int unsigned ERR_MASK = 1;
  localparam int unsigned ERR_CLASS = 2;
  localparam int unsigned ERR_STRADDLE = 3;
  localparam int unsigned ERR_INCOMPLETE = 4;
  localparam int unsigned ERR_NOLINE_H0 = 5;
  localparam int unsigned ERR_NOLINE_H1 = 6;

  // Pool roles
  function automatic logic pool_en(qd_pool_e pool);
    pool_en = (pool <= POOL_C_DAT) || AXI_STR_EN;
  endfunction

  function automatic logic pool_hdr(qd_pool_e pool);
    case (pool)
      POOL_C_REQ, POOL_C_SNP, POOL_C_RSP, POOL_A_REQ, POOL_A_RSP: pool_hdr = 1'b1;
      default: pool_hdr = 1'b0;
    endcase
  endfunction

  function automatic logic pool_full(qd_pool_e pool);
    case (pool)
      POOL_C_REQ, POOL_C_SNP, POOL_A_REQ: pool_full = 1'b1;
      default: pool_full = 1'b0;
    endcase
  endfunction

  function automatic logic pool_dat(qd_pool_e pool);
    case (pool)
      POOL_C_DAT, POOL_A_DAT, POOL_S_DAT: pool_dat = 1'b1;
      default: pool_dat = 1'b0;
    endcase
  endfunction

  function automatic logic [CNT_W-1:0] count_below(logic [HALF_POS-1:0] bits, int unsigned pos);
    logic [HALF_POS-1:0] below;
    below = (HALF_POS'(1) << pos) - HALF_POS'(1);
    count_below = CNT_W'($countones(bits & below));
  endfunction

  // Decode both halves

  logic [ HALF_SLOTS-1:0][  SLOT_W-1:0]            h0_slot_r1;
  logic [      SLOTS-1:0]                          h0_map_r1;
  logic [POOLS*RET_W-1:0]                          h0_crd_r1;
  logic [ HALF_SLOTS-1:0][         1:0][POOLS-1:0] h0_cls_r1;
  logic [ HALF_SLOTS-1:0][         1:0]            h0_line_r1;
  logic [ HALF_SLOTS-1:0]                          h0_partial_r1;
  logic                                            h0_err_kind_r1;
  logic                                            h0_err_mask_r1;
  logic [      SLOTS-1:0][   ORD_W-1:0]            h0_ord_r1;
  logic [      ORD_W-1:0]                          h0_dtot_r1;

  logic                                            flit_valid_r2;
  logic [ HALF_SLOTS-1:0][  SLOT_W-1:0]            h1_slot_r2;
  logic [ HALF_SLOTS-1:0][         1:0][POOLS-1:0] h1_cls_r2;
  logic [ HALF_SLOTS-1:0][         1:0]            h1_line_r2;
  logic [ HALF_SLOTS-1:0]                          h1_partial_r2;
  logic                                            h1_mask_out_r2;
  logic                                            h1_err_kind_r2;
  logic                                            h1_err_mask_r2;
  logic [      SLOTS-1:0][  GRAN_W-1:0]            cmp_gran_r2;
  logic [      POOLS-1:0][HALF_POS-1:0][CNT_W-1:0] h0_cls_pre_r2;
  logic [      POOLS-1:0][   CNT_W-1:0]            h0_cls_tot_r2;
  logic [   HALF_POS-1:0][   CNT_W-1:0]            h0_line_pre_r2;
  logic [      CNT_W-1:0]                          h0_line_tot_r2;

  qd_rxup_half #(
      .AXI_STR_EN(AXI_STR_EN)
  ) u_half (
      .clk            (clk),
      .rst_n          (rst_n),
      .lsm_up_valid_r1(lsm_up_valid_r1),
      .lsm_up_half1_r1(lsm_up_half1_r1),
      .lsm_up_data_r1 (lsm_up_data_r1),
      .lsm_up_flush   (lsm_up_flush),
      .h0_slot_r1     (h0_slot_r1),
      .h0_map_r1      (h0_map_r1),
      .h0_crd_r1      (h0_crd_r1),
      .h0_cls_r1      (h0_cls_r1),
      .h0_line_r1     (h0_line_r1),
      .h0_partial_r1  (h0_partial_r1),
      .h0_err_kind_r1 (h0_err_kind_r1),
      .h0_err_mask_r1 (h0_err_mask_r1),
      .h0_ord_r1      (h0_ord_r1),
      .h0_dtot_r1     (h0_dtot_r1),
      .flit_valid_r2  (flit_valid_r2),
      .h1_slot_r2     (h1_slot_r2),
      .h1_cls_r2      (h1_cls_r2),
      .h1_line_r2     (h1_line_r2),
      .h1_partial_r2  (h1_partial_r2),
      .h1_mask_out_r2 (h1_mask_out_r2),
      .h1_err_kind_r2 (h1_err_kind_r2),
      .h1_err_mask_r2 (h1_err_mask_r2),
      .cmp_gran_r2    (cmp_gran_r2),
      .h0_cls_pre_r2  (h0_cls_pre_r2),
      .h0_cls_tot_r2  (h0_cls_tot_r2),
      .h0_line_pre_r2 (h0_line_pre_r2),
      .h0_line_tot_r2 (h0_line_tot_r2)
  );

  // Build message lists and line lanes. The half 0 registers are read here as well, which is safe
  // because the next half 0 is loaded at the end of this cycle at the earliest.

  logic [    CONT_W-1:0]                         pend_cont;
  logic [     POOLS-1:0]                         pend_pool;
  logic [   HSLOT_W-1:0]                         pend_head;
  logic [PEND_GRANS-1:0][ GRAN_W-1:0]            pend_gran;

  logic [     SLOTS-1:0][ SLOT_W-1:0]            slot_img;
  logic [       POS-1:0][HSLOT_W-1:0]            half_img;
  logic [     SLOTS-1:0]                         slot_partial;
  logic [     SLOTS-1:0][ MASK_W-1:0]            slot_req_mask;
  logic [     POOLS-1:0][    POS-1:0]            cls_pos;
  logic [       POS-1:0]                         line_pos;
  logic [       POS-1:0][  POOLS-1:0]            line_pool_pos;
  logic [     POOLS-1:0][    POS-1:0][CNT_W-1:0] cls_pre;
  logic [       POS-1:0][  CNT_W-1:0]            line_pre;
  logic [     CNT_W-1:0]                         line_tot;

  // Lay out both halves by position
  always_comb begin
    for (int unsigned s = 0; s < HALF_SLOTS; s++) begin
      slot_img[s]                = h0_slot_r1[s];
      slot_img[HALF_SLOTS+s]     = h1_slot_r2[s];
      slot_partial[s]            = h0_partial_r1[s];
      slot_partial[HALF_SLOTS+s] = h1_partial_r2[s];
      for (int unsigned k = 0; k < 2; k++) begin
        line_pos[2*s+k]          = h0_line_r1[s][k];
        line_pos[HALF_POS+2*s+k] = h1_line_r2[s][k];
        for (int unsigned p = 0; p < POOLS; p++) begin
          cls_pos[p][2*s+k]          = h0_cls_r1[s][k][p];
          cls_pos[p][HALF_POS+2*s+k] = h1_cls_r2[s][k][p];
        end
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      half_img[2*s]   = slot_img[s][HSLOT_W-1:0];
      half_img[2*s+1] = slot_img[s][SLOT_W-1:HSLOT_W];
    end
  end

  // Pick each request's byte mask from the slot after it
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_req_mask[s] = '1;
      if (s + 1 < SLOTS && slot_partial[s]) begin
        slot_req_mask[s] = slot_img[s+1][MASK_W-1:0];
      end
    end
  end

  // Map line announcements to their line pools
  always_comb begin
    for (int unsigned h = 0; h < POS; h++) begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        line_pool_pos[h][p] = cls_pos[p][h];
      end
      line_pool_pos[h][POOL_C_REQ] = 1'b0;
      line_pool_pos[h][POOL_A_REQ] = 1'b0;
      line_pool_pos[h][POOL_C_WD]  = cls_pos[POOL_C_REQ][h];
      line_pool_pos[h][POOL_A_WD]  = cls_pos[POOL_A_REQ][h];
    end
  end

  // Count messages before each position, half 0 from its registered counts
  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      for (int unsigned h = 0; h < HALF_POS; h++) begin
        cls_pre[p][h] = h0_cls_pre_r2[p][h];
        cls_pre[p][HALF_POS+h] = h0_cls_tot_r2[p] + count_below(cls_pos[p][POS-1:HALF_POS], h);
      end
    end
    for (int unsigned h = 0; h < HALF_POS; h++) begin
      line_pre[h] = h0_line_pre_r2[h];
      line_pre[HALF_POS+h] = h0_line_tot_r2 + count_below(line_pos[POS-1:HALF_POS], h);
    end
    line_tot = h0_line_tot_r2 + CNT_W'($countones(line_pos[POS-1:HALF_POS]));
  end

  // Select up to four header messages a pool
  logic [POOLS-1:0][MSGS-1:0]             hdr_valid;
  logic [POOLS-1:0][MSGS-1:0][SLOT_W-1:0] hdr_head;
  logic [POOLS-1:0][MSGS-1:0][MASK_W-1:0] hdr_mask;

  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      for (int unsigned m = 0; m < MSGS; m++) begin
        hdr_valid[p][m] = 1'b0;
        hdr_head[p][m]  = '0;
        hdr_mask[p][m]  = '0;
        for (int unsigned h = 0; h < POS; h++) begin
          if (cls_pos[p][h] && cls_pre[p][h] == CNT_W'(m)) begin
            hdr_valid[p][m] = 1'b1;
            if (pool_full(qd_pool_e'(p))) begin
              hdr_head[p][m] = hdr_head[p][m] | slot_img[h/2];
              hdr_mask[p][m] = hdr_mask[p][m] | slot_req_mask[h/2];
            end else begin
              hdr_head[p][m][HSLOT_W-1:0] = hdr_head[p][m][HSLOT_W-1:0] | half_img[h];
            end
          end
        end
      end
    end
  end

  // Select the headers of new lines. Half 1 compares its own counts with the line number less half 0's lines,
  // which are registered, so that no adder stands between the counts and the selects.
  logic [NEW_LINES-1:0]              new_exists;
  logic [NEW_LINES-1:0][HSLOT_W-1:0] new_head;
  logic [NEW_LINES-1:0][  POOLS-1:0] new_pool;
  logic [NEW_LINES-1:0][    CNT_W:0] line_left;
  logic [ HALF_POS-1:0][  CNT_W-1:0] h1_line_below;
  logic [    CNT_W-1:0]              h1_line_tot;

  always_comb begin
    for (int unsigned h = 0; h < HALF_POS; h++) begin
      h1_line_below[h] = count_below(line_pos[POS-1:HALF_POS], h);
    end
    h1_line_tot = CNT_W'($countones(line_pos[POS-1:HALF_POS]));
    for (int unsigned j = 0; j < NEW_LINES; j++) begin
      line_left[j] = (CNT_W + 1)'(j) - (CNT_W + 1)'(h0_line_tot_r2);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NEW_LINES; j++) begin
      new_exists[j] = $signed({1'b0, h1_line_tot}) > $signed(line_left[j]);
      new_head[j]   = '0;
      new_pool[j]   = '0;
      for (int unsigned h = 0; h < HALF_POS; h++) begin
        if (line_pos[h] && h0_line_pre_r2[h] == CNT_W'(j)) begin
          new_head[j] = new_head[j] | half_img[h];
          new_pool[j] = new_pool[j] | line_pool_pos[h];
        end
        if (line_pos[HALF_POS+h] && {1'b0, h1_line_below[h]} == line_left[j]) begin
          new_head[j] = new_head[j] | half_img[HALF_POS+h];
          new_pool[j] = new_pool[j] | line_pool_pos[HALF_POS+h];
        end
      end
    end
  end

  // Steer data slots into lines, pending line first
  logic                                              pend_exists;
  logic [    NEED_W-1:0]                             line_need;
  logic [    NEED_W-1:0]                             data_have;
  logic [ NEW_LINES-1:0]                             new_complete;
  logic [DATA_LANES-1:0][LINE_SLOTS-1:0][GRAN_W-1:0] lane_gran;
  logic [DATA_LANES-1:0][   HSLOT_W-1:0]             lane_head;
  logic [    CONT_W-1:0]                             cont_next;
  logic [ NEW_LINES-1:0]                             pend_sel;

  assign pend_exists = (pend_cont != '0);
  assign line_need   = NEED_W'(pend_cont) + (NEED_W'(line_tot) << 2);
  assign data_have   = NEED_W'(h0_dtot_r1);

  always_comb begin
    for (int unsigned j = 0; j < NEW_LINES; j++) begin
      new_complete[j] = new_exists[j] &&
          (data_have >= NEED_W'(pend_cont) + NEED_W'(LINE_SLOTS * (j + 1)));
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < LINE_SLOTS; g++) begin
      lane_gran[LANE_P][g] = '0;
      for (int unsigned c = 1; c <= LINE_SLOTS; c++) begin
        if (pend_cont == CONT_W'(c)) begin
          if (g < LINE_SLOTS - c) begin
            lane_gran[LANE_P][g] = pend_gran[g];
          end else begin
            lane_gran[LANE_P][g] = cmp_gran_r2[g+c-LINE_SLOTS];
          end
        end
      end
    end
    for (int unsigned j = 0; j < DATA_LANES - 1; j++) begin
      for (int unsigned g = 0; g < LINE_SLOTS; g++) begin
        lane_gran[LANE_N0+j][g] = '0;
        for (int unsigned c = 0; c <= LINE_SLOTS; c++) begin
          if (pend_cont == CONT_W'(c) && c + LINE_SLOTS * j + g < SLOTS) begin
            lane_gran[LANE_N0+j][g] = cmp_gran_r2[c+LINE_SLOTS*j+g];
          end
        end
      end
    end
    lane_head[LANE_P] = pend_head;
    for (int unsigned j = 0; j < DATA_LANES - 1; j++) begin
      lane_head[LANE_N0+j] = new_head[j];
    end
  end

  // Carry the last line when it is short
  always_comb begin
    cont_next = '0;
    pend_sel  = '0;
    if (line_need > data_have) begin
      cont_next = CONT_W'(line_need - data_have);
      for (int unsigned j = 0; j < NEW_LINES; j++) begin
        pend_sel[j] = (line_tot == CNT_W'(j + 1));
      end
    end
  end

  // Check the encoding rules that need the whole flit
  logic [      ERRS-1:0] err;
  logic [LINE_SLOTS-1:0] cont_lead;

  always_comb begin
    err = '0;
    err[ERR_KIND] = h0_err_kind_r1 || h1_err_kind_r2;
    err[ERR_MASK] = h0_err_mask_r1 || h1_err_mask_r2 || h1_mask_out_r2;

    for (int unsigned p = 0; p < POOLS; p++) begin
      if ($countones(cls_pos[p]) > MSG_MAX) begin
        err[ERR_CLASS] = 1'b1;
      end
    end

    cont_lead = '0;
    for (int unsigned g = 0; g < LINE_SLOTS; g++) begin
      cont_lead[g] = (pend_cont > CONT_W'(g));
    end
    err[ERR_STRADDLE]   = |(cont_lead & ~h0_map_r1[LINE_SLOTS-1:0]);

    err[ERR_INCOMPLETE] = line_need > data_have + NEED_W'(LINE_SLOTS);

    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (h0_map_r1[s] && NEED_W'(h0_ord_r1[s]) >=
          NEED_W'(pend_cont) + (NEED_W'(line_pre[2*s]) << 2)) begin
        if (s < HALF_SLOTS) begin
          err[ERR_NOLINE_H0] = 1'b1;
        end else begin
          err[ERR_NOLINE_H1] = 1'b1;
        end
      end
    end
  end

  // Register the flit for commit

  logic                                               flit_valid_r3;
  logic [       ERRS-1:0]                             err_r3;
  logic [POOLS*RET_W-1:0]                             crd_r3;
  logic [ DATA_LANES-1:0][LINE_SLOTS-1:0][GRAN_W-1:0] lane_gran_r3;
  logic [ DATA_LANES-1:0][   HSLOT_W-1:0]             lane_head_r3;
  logic [  NEW_LINES-1:0][   HSLOT_W-1:0]             new_head_r3;
  logic [  NEW_LINES-1:0][     POOLS-1:0]             new_pool_r3;
  logic [     CONT_W-1:0]                             cont_next_r3;
  logic [  NEW_LINES-1:0]                             pend_sel_r3;
  logic [      POOLS-1:0]                             line_first_r3;
  logic [      POOLS-1:0]                             line_second_r3;
  logic [      POOLS-1:0]                             line_third_r3;
  logic [      POOLS-1:0]                             line_fourth_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_r3 <= 1'b0;
    end else begin
      flit_valid_r3 <= flit_valid_r2 && !lsm_up_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (flit_valid_r2) begin
      err_r3         <= err;
      crd_r3         <= h0_crd_r1;
      lane_gran_r3   <= lane_gran;
      lane_head_r3   <= lane_head;
      new_head_r3    <= new_head;
      new_pool_r3    <= new_pool;
      cont_next_r3   <= cont_next;
      pend_sel_r3    <= pend_sel;
      line_first_r3  <= pend_exists ? pend_pool : '0;
      line_second_r3 <= new_complete[0] ? new_pool[0] : '0;
      line_third_r3  <= new_complete[1] ? new_pool[1] : '0;
      line_fourth_r3 <= new_complete[2] ? new_pool[2] : '0;
    end
  end

  // Decide the flit in r3

  logic commit_r3;
  logic take_r3;
  logic take_r4;
  logic bad_hold;
  logic bad_r4;

  // Keep the credit return valid apart from take_r4, which drives the entry selects, so that the port leaves a
  // flop of its own
  (* keep *)logic crd_ret_r4;

  assign commit_r3 = flit_valid_r3 && rp_up_done_r3 && rp_up_accept_r3 && !lsm_up_flush &&
      !bad_hold;
  assign take_r3 = commit_r3 && !(|err_r3);

  // Report the decision from registers in r4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_r4     <= 1'b0;
      crd_ret_r4 <= 1'b0;
    end else begin
      bad_r4     <= commit_r3 && (|err_r3);
      crd_ret_r4 <= take_r3;
    end
  end

  assign up_lsm_bad_encoding = bad_r4;
  assign up_crd_ret_valid = crd_ret_r4;
  assign up_crd_ret = crd_r3;

  // Commit nothing after a bad flit until the link reset, because the line state no longer
  // matches the sender
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_hold <= 1'b0;
    end else if (lsm_up_flush) begin
      bad_hold <= 1'b0;
    end else if (commit_r3 && (|err_r3)) begin
      bad_hold <= 1'b1;
    end
  end

  // The second commit cycle finishes even under a flush, because the flit was accepted already
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_r4 <= 1'b0;
    end else begin
      take_r4 <= take_r3;
    end
  end

  // Keep the line that straddles into the next flit
  logic [   HSLOT_W-1:0]             carry_head;
  logic [     POOLS-1:0]             carry_pool;
  logic [PEND_GRANS-1:0][GRAN_W-1:0] carry_gran;

  always_comb begin
    carry_head = '0;
    carry_pool = '0;
    carry_gran = '0;
    for (int unsigned j = 0; j < NEW_LINES; j++) begin
      if (pend_sel_r3[j]) begin
        carry_head = carry_head | new_head_r3[j];
        carry_pool = carry_pool | new_pool_r3[j];
        if (j < DATA_LANES - 1) begin
          for (int unsigned g = 0; g < PEND_GRANS; g++) begin
            carry_gran[g] = carry_gran[g] | lane_gran_r3[LANE_N0+j][g];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_cont <= '0;
      pend_pool <= '0;
    end else if (lsm_up_flush) begin
      pend_cont <= '0;
      pend_pool <= '0;
    end else if (take_r3) begin
      pend_cont <= cont_next_r3;
      pend_pool <= (cont_next_r3 != '0) ? carry_pool : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_r3) begin
      pend_head <= carry_head;
      pend_gran <= carry_gran;
    end
  end

  assign up_crd_partial = pend_pool;

  // Write the pending and first new line in r3, the next two in r4
  logic [LINE_SLOTS-1:0][GRAN_W-1:0] line_a_gran;
  logic [LINE_SLOTS-1:0][GRAN_W-1:0] line_b_gran;
  logic [   HSLOT_W-1:0]             line_a_head;
  logic [   HSLOT_W-1:0]             line_b_head;
  logic [     POOLS-1:0]             line_a_hit;
  logic [     POOLS-1:0]             line_b_hit;
  logic [     POOLS-1:0]             line_a_next_r3;
  logic [     POOLS-1:0]             line_b_next_r3;

  assign line_a_gran = take_r4 ? lane_gran_r3[LANE_N1] : lane_gran_r3[LANE_P];
  assign line_b_gran = take_r4 ? lane_gran_r3[LANE_N2] : lane_gran_r3[LANE_N0];
  assign line_a_head = take_r4 ? lane_head_r3[LANE_N1] : lane_head_r3[LANE_P];
  assign line_b_head = take_r4 ? lane_head_r3[LANE_N2] : lane_head_r3[LANE_N0];
  assign line_a_hit = take_r4 ? line_third_r3 : line_first_r3;
  assign line_b_hit = take_r4 ? line_fourth_r3 : line_second_r3;
  assign line_a_next_r3 = pend_exists ? pend_pool : '0;
  assign line_b_next_r3 = new_complete[0] ? new_pool[0] : '0;

  // Write every decoded flit's first pair ahead of its decision, and the second pair of an accepted flit after
  // it. The pair written in one cycle commits in the next when the flit was accepted.
  logic [POOLS-1:0][1:0] write_r3;
  logic [POOLS-1:0][1:0] write_r4;
  logic [POOLS-1:0][1:0] write_q;
  logic [POOLS-1:0][1:0] commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q  <= '0;
      commit_q <= '0;
    end else begin
      if (flit_valid_r2 && !lsm_up_flush) begin
        write_q <= write_r3;
      end else if (take_r3) begin
        write_q <= write_r4;
      end else begin
        write_q <= '0;
      end
      commit_q <= (take_r3 || take_r4) ? write_q : '0;
    end
  end

  assign up_rx_valid  = write_q;
  assign up_rx_commit = commit_q;

  // Pack a line into a receive entry
  function automatic qd_rxent_t line_ent(logic [LINE_SLOTS-1:0][GRAN_W-1:0] gran,
                                         logic [HSLOT_W-1:0] head, logic with_head);
    line_ent = '0;
    for (int unsigned g = 0; g < LINE_SLOTS; g++) begin
      line_ent.data[SLOT_W*g+:SLOT_W] = gran[g][SLOT_W-1:0];
      line_ent.atag[TAG_W*g+:TAG_W]   = gran[g][GRAN_W-1:SLOT_W];
    end
    if (with_head) begin
      line_ent.head[HSLOT_W-1:0] = head;
    end
  endfunction

  function automatic qd_rxent_t hdr_ent(logic [SLOT_W-1:0] head, logic [MASK_W-1:0] mask);
    hdr_ent      = '0;
    hdr_ent.head = head;
    hdr_ent.mask = mask;
  endfunction

  // Drive each pool

  for (genvar p = 0; p < POOLS; p++) begin : g_pool
    if (!pool_en(qd_pool_e'(p))) begin : g_off
      assign write_r3[p]  = '0;
      assign write_r4[p]  = '0;
      assign up_rx_ent[p] = '0;
    end else if (pool_hdr(qd_pool_e'(p))) begin : g_hdr
      localparam int unsigned HEAD_W = pool_full(qd_pool_e'(p)) ? SLOT_W : HSLOT_W;
      localparam logic HAS_MASK = (p == POOL_C_REQ);
      localparam logic ONES_MASK = (p == POOL_A_REQ);

      logic [     1:0]             late_valid_r3;
      logic [MSGS-1:0][HEAD_W-1:0] head_r3;
      logic [MSGS-1:0][MASK_W-1:0] mask_r3;

      always_ff @(posedge clk) begin
        if (flit_valid_r2) begin
          late_valid_r3 <= hdr_valid[p][3:2];
          for (int unsigned m = 0; m < MSGS; m++) begin
            head_r3[m] <= hdr_head[p][m][HEAD_W-1:0];
          end
        end
      end

      if (HAS_MASK) begin : g_mask
        always_ff @(posedge clk) begin
          if (flit_valid_r2) begin
            mask_r3 <= hdr_mask[p];
          end
        end
      end else begin : g_no_mask
        assign mask_r3 = ONES_MASK ? '1 : '0;
      end

      // Write messages 0 and 1 in r3, 2 and 3 in r4
      for (genvar l = 0; l < 2; l++) begin : g_lane
        assign write_r3[p][l] = hdr_valid[p][l];
        assign write_r4[p][l] = late_valid_r3[l];
        assign up_rx_ent[p][l] = take_r4 ? hdr_ent(
            SLOT_W'(head_r3[2+l]), mask_r3[2+l]
        ) : hdr_ent(
            SLOT_W'(head_r3[l]), mask_r3[l]
        );
      end
    end else begin : g_line
      localparam logic WITH_HEAD = pool_dat(qd_pool_e'(p));

      assign write_r3[p][0] = line_a_next_r3[p] || line_b_next_r3[p];
      assign write_r3[p][1] = line_a_next_r3[p] && line_b_next_r3[p];
      assign write_r4[p][0] = line_third_r3[p] || line_fourth_r3[p];
      assign write_r4[p][1] = line_third_r3[p] && line_fourth_r3[p];
      assign up_rx_ent[p][0] = line_a_hit[p] ? line_ent(
          line_a_gran, line_a_head, WITH_HEAD
      ) : line_ent(
          line_b_gran, line_b_head, WITH_HEAD
      );
      assign up_rx_ent[p][1] = line_ent(line_b_gran, line_b_head, WITH_HEAD);
    end
  end

  // Tie off unused bits
  logic unused_ok;
  assign unused_ok = ^{hdr_valid,
                       hdr_mask,
                       hdr_head,
                       new_complete[NEW_LINES-1],
                       line_a_hit,
                       line_b_hit,
                       line_a_next_r3,
                       line_b_next_r3};

endmodule
