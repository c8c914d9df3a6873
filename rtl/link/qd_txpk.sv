// Slot packer

module qd_txpk
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  lsm_tx_adv,
    input  logic                                  lsm_pk_flush,
    input  logic      [PROTOS-1:0][ WEIGHT_W-1:0] cfg_weight_proto,
    input  logic      [C_SRCS-1:0][ WEIGHT_W-1:0] cfg_weight_coh,
    input  logic      [  SRCS-1:0][FIT_VIEWS-1:0] src_pk_valid,
    input  qd_txfit_t [  SRCS-1:0][FIT_VIEWS-1:0] src_pk_fit,
    input  qd_txmsg_t [  SRCS-1:0][          1:0] src_pk_msg,
    output logic      [  SRCS-1:0][          1:0] pk_src_pop,
    input  logic      [ POOLS-1:0][  AVAIL_W-1:0] crd_pk_avail,
    output logic      [ POOLS-1:0][  DEBIT_W-1:0] pk_crd_debit,
    input  logic      [ POOLS-1:0][    RET_W-1:0] crd_pk_ret,
    input  logic                                  crd_pk_ret_pending,
    output logic                                  pk_crd_ret_taken,
    output logic      [ POOLS-1:0][   HELD_W-1:0] pk_crd_held,
    input  logic                                  rp_pk_plan_s1,
    input  logic                                  rp_pk_grant_s1,
    output logic                                  pk_rp_valid_s3,
    output logic                                  pk_rp_half1_s3,
    output logic      [HALF_W-1:0]                pk_rp_data_s3
);

  localparam int unsigned BUFS = 2;
  localparam int unsigned FRAME_HELD_W = HELD_W - 1;
  localparam int unsigned LANES = 2 * SRCS;
  localparam int unsigned PAIRS = SRCS / 2;
  localparam int unsigned SIZE_TERMS = PAIRS;
  localparam int unsigned TAKES = 9;
  localparam int unsigned SIZE_COPIES = 2;

  // Frames
  logic        [       BUFS-1:0][   ENTRIES-1:0]                               ent_ext;
  logic        [       BUFS-1:0][      SRCS-1:0][       CNT_W-1:0]             buf_count_q;
  logic        [       BUFS-1:0][   CARRY_W-1:0]                               buf_carry_in_q;
  logic        [       BUFS-1:0][   CARRY_W-1:0]                               buf_carry_out_q;

  // Open frame
  logic                                                                        open_buf_q;
  logic        [       SRCS-1:0][     CNT_W-1:0]                               open_count;
  logic        [       BUFS-1:0][      SRCS-1:0][       CNT_W-1:0]             frame_count;
  logic        [       SRCS-1:0][     CNT_W-1:0]                               count_base_q;
  (* keep *)logic        [       SRCS-1:0][           1:0]                               count_take_q;
  logic                                                                        count_buf_q;
  logic        [       SRCS-1:0][     CNT_W-1:0]                               count_pend;
  logic        [       SRCS-1:0][           2:0]                               count_one_q;
  logic        [       SRCS-1:0][           2:0]                               count_two_q;
  logic        [       SRCS-1:0]                                               open_room_one;
  logic        [       SRCS-1:0]                                               open_room_two;
  logic        [     LEFT_W-1:0]                                               open_room_sum;
  logic        [     LEFT_W-1:0]                                               open_room_carry;
  logic                                                                        open_over;
  logic        [     LEFT_W-1:0]                                               over_room_sum;
  logic        [     LEFT_W-1:0]                                               over_room_carry;
  logic        [     LEFT_W-1:0]                                               over_room_line;
  logic        [     LEFT_W-1:0]                                               over_room_flat;
  logic        [       SRCS-1:0][           1:0]                               over_fit_take;
  logic        [       SRCS-1:0]                                               over_request;
  logic        [       SRCS-1:0]                                               over_single;
  logic        [     USED_W-1:0]                                               bound_line_q;
  logic        [     USED_W-1:0]                                               bound_flat_q;
  logic        [SIZE_COPIES-1:0][SIZE_TERMS-1:0][      USED_W-1:0]             size_term;
  logic        [ SIZE_TERMS-1:0][     TAKES-1:0][      USED_W-1:0]             size_pick_d;
  (* keep *)logic        [SIZE_COPIES-1:0][SIZE_TERMS-1:0][       TAKES-1:0][USED_W-1:0] size_pick_q;
  (* keep *)logic        [SIZE_COPIES-1:0][      SRCS-1:0][             1:0]             size_take_q;
  logic                                                                        open_line_q;
  logic                                                                        open_busy_q;
  logic                                                                        took_line;
  logic                                                                        took_any;
  logic        [       SRCS-1:0][           1:0]                               count_line_q;
  logic                                                                        open_busy;
  logic        [     USED_W-1:0]                                               open_used;
  logic        [SIZE_COPIES-1:0][    USED_W-1:0]                               size_sum;
  logic        [SIZE_COPIES-1:0][    USED_W-1:0]                               size_carry;
  logic        [     LEFT_W-1:0]                                               open_room_line;
  logic        [     LEFT_W-1:0]                                               open_room_flat;
  logic                                                                        open_line;
  logic        [      POOLS-1:0][  TAKE_MAX-1:0]                               crd_avail;
  logic        [      POOLS-1:0][   AVAIL_W-1:0]                               unused_avail;

  // Lines on their way into the frame
  logic        [       BUFS-1:0][LINE_CNT_W-1:0]                               frame_lines;
  logic        [      LANES-1:0][    LINE_W-1:0]                               lane_data;
  logic        [      LANES-1:0][    ATAG_W-1:0]                               lane_atag;
  logic        [      LANES-1:0][     KEY_W-1:0]                               lane_key;
  logic                                                                        clear_valid;
  logic                                                                        clear_buf;
  logic        [       BUFS-1:0][     LINES-1:0][      LINE_W-1:0]             line_data;
  logic        [       BUFS-1:0][     LINES-1:0][      ATAG_W-1:0]             line_atag;
  logic        [       BUFS-1:0][     LINES-1:0][       KEY_W-1:0]             line_key;

  // Plan and image stages
  logic                                                                        plan_empty_q;
  logic                                                                        plan_buf_q;
  logic        [      POOLS-1:0][     RET_W-1:0]                               plan_crd_q;
  qd_pk_sel_t  [      SLOTS-1:0]                                               plan_sel_q;
  logic        [      SLOTS-1:0]                                               plan_map_q;
  logic                                                                        img_half0_q;
  logic                                                                        img_half1_q;
  logic        [     LINE_W-1:0]                                               carry_data_q;
  logic        [     ATAG_W-1:0]                                               carry_atag_q;
  logic                                                                        out_valid_q;
  logic                                                                        out_half1_q;
  logic        [     HALF_W-1:0]                                               out_data_q;

  // Take stage
  logic                                                                        plan_cycle;
  logic                                                                        take_enable;
  logic                                                                        plan_take;
  logic                                                                        close_open;
  logic                                                                        take_single;
  logic                                                                        target_buf;
  logic        [    CARRY_W-1:0]                                               open_carry;
  logic        [       SRCS-1:0][     CNT_W-1:0]                               base_count;
  logic        [ LINE_CNT_W-1:0]                                               base_lines;

  logic        [       SRCS-1:0][           1:0]                               src_line;
  logic        [       SRCS-1:0][           1:0]                               src_ext;
  logic        [       SRCS-1:0]                                               src_request;
  logic        [       SRCS-1:0]                                               plan_request;
  logic        [       SRCS-1:0]                                               plan_single;
  logic        [       SRCS-1:0]                                               open_single;
  logic                                                                        unused_single;
  logic        [       SRCS-1:0][      SRCS-1:0]                               src_before;
  logic        [       SRCS-1:0]                                               src_spent;
  logic        [       SRCS-1:0]                                               head_line;
  logic        [       SRCS-1:0][           1:0]                               open_fit_take;
  logic        [       SRCS-1:0][           1:0]                               plan_fit_take;
  logic        [       SRCS-1:0][           1:0]                               take;
  logic        [       SRCS-1:0][    COST_W-1:0]                               take_cost_one;
  logic        [       SRCS-1:0][    COST_W-1:0]                               take_cost_two;
  logic                                                                        single_any;
  logic        [      LANES-1:0]                                               lane_line;
  logic        [       SRCS-1:0][   DEBIT_W-1:0]                               src_lines;
  logic        [      POOLS-1:0][   DEBIT_W-1:0]                               take_debit;
  logic        [       SRCS-1:0][           1:0]                               pop_q;
  (* keep *)logic        [       SRCS-1:0][           1:0]                               head_pop_q;
  logic        [       SRCS-1:0][ FIT_VIEWS-1:0]                               fit_line;
  logic        [       SRCS-1:0][ FIT_VIEWS-1:0]                               fit_ext;
  logic        [       SRCS-1:0][           1:0][      COST_W-1:0]             head_cost;

  logic        [       SRCS-1:0][   ENTRIES-1:0][      SLOT_W-1:0]             view_head;
  logic        [    ENTRIES-1:0][    MASK_W-1:0]                               view_mask;
  logic        [      LINES-1:0][    LINE_W-1:0]                               view_data;
  logic        [      LINES-1:0][    ATAG_W-1:0]                               view_atag;
  logic        [      POOLS-1:0][   DEBIT_W-1:0]                               debit_q;
  (* keep *)logic        [      POOLS-1:0][    TAKE_MAX:0]                               held_pick_q;

  logic                                                                        plan_commit;
  logic                                                                        plan_empty;
  logic                                                                        fast_close;
  logic        [            1:0][     POOLS-1:0][FRAME_HELD_W-1:0]             held_d;
  logic        [            1:0][     POOLS-1:0][FRAME_HELD_W-1:0]             held_q;
  logic        [      POOLS-1:0][    TAKE_MAX:0][      HELD_W-1:0]             held_next;
  logic        [      POOLS-1:0][    TAKE_MAX:0][      HELD_W-1:0]             held_out_q;
  logic                                                                        late_buf_q;
  logic                                                                        late_held_q;
  qd_pk_base_t [       BUFS-1:0]                                               buf_base;
  qd_pk_base_t                                                                 plan_base_q;
  logic                                                                        plan_fast_q;
  qd_pk_sel_t  [      SLOTS-1:0]                                               slot_sel;
  logic        [      SLOTS-1:0]                                               slot_map;
  logic        [ LINE_IDX_W-1:0]                                               slot_last;
  qd_pk_sel_t  [      SLOTS-1:0]                                               img_sel;
  logic        [      SLOTS-1:0]                                               img_map;
  qd_pk_sel_t  [      SLOTS-1:0]                                               fast_sel;
  logic        [      SLOTS-1:0]                                               fast_map;

  logic        [     HALF_W-1:0]                                               img_data;
  logic                                                                        img_active;

  assign plan_cycle  = lsm_tx_adv && rp_pk_plan_s1 && !lsm_pk_flush;
  assign take_enable = lsm_tx_adv && !lsm_pk_flush;

  // Keep the room left before the last take, which bounds the room from above and is known early
  function automatic logic [USED_W-1:0] room_of(logic [USED_W-1:0] limit, logic [USED_W-1:0] used);
    return (used > limit) ? '0 : limit - used;
  endfunction

  // Add three terms without carrying
  function automatic logic [1:0][USED_W-1:0] compress(logic [USED_W-1:0] first, logic [USED_W-1:0] second,
                                                      logic [USED_W-1:0] third);
    compress[0] = first ^ second ^ third;
    compress[1] = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Sum both copies of the size terms. The open fit reads the first, and the fit behind a straddle and the
  // size read the second, which halves the load of each term.
  always_comb begin
    for (int unsigned copy = 0; copy < SIZE_COPIES; copy++) begin
      logic [1:0][USED_W-1:0] level1;
      logic [1:0][USED_W-1:0] level2;

      level1           = compress(size_term[copy][0], size_term[copy][1], size_term[copy][2]);
      level2           = compress(level1[0], level1[1], size_term[copy][3]);
      size_sum[copy]   = level2[0];
      size_carry[copy] = level2[1];
    end
    open_used = size_sum[1] + size_carry[1];
  end

  // Find what the last take added to the open frame
  always_comb begin
    logic pending;

    pending   = count_buf_q == open_buf_q;
    took_any  = 1'b0;
    took_line = 1'b0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      took_any = took_any || (pending && count_take_q[source][0]);
      took_line = took_line || (pending && (count_take_q[source][1] ? count_line_q[source][1] :
          (count_take_q[source][0] && count_line_q[source][0])));
    end
  end

  assign open_line  = open_line_q || took_line;
  assign open_busy  = open_busy_q || took_any;
  assign open_carry = carry_of(open_used);

  // Give the fits the rooms of the open frame and of a new frame as a base and two terms of the size, which
  // they add to the sums ahead. A new frame starts with the data slots that the open one leaves over, twice
  // their number being the size less a flit, rounded up to even. Whether the open frame is over a flit is
  // known only after its size is carried, so a new frame is fitted both ways and that flag only selects.
  always_comb begin
    logic [LEFT_W-1:0] parity;

    parity          = LEFT_W'(size_sum[1][0]);
    open_over       = open_used > FLIT_HALVES;
    open_room_sum   = LEFT_W'(size_sum[0]);
    open_room_carry = LEFT_W'(size_carry[0]);
    over_room_sum   = LEFT_W'(size_sum[1]);
    over_room_carry = LEFT_W'(size_carry[1]);
    open_room_line  = LEFT_W'(STRADDLE_HALVES);
    open_room_flat  = open_line ? LEFT_W'(STRADDLE_HALVES) : LEFT_W'(FLIT_HALVES);
    over_room_line  = LEFT_W'(STRADDLE_HALVES) + LEFT_W'(FLIT_HALVES) - parity;
    over_room_flat  = LEFT_W'(FLIT_HALVES) + LEFT_W'(FLIT_HALVES) - parity;
  end

  // Tell the open fit which sources have room for one and two more entries, from flags registered for every
  // take the last cycle could make. A frame that the fast path sent is not the open one.
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      logic pending;

      pending = count_buf_q == open_buf_q;
      open_room_one[source] = !pending || (count_take_q[source][1] ? count_one_q[source][2] :
          (count_take_q[source][0] ? count_one_q[source][1] : count_one_q[source][0]));
      open_room_two[source] = !pending || (count_take_q[source][1] ? count_two_q[source][2] :
          (count_take_q[source][0] ? count_two_q[source][1] : count_two_q[source][0]));
    end
  end

  // Choose the frame the take goes into. The take is fitted into the open frame and into a new frame, and the
  // flit phase selects between them late. The advance and the flush also arrive late and
  // gate only the take, because no state moves without them. Without a grant the open frame stays open and
  // keeps filling, so a flit that waits out a replay or a retrain leaves full.
  assign plan_take   = rp_pk_plan_s1 && rp_pk_grant_s1;
  assign close_open  = plan_take && open_busy;
  assign take_single = plan_take && !open_busy;
  assign target_buf  = close_open ? !open_buf_q : open_buf_q;
  assign base_lines  = close_open ? '0 : frame_lines[open_buf_q];

  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      base_count[source] = close_open ? '0 : open_count[source];
    end
  end

  // Split the fit fields of every entry shown
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned view = 0; view < FIT_VIEWS; view++) begin
        fit_line[source][view] = src_pk_fit[source][view].line && SRC_LINE[source];
        fit_ext[source][view]  = src_pk_fit[source][view].ext;
      end
    end
  end

  // Pick each source's heads among its four oldest entries for the debit, the lines and the layout. The
  // sources have not yet applied the last pop, so after a pop of n lanes the heads are entries n and n + 1.
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        qd_txfit_t fit;

        if (head_pop_q[source][1]) begin
          fit = src_pk_fit[source][lane+2];
        end else if (head_pop_q[source][0]) begin
          fit = src_pk_fit[source][lane+1];
        end else begin
          fit = src_pk_fit[source][lane];
        end
        src_line[source][lane] = fit.line && SRC_LINE[source];
        src_ext[source][lane] = fit.ext;
        head_cost[source][lane] = msg_cost(SRC_FULL[source], src_line[source][lane], fit.ext && (source == SRC_MASKED));
      end
    end
  end

  // Show the arbiter which heads carry a line, and what one and two heads cost
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      head_line[source] = src_line[source][0];
      take_cost_one[source] = head_cost[source][0];
      take_cost_two[source] = head_cost[source][0] + head_cost[source][1];
    end
  end

  // Read the flags of one and two credits. A source gives two messages a take at most, so the flags of three
  // and four credits are not needed.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      crd_avail[pool] = crd_pk_avail[pool][TAKE_MAX-1:0];
    end
  end

  assign unused_avail = crd_pk_avail;

  // Arbitrate and fit
  qd_txpk_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .lsm_tx_adv      (lsm_tx_adv),
      .lsm_pk_flush    (lsm_pk_flush),
      .cfg_weight_proto(cfg_weight_proto),
      .cfg_weight_coh  (cfg_weight_coh),
      .src_request     (src_request),
      .src_taken       (take),
      .src_cost_one    (take_cost_one),
      .src_cost_two    (take_cost_two),
      .src_line        (head_line),
      .src_before      (src_before),
      .src_spent       (src_spent)
  );

  qd_txpk_fit u_fit_open (
      .src_valid      (src_pk_valid),
      .src_line       (fit_line),
      .src_ext        (fit_ext),
      .src_pop        (head_pop_q),
      .crd_avail      (crd_avail),
      .count_room_one (open_room_one),
      .count_room_two (open_room_two),
      .room_line      (open_room_line),
      .room_flat      (open_room_flat),
      .room_sum       (open_room_sum),
      .room_carry     (open_room_carry),
      .bound_line_room(bound_line_q),
      .bound_flat_room(bound_flat_q),
      .base_line      (open_line),
      .base_single    (1'b0),
      .src_hold       ('0),
      .src_before     (src_before),
      .src_request    (src_request),
      .src_single     (open_single),
      .src_take       (open_fit_take)
  );

  // Fit a new frame, which starts with the data slots the open one leaves over, or one lone message
  qd_txpk_fit u_fit_plan (
      .src_valid      (src_pk_valid),
      .src_line       (fit_line),
      .src_ext        (fit_ext),
      .src_pop        (head_pop_q),
      .crd_avail      (crd_avail),
      .count_room_one ('1),
      .count_room_two ('1),
      .room_line      (LEFT_W'(STRADDLE_HALVES)),
      .room_flat      (LEFT_W'(FLIT_HALVES)),
      .room_sum       ('0),
      .room_carry     ('0),
      .bound_line_room(STRADDLE_HALVES),
      .bound_flat_room(FLIT_HALVES),
      .base_line      (1'b0),
      .base_single    (!open_busy),
      .src_hold       (src_spent),
      .src_before     (src_before),
      .src_request    (plan_request),
      .src_single     (plan_single),
      .src_take       (plan_fit_take)
  );

  qd_txpk_fit u_fit_over (
      .src_valid      (src_pk_valid),
      .src_line       (fit_line),
      .src_ext        (fit_ext),
      .src_pop        (head_pop_q),
      .crd_avail      (crd_avail),
      .count_room_one ('1),
      .count_room_two ('1),
      .room_line      (over_room_line),
      .room_flat      (over_room_flat),
      .room_sum       (over_room_sum),
      .room_carry     (over_room_carry),
      .bound_line_room(STRADDLE_HALVES),
      .bound_flat_room(FLIT_HALVES),
      .base_line      (1'b0),
      .base_single    (!open_busy),
      .src_hold       (src_spent),
      .src_before     (src_before),
      .src_request    (over_request),
      .src_single     (over_single),
      .src_take       (over_fit_take)
  );

  // Tie off the lone requesters and requests that the plan fit gives already
  assign unused_single = ^{open_single, over_single, over_request};

  // Take only in an advancing cycle
  always_comb begin
    take = '0;
    if (take_enable && plan_take && open_over) begin
      take = over_fit_take;
    end else if (take_enable && plan_take) begin
      take = plan_fit_take;
    end else if (take_enable) begin
      take = open_fit_take;
    end
  end


  assign single_any = |plan_request;

  // Keep the size as the running size with the first pair's take and the takes of the other three pairs of
  // sources. Each pair's sum is prepared for every take the pair can make and registered with a copy of the
  // take, which selects one in the next cycle, so no logic stands between the take and these registers.
  always_comb begin
    logic [USED_W-1:0] base_next;

    base_next = close_open ? USED_W'({open_carry, 1'b0}) : open_used;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      logic [2:0][USED_W-1:0] first_cost;
      logic [2:0][USED_W-1:0] second_cost;

      first_cost[0]  = '0;
      first_cost[1]  = USED_W'(head_cost[2*pair][0]);
      first_cost[2]  = USED_W'(head_cost[2*pair][0]) + USED_W'(head_cost[2*pair][1]);
      second_cost[0] = '0;
      second_cost[1] = USED_W'(head_cost[2*pair+1][0]);
      second_cost[2] = USED_W'(head_cost[2*pair+1][0]) + USED_W'(head_cost[2*pair+1][1]);
      for (int unsigned first = 0; first < 3; first++) begin
        for (int unsigned second = 0; second < 3; second++) begin
          size_pick_d[pair][3*first+second] = first_cost[first] + second_cost[second] + ((pair == 0) ? base_next : '0);
        end
      end
    end
  end

  // Select each pair's term by the registered take
  always_comb begin
    for (int unsigned copy = 0; copy < SIZE_COPIES; copy++) begin
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        logic [1:0] first;
        logic [1:0] second;

        first = size_take_q[copy][2*pair];
        second = size_take_q[copy][2*pair+1];
        size_term[copy][pair] = '0;
        for (int unsigned take_first = 0; take_first < 3; take_first++) begin
          for (int unsigned take_second = 0; take_second < 3; take_second++) begin
            if ((32'(first[0]) + 32'(first[1]) == take_first) && (32'(second[0]) + 32'(second[1]) == take_second)) begin
              size_term[copy][pair] |= size_pick_q[copy][pair][3*take_first+take_second];
            end
          end
        end
      end
    end
  end

  // Count each source's entries in the open frame from the count before the last take and a copy of that take.
  // The count of the frame that the last take went into is pending in the same way.
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      count_pend[source] = count_base_q[source] + CNT_W'(count_take_q[source][0]) + CNT_W'(count_take_q[source][1]);
    end
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      frame_count[frame] = (count_buf_q == 1'(frame)) ? count_pend : buf_count_q[frame];
    end
    open_count = frame_count[open_buf_q];
  end

  // Mark the lines taken
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_line[lane] = take[lane/2][lane%2] && src_line[lane/2][lane%2];
    end
  end

  // Count the lines of both heads ahead of the take
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      src_lines[source] = DEBIT_W'(src_line[source][0]) + DEBIT_W'(src_line[source][1]);
    end
  end

  // Debit what was taken. Lane 1 is never taken without lane 0, so a taken lane 1 means two.
  always_comb begin
    take_debit = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      take_debit[SRC_POOL[source]] = take[source][1] ? DEBIT_W'(2) : DEBIT_W'(take[source][0]);
      if (SRC_WD[source]) begin
        take_debit[src_line_pool(source)] = take[source][1] ? src_lines[source] :
            DEBIT_W'(take[source][0] && src_line[source][0]);
      end
    end
  end

  // Pop and debit from registers in the cycle after the take. A take before a flush still reaches the
  // sources and the credit unit, as every take outside an advancing cycle is empty. The fit picks its heads
  // by a copy of the pop, so the port flop drives nothing else.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q       <= '0;
      head_pop_q  <= '0;
      debit_q     <= '0;
      held_pick_q <= '0;
    end else begin
      pop_q      <= take;
      head_pop_q <= take;
      debit_q    <= take_debit;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        for (int unsigned debit = 0; debit <= TAKE_MAX; debit++) begin
          held_pick_q[pool][debit] <= take_debit[pool] == DEBIT_W'(debit);
        end
      end
    end
  end

  assign pk_src_pop = pop_q;
  assign pk_crd_debit = debit_q;

  // Commit a plan. A granted plan cycle sends the open frame, which it closes, else the one message this take
  // puts into an empty frame, else a flit with credit returns only.
  assign fast_close = plan_cycle && take_single && single_any;
  assign plan_commit = plan_cycle && rp_pk_grant_s1 && (open_busy || single_any || crd_pk_ret_pending);
  assign plan_empty = !(open_busy || single_any);
  assign pk_crd_ret_taken = plan_commit;

  // Count what each frame has debited and not yet sent. A retrain can leave such messages in the frames while
  // the credit unit loads the peer's CRD_INIT, which counts their entries as free, so the load takes them off.
  // The registered debit is added to its frame in the next cycle, and a frame sent in that cycle drops it with
  // the rest of its count.
  always_comb begin
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      held_d[frame] = held_q[frame];
      if (late_held_q && (late_buf_q == 1'(frame))) begin
        for (int unsigned pool = 0; pool < POOLS; pool++) begin
          held_d[frame][pool] = held_d[frame][pool] + FRAME_HELD_W'(debit_q[pool]);
        end
      end
      if (plan_cycle && close_open && (open_buf_q == 1'(frame))) begin
        held_d[frame] = '0;
      end
    end
  end

  // Report the held messages with the debit in pk_crd_debit, which reaches a frame count only in the cycle
  // after. The frames' counts are registered plus each debit a pool can take, and a one-hot copy of the debit
  // register selects among them, so the take never reaches these counts and the port is one gate after flops.
  // A take that the idle fast path sends at once is never held.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      logic [HELD_W-1:0] frames;
      frames = HELD_W'(held_d[0][pool]) + HELD_W'(held_d[1][pool]);
      for (int unsigned debit = 0; debit <= TAKE_MAX; debit++) begin
        held_next[pool][debit] = (plan_cycle && take_single) ? frames : frames + HELD_W'(debit);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      held_out_q  <= '0;
      late_buf_q  <= 1'b0;
      late_held_q <= 1'b0;
    end else if (lsm_pk_flush) begin
      held_q      <= '0;
      held_out_q  <= '0;
      late_buf_q  <= 1'b0;
      late_held_q <= 1'b0;
    end else begin
      held_q      <= held_d;
      held_out_q  <= held_next;
      late_buf_q  <= target_buf;
      late_held_q <= !fast_close;
    end
  end

  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      pk_crd_held[pool] = '0;
      for (int unsigned debit = 0; debit <= TAKE_MAX; debit++) begin
        pk_crd_held[pool] |= held_pick_q[pool][debit] ? held_out_q[pool][debit] : '0;
      end
    end
  end

  // Update the frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_buf_q      <= 1'b0;
      size_pick_q     <= '0;
      size_take_q     <= '0;
      bound_line_q    <= STRADDLE_HALVES;
      bound_flat_q    <= FLIT_HALVES;
      open_line_q     <= 1'b0;
      open_busy_q     <= 1'b0;
      buf_count_q     <= '0;
      count_base_q    <= '0;
      count_take_q    <= '0;
      count_one_q     <= '1;
      count_two_q     <= '1;
      count_line_q    <= '0;
      count_buf_q     <= 1'b0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
    end else if (lsm_pk_flush) begin
      open_buf_q      <= 1'b0;
      size_pick_q     <= '0;
      size_take_q     <= '0;
      bound_line_q    <= STRADDLE_HALVES;
      bound_flat_q    <= FLIT_HALVES;
      open_line_q     <= 1'b0;
      open_busy_q     <= 1'b0;
      buf_count_q     <= '0;
      count_base_q    <= '0;
      count_take_q    <= '0;
      count_one_q     <= '1;
      count_two_q     <= '1;
      count_line_q    <= '0;
      count_buf_q     <= 1'b0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
    end else if (lsm_tx_adv) begin
      if (fast_close) begin
        // The frame goes out with only this message, which never straddles from an empty frame
        open_buf_q                  <= !open_buf_q;
        size_pick_q                 <= '0;
        size_take_q                 <= '0;
        bound_line_q                <= STRADDLE_HALVES;
        bound_flat_q                <= FLIT_HALVES;
        open_line_q                 <= 1'b0;
        open_busy_q                 <= 1'b0;
        buf_count_q[count_buf_q]    <= count_pend;
        buf_count_q[!open_buf_q]    <= '0;
        count_buf_q                 <= open_buf_q;
        count_base_q                <= '0;
        count_take_q                <= take;
        count_one_q                 <= '1;
        count_two_q                 <= '1;
        count_line_q                <= '0;
        buf_carry_out_q[open_buf_q] <= '0;
        buf_carry_in_q[!open_buf_q] <= '0;
      end else begin
        if (close_open) begin
          open_buf_q                  <= !open_buf_q;
          open_busy_q                 <= open_carry != '0;
          bound_line_q                <= room_of(STRADDLE_HALVES, USED_W'({open_carry, 1'b0}));
          bound_flat_q                <= room_of(FLIT_HALVES, USED_W'({open_carry, 1'b0}));
          open_line_q                 <= 1'b0;
          buf_carry_out_q[open_buf_q] <= open_carry;
          buf_carry_in_q[target_buf]  <= open_carry;
        end else begin
          open_busy_q  <= open_busy;
          bound_line_q <= room_of(STRADDLE_HALVES, open_used);
          bound_flat_q <= room_of(FLIT_HALVES, open_used);
          open_line_q  <= open_line;
        end
        size_pick_q              <= {SIZE_COPIES{size_pick_d}};
        size_take_q              <= {SIZE_COPIES{take}};
        buf_count_q[count_buf_q] <= count_pend;
        count_buf_q              <= target_buf;
        count_base_q             <= base_count;
        count_take_q             <= take;
        for (int unsigned source = 0; source < SRCS; source++) begin
          count_line_q[source] <= {src_line[source][0] || src_line[source][1], src_line[source][0]};
          for (int unsigned taken = 0; taken < 3; taken++) begin
            count_one_q[source][taken] <= base_count[source] + CNT_W'(taken) < CNT_W'(ENTRIES);
            count_two_q[source][taken] <= base_count[source] + CNT_W'(taken) < CNT_W'(ENTRIES - 1);
          end
        end
      end
    end
  end

  // Keep the heads and masks of both frames
  qd_txpk_ent u_ent (
      .clk       (clk),
      .rst_n     (rst_n),
      .lsm_tx_adv(lsm_tx_adv),
      .take      (take),
      .take_fast (fast_close),
      .base_count(base_count),
      .target_buf(target_buf),
      .head_ext  (src_ext[SRC_MASKED]),
      .src_pk_msg(src_pk_msg),
      .plan_buf  (plan_buf_q),
      .line_data (line_data),
      .line_atag (line_atag),
      .ent_ext   (ent_ext),
      .view_head (view_head),
      .view_mask (view_mask),
      .view_data (view_data),
      .view_atag (view_atag)
  );

  // Stage the lines and keep them in the frames. The payload lanes carry the last take's lines.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_data[lane] = src_pk_msg[lane/2][lane%2].data;
      lane_atag[lane] = src_pk_msg[lane/2][lane%2].atag;
      lane_key[lane]  = {src_rank(lane / 2), ENT_W'(base_count[lane/2] + CNT_W'(lane % 2))};
    end
  end

  assign clear_valid = fast_close || close_open;
  assign clear_buf   = fast_close ? !open_buf_q : target_buf;

  qd_txpk_line u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .lsm_tx_adv  (lsm_tx_adv),
      .lsm_pk_flush(lsm_pk_flush),
      .lane_data   (lane_data),
      .lane_atag   (lane_atag),
      .lane_key    (lane_key),
      .lane_line   (lane_line),
      .take_base   (base_lines),
      .take_buf    (target_buf),
      .clear_valid (clear_valid),
      .clear_buf   (clear_buf),
      .frame_lines (frame_lines),
      .line_data   (line_data),
      .line_atag   (line_atag),
      .line_key    (line_key)
  );

  // Lay out both frames and choose the one being planned late. The plan registers where each run starts,
  // and the slots are decoded from it in the next cycle.
  for (genvar frame = 0; frame < BUFS; frame++) begin : g_plan
    qd_txpk_plan u_plan (
        .frame_count(frame_count[frame]),
        .frame_ext  (ent_ext[frame]),
        .frame_carry(buf_carry_in_q[frame]),
        .frame_lines(frame_lines[frame]),
        .frame_key  (line_key[frame]),
        .plan_base  (buf_base[frame])
    );
  end

  // Lay out a lone message at slot 0, its mask in slot 1 and its line after both. The layout is only used
  // when the take puts one message into an empty frame, so it is decoded from the first requester rather
  // than from the take, which keeps it off the fit's adders.
  always_comb begin
    fast_sel = '0;
    fast_map = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      logic                  ext;
      logic [SLOT_IDX_W-1:0] data_slot;

      ext = (source == SRC_MASKED) && src_ext[source][0];
      data_slot = ext ? SLOT_IDX_W'(2) : SLOT_IDX_W'(1);
      if (plan_single[source]) begin
        fast_sel[0].kind = SRC_FULL[source] ? SEL_FULL : SEL_HALF;
        fast_sel[0].src  = SRC_W'(source);
        if (ext) begin
          fast_sel[1].kind = SEL_MASK;
        end
        for (int unsigned granule = 0; granule < LINE_SLOTS; granule++) begin
          if (src_line[source][0]) begin
            fast_sel[data_slot+SLOT_IDX_W'(granule)].kind = SEL_LINE;
            fast_sel[data_slot+SLOT_IDX_W'(granule)].gran = GRAN_W'(granule);
            fast_map[data_slot+SLOT_IDX_W'(granule)] = 1'b1;
          end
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
      plan_sel_q   <= '0;
      plan_map_q   <= '0;
      plan_base_q  <= '0;
      plan_fast_q  <= 1'b0;
      img_half0_q  <= 1'b0;
      img_half1_q  <= 1'b0;
    end else if (lsm_pk_flush) begin
      plan_empty_q <= 1'b0;
      plan_buf_q   <= 1'b0;
      plan_crd_q   <= '0;
      plan_sel_q   <= '0;
      plan_map_q   <= '0;
      plan_base_q  <= '0;
      plan_fast_q  <= 1'b0;
      img_half0_q  <= 1'b0;
      img_half1_q  <= 1'b0;
    end else if (lsm_tx_adv) begin
      if (plan_cycle) begin
        plan_empty_q <= plan_empty;
        plan_buf_q   <= open_buf_q;
        plan_crd_q   <= crd_pk_ret;
        plan_sel_q   <= fast_sel;
        plan_map_q   <= fast_map;
        plan_base_q  <= buf_base[open_buf_q];
        plan_fast_q  <= fast_close;
      end
      img_half0_q <= plan_cycle && plan_commit;
      img_half1_q <= img_half0_q;
    end
  end

  // Keep the straddling line once its own flit has gone
  always_ff @(posedge clk) begin
    if (lsm_tx_adv && img_half1_q && !plan_empty_q && (buf_carry_out_q[plan_buf_q] != '0)) begin
      carry_data_q <= line_data[plan_buf_q][slot_last];
      carry_atag_q <= line_atag[plan_buf_q][slot_last];
    end
  end

  // Decode the slots of the planned frame
  qd_txpk_slot u_slot (
      .base     (plan_base_q),
      .slot_sel (slot_sel),
      .slot_map (slot_map),
      .slot_last(slot_last)
  );

  assign img_sel = plan_fast_q ? plan_sel_q : slot_sel;
  assign img_map = plan_fast_q ? plan_map_q : slot_map;

  // Build the half of the planned flit
  qd_txpk_img u_img (
      .img_half1 (img_half1_q),
      .img_empty (plan_empty_q),
      .img_sel   (img_sel),
      .img_map   (img_map),
      .ent_head  (view_head),
      .ent_mask  (view_mask),
      .line_data (view_data),
      .line_atag (view_atag),
      .carry_data(carry_data_q),
      .carry_atag(carry_atag_q),
      .img_crd   (plan_crd_q),
      .img_data  (img_data)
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
