// Slot packer

module qd_txpk
  import qd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 lsm_tx_adv,
    input  logic                                 lsm_pk_flush,
    input  logic      [PROTOS-1:0][WEIGHT_W-1:0] cfg_weight_proto,
    input  logic      [C_SRCS-1:0][WEIGHT_W-1:0] cfg_weight_coh,
    input  logic      [  SRCS-1:0][         1:0] src_pk_valid,
    input  qd_txmsg_t [  SRCS-1:0][         1:0] src_pk_msg,
    output logic      [  SRCS-1:0][         1:0] pk_src_pop,
    input  logic      [ POOLS-1:0][   CRD_W-1:0] crd_pk_credit,
    output logic      [ POOLS-1:0][ DEBIT_W-1:0] pk_crd_debit,
    input  logic      [ POOLS-1:0][   RET_W-1:0] crd_pk_ret,
    input  logic                                 crd_pk_ret_pending,
    output logic                                 pk_crd_ret_taken,
    output logic      [ POOLS-1:0][  HELD_W-1:0] pk_crd_held,
    input  logic                                 rp_pk_plan_s1,
    input  logic                                 rp_pk_grant_s1,
    output logic                                 pk_rp_valid_s3,
    output logic                                 pk_rp_half1_s3,
    output logic      [HALF_W-1:0]               pk_rp_data_s3
);

  // A flit is built in one of two frame buffers of four messages. The queue heads are taken, one source a cycle
  // and at most two lanes, into the open frame at positions fixed when they are taken. A plan cycle closes the
  // open frame and the next take starts the other buffer.
  localparam int unsigned BUFS = 2;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned FRAME_HELD_W = HELD_W - 1;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned POS_W = 6;
  localparam int unsigned HPOS_W = 5;
  localparam int unsigned DSLOT_W = 5;
  localparam int unsigned OWE_W = 2;
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned END_W = POS_W;
  localparam logic [END_W-1:0] FLIT_SLOTS = END_W'(SLOTS);

  // Map each source to its pools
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
  localparam logic [SRCS-1:0] SRC_WD = SRCS'((1 << SRC_C_REQ) | (1 << SRC_A_REQ));

  function automatic qd_pool_e line_pool(int unsigned source);
    return (source == 32'(SRC_C_REQ)) ? POOL_C_WD : POOL_A_WD;
  endfunction

  // Count the data slots a closing frame leaves to the next flit
  function automatic logic [CARRY_W-1:0] carry_out(logic [POS_W-1:0] pos, logic [OWE_W-1:0] owe);
    logic [END_W-1:0] slot_end;
    slot_end = pos[0] ? (END_W'(pos[POS_W-1:1]) + END_W'(1) + END_W'(owe) * END_W'(LINE_SLOTS)) :
        END_W'(pos[POS_W-1:1]);
    return (slot_end > FLIT_SLOTS) ? CARRY_W'(slot_end - FLIT_SLOTS) : '0;
  endfunction

  // Frame buffers
  qd_txmsg_t [   BUFS-1:0][ENTRIES-1:0]                   buf_msg_q;
  logic      [   BUFS-1:0][ENTRIES-1:0][      HPOS_W-1:0] buf_hdr_q;
  logic      [   BUFS-1:0][ENTRIES-1:0][     DSLOT_W-1:0] buf_dslot_q;
  logic      [   BUFS-1:0][COUNT_W-1:0]                   buf_count_q;
  logic      [   BUFS-1:0][CARRY_W-1:0]                   buf_carry_in_q;
  logic      [   BUFS-1:0][CARRY_W-1:0]                   buf_carry_out_q;
  logic      [   BUFS-1:0][ENTRY_W-1:0]                   buf_last_line_q;

  // Open frame
  logic                                                   open_buf_q;
  logic      [  POS_W-1:0]                                open_pos_q;
  logic      [  OWE_W-1:0]                                open_owe_q;
  logic                                                   open_busy_q;
  logic      [CARRY_W-1:0]                                open_carry_q;
  logic                                                   closed_wait_q;

  // Plan and image stages
  logic                                                   plan_empty_q;
  logic                                                   plan_buf_q;
  logic      [  POOLS-1:0][  RET_W-1:0]                   plan_crd_q;
  logic                                                   img_half0_q;
  logic                                                   img_half1_q;
  logic      [ LINE_W-1:0]                                carry_data_q;
  logic      [ ATAG_W-1:0]                                carry_atag_q;
  logic                                                   out_valid_q;
  logic                                                   out_half1_q;
  logic      [ HALF_W-1:0]                                out_data_q;

  // Take stage
  logic                                                   plan_cycle;
  logic                                                   take_enable;
  logic                                                   close_open;
  logic                                                   target_buf;
  logic      [  POS_W-1:0]                                base_pos;
  logic      [  OWE_W-1:0]                                base_owe;
  logic      [COUNT_W-1:0]                                base_count;
  logic      [CARRY_W-1:0]                                base_carry;

  logic      [   SRCS-1:0][        1:0]                   src_full;
  logic      [   SRCS-1:0][        1:0]                   src_line;
  logic      [   SRCS-1:0][        1:0]                   src_ext;
  logic      [   SRCS-1:0][        1:0]                   src_fit;
  logic      [   SRCS-1:0][        1:0][      HPOS_W-1:0] src_hdr;
  logic      [   SRCS-1:0][        1:0][     DSLOT_W-1:0] src_dslot;
  logic      [   SRCS-1:0][        1:0][       POS_W-1:0] src_pos;
  logic      [   SRCS-1:0][        1:0][       OWE_W-1:0] src_owe;
  logic      [   SRCS-1:0][        1:0][     CARRY_W-1:0] src_carry;
  logic      [   SRCS-1:0]                                src_credit_one;
  logic      [   SRCS-1:0]                                src_credit_two;
  logic      [   SRCS-1:0]                                src_request;
  logic      [   SRCS-1:0]                                src_eligible;
  logic      [   SRCS-1:0]                                src_second;
  logic      [   SRCS-1:0]                                arb_winner;
  logic      [   SRCS-1:0]                                take_winner;

  logic                                                   take_any;
  logic                                                   take_two;
  qd_txmsg_t [        1:0]                                take_msg;
  logic      [        1:0][ HPOS_W-1:0]                   take_hdr;
  logic      [        1:0][DSLOT_W-1:0]                   take_dslot;
  logic      [  POS_W-1:0]                                take_pos;
  logic      [  OWE_W-1:0]                                take_owe;
  logic      [CARRY_W-1:0]                                take_carry;
  logic      [COUNT_W-1:0]                                take_count;
  logic      [ENTRY_W-1:0]                                take_last_line;

  logic                                                   plan_commit;
  logic      [        1:0][  POOLS-1:0][FRAME_HELD_W-1:0] held_d;
  logic      [        1:0][  POOLS-1:0][FRAME_HELD_W-1:0] held_q;
  logic                                                   plan_empty;
  logic                                                   plan_buf;
  logic                                                   fast_close;
  logic                                                   closed_wait_d;

  logic      [ HALF_W-1:0]                                img_data;
  logic                                                   img_active;

  assign plan_cycle = lsm_tx_adv && rp_pk_plan_s1 && !lsm_pk_flush;
  assign take_enable = lsm_tx_adv && !lsm_pk_flush;

  // Choose the frame the take goes into. The advance and the flush are left out of the placement and the
  // arbitration and gate only the take, because they arrive late and no state moves without them. Whether the
  // open frame is busy and what it would carry out are kept in flops for the same reason.
  assign close_open = rp_pk_plan_s1 && !closed_wait_q && open_busy_q;
  assign target_buf = close_open ? !open_buf_q : open_buf_q;
  assign base_pos = close_open ? POS_W'({open_carry_q, 1'b0}) : open_pos_q;
  assign base_owe = close_open ? '0 : open_owe_q;
  assign base_count = close_open ? '0 : buf_count_q[open_buf_q];
  assign base_carry = carry_out(base_pos, base_owe);

  // Place and qualify each source's head lanes
  for (genvar source = 0; source < SRCS; source++) begin : g_src
    logic [CRD_W-1:0] head_credit;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign src_full[source][lane] = src_pk_msg[source][lane].full;
      assign src_line[source][lane] = src_pk_msg[source][lane].line;
      assign src_ext[source][lane]  = src_pk_msg[source][lane].ext;
    end

    qd_txpk_fit #(
        .POS_W  (POS_W),
        .HPOS_W (HPOS_W),
        .DSLOT_W(DSLOT_W),
        .OWE_W  (OWE_W)
    ) u_fit (
        .base_pos  (base_pos),
        .base_owe  (base_owe),
        .msg_full  (src_full[source]),
        .msg_line  (src_line[source]),
        .msg_ext   (src_ext[source]),
        .lane_fit  (src_fit[source]),
        .lane_hdr  (src_hdr[source]),
        .lane_dslot(src_dslot[source]),
        .lane_pos  (src_pos[source]),
        .lane_owe  (src_owe[source])
    );

    for (genvar lane = 0; lane < 2; lane++) begin : g_carry
      assign src_carry[source][lane] = carry_out(src_pos[source][lane], src_owe[source][lane]);
    end

    // Credits for one head, then for both
    assign head_credit = crd_pk_credit[SRC_POOL[source]];
    if (SRC_WD[source]) begin : g_wd
      logic [CRD_W-1:0] line_credit;
      logic [      1:0] lines_wanted;

      assign line_credit = crd_pk_credit[line_pool(source)];
      assign lines_wanted = 2'(src_line[source][0]) + 2'(src_line[source][1]);
      assign src_credit_one[source] = (head_credit != '0) &&
          (!src_line[source][0] || (line_credit != '0));
      assign src_credit_two[source] = (head_credit > CRD_W'(1)) &&
          (CRD_W'(lines_wanted) <= line_credit);
    end else begin : g_plain
      assign src_credit_one[source] = (head_credit != '0);
      assign src_credit_two[source] = (head_credit > CRD_W'(1));
    end

    assign src_request[source] = src_pk_valid[source][0] && src_credit_one[source];
    assign src_eligible[source] = src_request[source] && src_fit[source][0] &&
        (base_count < COUNT_W'(ENTRIES));
    assign src_second[source] = src_pk_valid[source][1] && src_credit_two[source] &&
        src_fit[source][1] && (base_count < COUNT_W'(ENTRIES - 1));
  end

  qd_txpk_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .lsm_tx_adv      (lsm_tx_adv),
      .lsm_pk_flush    (lsm_pk_flush),
      .cfg_weight_proto(cfg_weight_proto),
      .cfg_weight_coh  (cfg_weight_coh),
      .src_request     (src_request),
      .src_eligible    (src_eligible),
      .take_winner     (arb_winner)
  );

  // Take only in an advancing cycle
  assign take_winner = take_enable ? arb_winner : '0;

  // Select the winner's lanes and placement
  always_comb begin
    take_two   = 1'b0;
    take_msg   = '0;
    take_hdr   = '0;
    take_dslot = '0;
    take_pos   = base_pos;
    take_owe   = base_owe;
    take_carry = base_carry;
    for (int unsigned source = 0; source < SRCS; source++) begin
      if (arb_winner[source]) begin
        take_two   = src_second[source];
        take_msg   = src_pk_msg[source];
        take_hdr   = src_hdr[source];
        take_dslot = src_dslot[source];
        take_pos   = src_second[source] ? src_pos[source][1] : src_pos[source][0];
        take_owe   = src_second[source] ? src_owe[source][1] : src_owe[source][0];
        take_carry = src_second[source] ? src_carry[source][1] : src_carry[source][0];
      end
    end
  end

  assign take_any   = |take_winner;
  assign take_count = base_count + COUNT_W'(take_any) + COUNT_W'(take_two);

  always_comb begin
    take_last_line = close_open ? '0 : buf_last_line_q[open_buf_q];
    if (take_any && take_msg[0].line) begin
      take_last_line = ENTRY_W'(base_count);
    end
    if (take_two && take_msg[1].line) begin
      take_last_line = ENTRY_W'(base_count) + ENTRY_W'(1);
    end
  end

  // Pop and debit what was taken
  always_comb begin
    pk_crd_debit = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      pk_src_pop[source] = {take_winner[source] && src_second[source], take_winner[source]};
      if (take_winner[source]) begin
        pk_crd_debit[SRC_POOL[source]] = DEBIT_W'(1) + DEBIT_W'(src_second[source]);
        if (SRC_WD[source]) begin
          pk_crd_debit[line_pool(source)] = DEBIT_W'(src_line[source][0]) +
              DEBIT_W'(src_second[source] && src_line[source][1]);
        end
      end
    end
  end

  // Commit a plan. A granted plan cycle sends the waiting closed frame, else the open frame closed now, else
  // whatever this take put into an empty frame, else a flit with credit returns only.
  assign fast_close = plan_cycle && rp_pk_grant_s1 && !closed_wait_q && !open_busy_q && take_any;
  assign plan_commit = plan_cycle && rp_pk_grant_s1 &&
      (closed_wait_q || open_busy_q || take_any || crd_pk_ret_pending);
  assign plan_empty = !(closed_wait_q || open_busy_q || take_any);
  assign plan_buf = closed_wait_q ? !open_buf_q : open_buf_q;
  assign pk_crd_ret_taken = plan_commit;

  // Count what each frame has debited and not yet sent. A retrain can leave such messages in the frames while
  // the credit unit loads the peer's CRD_INIT, which counts their entries as free, so the load takes them off.
  always_comb begin
    for (int unsigned frame = 0; frame < 2; frame++) begin
      held_d[frame] = held_q[frame];
      if (plan_commit && (plan_buf == 1'(frame))) begin
        held_d[frame] = '0;
      end
      if (!fast_close && (target_buf == 1'(frame))) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          held_d[frame][pool] = held_d[frame][pool] + FRAME_HELD_W'(pk_crd_debit[pool]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (lsm_pk_flush) begin
      held_q <= '0;
    end else if (lsm_tx_adv) begin
      held_q <= held_d;
    end
  end

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      pk_crd_held[pool] = HELD_W'(held_q[0][pool]) + HELD_W'(held_q[1][pool]);
    end
  end

  always_comb begin
    closed_wait_d = closed_wait_q;
    if (plan_cycle && rp_pk_grant_s1) begin
      closed_wait_d = 1'b0;
    end else if (close_open) begin
      closed_wait_d = 1'b1;
    end
  end

  // Update the frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_buf_q      <= 1'b0;
      open_pos_q      <= '0;
      open_owe_q      <= '0;
      open_busy_q     <= 1'b0;
      open_carry_q    <= '0;
      closed_wait_q   <= 1'b0;
      buf_count_q     <= '0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
      buf_last_line_q <= '0;
    end else if (lsm_pk_flush) begin
      open_buf_q      <= 1'b0;
      open_pos_q      <= '0;
      open_owe_q      <= '0;
      open_busy_q     <= 1'b0;
      open_carry_q    <= '0;
      closed_wait_q   <= 1'b0;
      buf_count_q     <= '0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
      buf_last_line_q <= '0;
    end else if (lsm_tx_adv) begin
      closed_wait_q <= closed_wait_d;
      if (fast_close) begin
        // The frame goes out with only this take, which never straddles from an empty frame
        open_buf_q                   <= !open_buf_q;
        open_pos_q                   <= '0;
        open_owe_q                   <= '0;
        open_busy_q                  <= 1'b0;
        open_carry_q                 <= '0;
        buf_count_q[open_buf_q]      <= take_count;
        buf_carry_out_q[open_buf_q]  <= take_carry;
        buf_last_line_q[open_buf_q]  <= take_last_line;
        buf_count_q[!open_buf_q]     <= '0;
        buf_carry_in_q[!open_buf_q]  <= '0;
        buf_last_line_q[!open_buf_q] <= '0;
      end else begin
        if (close_open) begin
          open_buf_q                  <= !open_buf_q;
          open_busy_q                 <= take_any || (open_carry_q != '0);
          buf_carry_out_q[open_buf_q] <= open_carry_q;
          buf_carry_in_q[target_buf]  <= open_carry_q;
        end else begin
          open_busy_q <= open_busy_q || take_any;
        end
        open_pos_q                  <= take_pos;
        open_owe_q                  <= take_owe;
        open_carry_q                <= take_carry;
        buf_count_q[target_buf]     <= take_count;
        buf_last_line_q[target_buf] <= take_last_line;
      end
    end
  end

  // Store the taken messages
  always_ff @(posedge clk) begin
    if (take_any) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ENTRY_W'(entry) == ENTRY_W'(base_count)) begin
          buf_msg_q[target_buf][entry]   <= take_msg[0];
          buf_hdr_q[target_buf][entry]   <= take_hdr[0];
          buf_dslot_q[target_buf][entry] <= take_dslot[0];
        end
        if (take_two && (ENTRY_W'(entry) == ENTRY_W'(base_count) + ENTRY_W'(1))) begin
          buf_msg_q[target_buf][entry]   <= take_msg[1];
          buf_hdr_q[target_buf][entry]   <= take_hdr[1];
          buf_dslot_q[target_buf][entry] <= take_dslot[1];
        end
      end
    end
  end

  // Register the plan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_empty_q <= 1'b0;
      plan_buf_q   <= 1'b0;
      plan_crd_q   <= '0;
      img_half0_q  <= 1'b0;
      img_half1_q  <= 1'b0;
    end else if (lsm_pk_flush) begin
      plan_empty_q <= 1'b0;
      plan_buf_q   <= 1'b0;
      plan_crd_q   <= '0;
      img_half0_q  <= 1'b0;
      img_half1_q  <= 1'b0;
    end else if (lsm_tx_adv) begin
      if (plan_cycle) begin
        plan_empty_q <= plan_empty;
        plan_buf_q   <= plan_buf;
        plan_crd_q   <= crd_pk_ret;
      end
      img_half0_q <= plan_cycle && plan_commit;
      img_half1_q <= img_half0_q;
    end
  end

  // Keep the straddling line once its own flit has gone
  always_ff @(posedge clk) begin
    if (lsm_tx_adv && img_half1_q && !plan_empty_q && (buf_carry_out_q[plan_buf_q] != '0)) begin
      carry_data_q <= buf_msg_q[plan_buf_q][buf_last_line_q[plan_buf_q]].data;
      carry_atag_q <= buf_msg_q[plan_buf_q][buf_last_line_q[plan_buf_q]].atag;
    end
  end

  // Build the half of the planned flit
  qd_txpk_img #(
      .ENTRIES(ENTRIES),
      .COUNT_W(COUNT_W),
      .HPOS_W (HPOS_W),
      .DSLOT_W(DSLOT_W),
      .CARRY_W(CARRY_W)
  ) u_img (
      .img_half1  (img_half1_q),
      .img_empty  (plan_empty_q),
      .ent_count  (buf_count_q[plan_buf_q]),
      .ent_msg    (buf_msg_q[plan_buf_q]),
      .ent_hdr    (buf_hdr_q[plan_buf_q]),
      .ent_dslot  (buf_dslot_q[plan_buf_q]),
      .carry_slots(buf_carry_in_q[plan_buf_q]),
      .carry_data (carry_data_q),
      .carry_atag (carry_atag_q),
      .img_crd    (plan_crd_q),
      .img_data   (img_data)
  );

  assign img_active = img_half0_q || img_half1_q;

  // Register the output half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_half1_q <= 1'b0;
    end else if (lsm_pk_flush) begin
      out_valid_q <= 1'b0;
      out_half1_q <= 1'b0;
    end else if (lsm_tx_adv) begin
      out_valid_q <= img_active;
      out_half1_q <= img_half1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lsm_tx_adv && img_active) begin
      out_data_q <= img_data;
    end
  end

  assign pk_rp_valid_s3 = out_valid_q;
  assign pk_rp_half1_s3 = out_half1_q;
  assign pk_rp_data_s3  = out_data_q;

endmodule
