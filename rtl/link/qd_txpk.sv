// Slot packer

module qd_txpk
  import qd_pkg::*;
  import qd_txpk_pkg::*;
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
    input  logic      [ POOLS-1:0][ AVAIL_W-1:0] crd_pk_avail,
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

  // A flit is built in one of two frames. Every cycle each source whose heads fit is taken into the open
  // frame, which only counts the half-slots it uses. A plan cycle closes the open frame and lays out its
  // slots from the registered counts, so the slot positions never wait for the take. Lines are staged for a
  // cycle before they are written into the frame, so their write enables never wait for the take either.
  // The pops and debits leave from registers a cycle after the take, and the heads and credit flags of
  // that cycle already show it, because the sources and the credit unit select their prepared state by them.
  localparam int unsigned BUFS = 2;
  localparam int unsigned FRAME_HELD_W = HELD_W - 1;
  localparam int unsigned LANES = 2 * SRCS;

  // Frames
  logic        [      BUFS-1:0][      SRCS-1:0][     ENTRIES-1:0][SLOT_W-1:0] ent_head_q;
  logic        [      BUFS-1:0][   ENTRIES-1:0][      MASK_W-1:0]             ent_mask_q;
  logic        [      BUFS-1:0][   ENTRIES-1:0]                               ent_ext_q;
  logic        [      BUFS-1:0][      SRCS-1:0][       CNT_W-1:0]             buf_count_q;
  logic        [      BUFS-1:0][   CARRY_W-1:0]                               buf_carry_in_q;
  logic        [      BUFS-1:0][   CARRY_W-1:0]                               buf_carry_out_q;

  // Open frame, whose size is kept as a base and each source's last take. Its counts are also kept apart from
  // the frame it is in, so that the take never waits for the frame select.
  logic                                                                       open_buf_q;
  logic        [      SRCS-1:0][     CNT_W-1:0]                               open_count_q;
  logic        [    USED_W-1:0]                                               used_base_q;
  logic        [    USED_W-1:0]                                               bound_line_q;
  logic        [    USED_W-1:0]                                               bound_flat_q;
  logic        [      SRCS-1:0][    COST_W-1:0]                               used_take_q;
  logic                                                                       open_line_q;
  logic                                                                       open_busy_q;
  logic        [    USED_W-1:0]                                               open_used;
  logic        [    USED_W-1:0]                                               size_sum;
  logic        [    USED_W-1:0]                                               size_carry;
  logic                                                                       open_over;
  logic        [     COSTS-1:0][    LEFT_W-1:0]                               open_left_line;
  logic        [     COSTS-1:0][    LEFT_W-1:0]                               open_left_flat;
  logic        [     COSTS-1:0][    LEFT_W-1:0]                               plan_left_line;
  logic        [     COSTS-1:0][    LEFT_W-1:0]                               plan_left_flat;
  logic                                                                       open_line;
  logic        [     POOLS-1:0][  TAKE_MAX-1:0]                               crd_avail;
  logic        [     POOLS-1:0][   AVAIL_W-1:0]                               unused_avail;

  // Lines on their way into the frame
  logic        [      BUFS-1:0][LINE_CNT_W-1:0]                               frame_lines;
  logic        [     LANES-1:0][    LINE_W-1:0]                               lane_data;
  logic        [     LANES-1:0][    ATAG_W-1:0]                               lane_atag;
  logic        [     LANES-1:0][     KEY_W-1:0]                               lane_key;
  logic                                                                       clear_valid;
  logic                                                                       clear_buf;
  logic        [      BUFS-1:0][     LINES-1:0][      LINE_W-1:0]             line_data;
  logic        [      BUFS-1:0][     LINES-1:0][      ATAG_W-1:0]             line_atag;
  logic        [      BUFS-1:0][     LINES-1:0][       KEY_W-1:0]             line_key;

  // Plan and image stages
  logic                                                                       plan_empty_q;
  logic                                                                       plan_buf_q;
  logic        [     POOLS-1:0][     RET_W-1:0]                               plan_crd_q;
  qd_pk_sel_t  [     SLOTS-1:0]                                               plan_sel_q;
  logic        [     SLOTS-1:0]                                               plan_map_q;
  logic                                                                       img_half0_q;
  logic                                                                       img_half1_q;
  logic        [    LINE_W-1:0]                                               carry_data_q;
  logic        [    ATAG_W-1:0]                                               carry_atag_q;
  logic                                                                       out_valid_q;
  logic                                                                       out_half1_q;
  logic        [    HALF_W-1:0]                                               out_data_q;

  // Take stage
  logic                                                                       plan_cycle;
  logic                                                                       take_enable;
  logic                                                                       plan_take;
  logic                                                                       close_open;
  logic                                                                       take_single;
  logic                                                                       target_buf;
  logic        [   CARRY_W-1:0]                                               open_carry;
  logic        [      SRCS-1:0][     CNT_W-1:0]                               base_count;
  logic        [LINE_CNT_W-1:0]                                               base_lines;

  logic        [      SRCS-1:0][           1:0]                               src_line;
  logic        [      SRCS-1:0][           1:0]                               src_ext;
  logic        [      SRCS-1:0]                                               src_request;
  logic        [      SRCS-1:0]                                               plan_request;
  logic        [      SRCS-1:0]                                               plan_single;
  logic        [      SRCS-1:0]                                               open_single;
  logic                                                                       unused_single;
  logic        [      SRCS-1:0][      SRCS-1:0]                               src_before;
  logic        [      SRCS-1:0]                                               src_spent;
  logic        [      SRCS-1:0]                                               head_line;
  logic        [      SRCS-1:0][           1:0]                               open_fit_take;
  logic        [      SRCS-1:0][    COST_W-1:0]                               open_fit_cost;
  logic        [      SRCS-1:0]                                               open_fit_line;
  logic        [      SRCS-1:0][           1:0]                               plan_fit_take;
  logic        [      SRCS-1:0][    COST_W-1:0]                               plan_fit_cost;
  logic        [      SRCS-1:0]                                               plan_fit_line;
  logic        [      SRCS-1:0][           1:0]                               take;
  logic        [      SRCS-1:0][    COST_W-1:0]                               take_cost;
  logic        [      SRCS-1:0]                                               take_line;
  logic                                                                       take_any;
  logic                                                                       single_any;
  logic        [      SRCS-1:0][     CNT_W-1:0]                               take_count;
  logic        [     LANES-1:0]                                               lane_line;
  logic        [      SRCS-1:0][   DEBIT_W-1:0]                               src_lines;
  logic        [     POOLS-1:0][   DEBIT_W-1:0]                               take_debit;
  logic        [      SRCS-1:0][           1:0]                               pop_q;
  logic        [     POOLS-1:0][   DEBIT_W-1:0]                               debit_q;

  logic                                                                       plan_commit;
  logic                                                                       plan_empty;
  logic                                                                       fast_close;
  logic        [           1:0][     POOLS-1:0][FRAME_HELD_W-1:0]             held_d;
  logic        [           1:0][     POOLS-1:0][FRAME_HELD_W-1:0]             held_q;
  logic        [     POOLS-1:0][    TAKE_MAX:0][      HELD_W-1:0]             held_next;
  logic        [     POOLS-1:0][    TAKE_MAX:0][      HELD_W-1:0]             held_out_q;
  logic                                                                       late_buf_q;
  logic                                                                       late_held_q;
  qd_pk_base_t [      BUFS-1:0]                                               buf_base;
  qd_pk_base_t                                                                plan_base_q;
  logic                                                                       plan_fast_q;
  qd_pk_sel_t  [     SLOTS-1:0]                                               slot_sel;
  logic        [     SLOTS-1:0]                                               slot_map;
  logic        [LINE_IDX_W-1:0]                                               slot_last;
  qd_pk_sel_t  [     SLOTS-1:0]                                               img_sel;
  logic        [     SLOTS-1:0]                                               img_map;
  qd_pk_sel_t  [     SLOTS-1:0]                                               fast_sel;
  logic        [     SLOTS-1:0]                                               fast_map;

  logic        [    HALF_W-1:0]                                               img_data;
  logic                                                                       img_active;

  assign plan_cycle  = lsm_tx_adv && rp_pk_plan_s1 && !lsm_pk_flush;
  assign take_enable = lsm_tx_adv && !lsm_pk_flush;

  // Keep the room left before the last take, which bounds the room from above and is known early
  function automatic logic [USED_W-1:0] room_of(logic [USED_W-1:0] limit, logic [USED_W-1:0] used);
    return (used > limit) ? '0 : limit - used;
  endfunction

  // Subtract a size in carry-save form from a limit, with one carry chain
  function automatic logic [LEFT_W-1:0] left_from(logic [LEFT_W-1:0] limit, logic [USED_W-1:0] sum,
                                                  logic [USED_W-1:0] carry);
    logic [LEFT_W-1:0] first;
    logic [LEFT_W-1:0] second;
    logic [LEFT_W-1:0] third;
    first  = limit + LEFT_W'(2);
    second = ~LEFT_W'(sum);
    third  = ~LEFT_W'(carry);
    return (first ^ second ^ third) + (((first & second) | (first & third) | (second & third)) << 1);
  endfunction

  // Add three terms without carrying
  function automatic logic [1:0][USED_W-1:0] compress(logic [USED_W-1:0] first, logic [USED_W-1:0] second,
                                                      logic [USED_W-1:0] third);
    compress[0] = first ^ second ^ third;
    compress[1] = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Sum the open frame. The base and the eight registered costs are reduced in carry-save form to two terms
  // and only those are carried, because a chain of nine adds here put about 600 ps in front of the fit.
  always_comb begin
    logic [SRCS:0][USED_W-1:0] term;
    logic [   5:0][USED_W-1:0] level1;
    logic [   3:0][USED_W-1:0] level2;
    logic [   2:0][USED_W-1:0] level3;
    logic [   1:0][USED_W-1:0] level4;

    term[SRCS] = used_base_q;
    for (int unsigned source = 0; source < SRCS; source++) begin
      term[source] = USED_W'(used_take_q[source]);
    end

    // Reduce nine terms to two
    level1[1:0] = compress(term[0], term[1], term[2]);
    level1[3:2] = compress(term[3], term[4], term[5]);
    level1[5:4] = compress(term[6], term[7], term[8]);
    level2[1:0] = compress(level1[0], level1[1], level1[2]);
    level2[3:2] = compress(level1[3], level1[4], level1[5]);
    level3[1:0] = compress(level2[0], level2[1], level2[2]);
    level3[2]   = level2[3];
    level4      = compress(level3[0], level3[1], level3[2]);

    size_sum    = level4[0];
    size_carry  = level4[1];
    open_used   = size_sum + size_carry;
  end

  assign open_line   = open_line_q;
  assign open_carry  = carry_of(open_used);

  // Take the room left after every cost a source can have from the carry-save terms of the size, so that each
  // is one carry chain from the size's terms and the heads only select among them. A new frame starts with the
  // data slots the open one leaves over, which take open_used - FLIT_HALVES + open_used[0] half-slots once the
  // open frame is over a flit. That is exactly when the room of a flit turns negative, so the sign of that room
  // gives the flag without a second carry chain.
  always_comb begin
    logic [LEFT_W-1:0] room_flit;
    logic [LEFT_W-1:0] over_line;
    logic [LEFT_W-1:0] over_flat;

    over_line = LEFT_W'(STRADDLE_HALVES) + LEFT_W'(FLIT_HALVES) - LEFT_W'(size_sum[0]);
    over_flat = LEFT_W'(FLIT_HALVES) + LEFT_W'(FLIT_HALVES) - LEFT_W'(size_sum[0]);
    room_flit = left_from(LEFT_W'(FLIT_HALVES), size_sum, size_carry);
    open_over = room_flit[LEFT_W-1];
    for (int unsigned cost = 0; cost < COSTS; cost++) begin
      open_left_line[cost] = left_from(LEFT_W'(STRADDLE_HALVES) - LEFT_W'(cost), size_sum, size_carry);
      open_left_flat[cost] = open_line ? open_left_line[cost] :
          left_from(LEFT_W'(FLIT_HALVES) - LEFT_W'(cost), size_sum, size_carry);
      plan_left_line[cost] = LEFT_W'(STRADDLE_HALVES) - LEFT_W'(cost);
      plan_left_flat[cost] = LEFT_W'(FLIT_HALVES) - LEFT_W'(cost);
      if (open_over) begin
        plan_left_line[cost] = left_from(over_line - LEFT_W'(cost), size_sum, size_carry);
        plan_left_flat[cost] = left_from(over_flat - LEFT_W'(cost), size_sum, size_carry);
      end
    end
  end

  // Choose the frame the take goes into. Both takes are fitted, one into the open frame and one into a new
  // frame, and the flit phase selects between them late. The advance and the flush also arrive late and
  // gate only the take, because no state moves without them. Without a grant the open frame stays open and
  // keeps filling, so a flit that waits out a replay or a retrain leaves full.
  assign plan_take   = rp_pk_plan_s1 && rp_pk_grant_s1;
  assign close_open  = plan_take && open_busy_q;
  assign take_single = plan_take && !open_busy_q;
  assign target_buf  = close_open ? !open_buf_q : open_buf_q;
  assign base_lines  = close_open ? '0 : frame_lines[open_buf_q];

  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      base_count[source] = close_open ? '0 : open_count_q[source];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        src_line[source][lane] = src_pk_msg[source][lane].line && SRC_LINE[source];
        src_ext[source][lane]  = src_pk_msg[source][lane].ext;
      end
    end
  end

  // Show the arbiter which heads carry a line
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      head_line[source] = src_line[source][0];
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
      .src_cost        (take_cost),
      .src_line        (head_line),
      .src_before      (src_before),
      .src_spent       (src_spent)
  );

  qd_txpk_fit u_fit_open (
      .src_valid      (src_pk_valid),
      .src_line       (src_line),
      .src_ext        (src_ext),
      .crd_avail      (crd_avail),
      .base_count     (open_count_q),
      .left_line      (open_left_line),
      .left_flat      (open_left_flat),
      .bound_line_room(bound_line_q),
      .bound_flat_room(bound_flat_q),
      .base_line      (open_line),
      .base_single    (1'b0),
      .src_hold       ('0),
      .src_before     (src_before),
      .src_request    (src_request),
      .src_single     (open_single),
      .src_take       (open_fit_take),
      .take_cost      (open_fit_cost),
      .take_line      (open_fit_line)
  );

  // Fit a new frame, which starts with the data slots the open one leaves over, or one lone message
  qd_txpk_fit u_fit_plan (
      .src_valid      (src_pk_valid),
      .src_line       (src_line),
      .src_ext        (src_ext),
      .crd_avail      (crd_avail),
      .base_count     ('0),
      .left_line      (plan_left_line),
      .left_flat      (plan_left_flat),
      .bound_line_room(STRADDLE_HALVES),
      .bound_flat_room(FLIT_HALVES),
      .base_line      (1'b0),
      .base_single    (!open_busy_q),
      .src_hold       (src_spent),
      .src_before     (src_before),
      .src_request    (plan_request),
      .src_single     (plan_single),
      .src_take       (plan_fit_take),
      .take_cost      (plan_fit_cost),
      .take_line      (plan_fit_line)
  );

  // Tie off the open frame's lone requester, which only a new frame uses
  assign unused_single = ^open_single;

  // Take only in an advancing cycle
  always_comb begin
    take      = '0;
    take_cost = '0;
    take_line = '0;
    if (take_enable) begin
      take      = plan_take ? plan_fit_take : open_fit_take;
      take_cost = plan_take ? plan_fit_cost : open_fit_cost;
      take_line = plan_take ? plan_fit_line : open_fit_line;
    end
  end

  // Lane 1 is never taken without lane 0, so lane 0 alone shows a take
  always_comb begin
    take_any = 1'b0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      take_any = take_any || take[source][0];
    end
  end

  assign single_any = |plan_request;

  // Count the heads taken by choosing among counts prepared before the take
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      take_count[source] = take[source][1] ? base_count[source] + CNT_W'(2) :
          (take[source][0] ? base_count[source] + CNT_W'(1) : base_count[source]);
    end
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
  // sources and the credit unit, as every take outside an advancing cycle is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q   <= '0;
      debit_q <= '0;
    end else begin
      pop_q   <= take;
      debit_q <= take_debit;
    end
  end

  assign pk_src_pop = pop_q;
  assign pk_crd_debit = debit_q;

  // Commit a plan. A granted plan cycle sends the open frame, which it closes, else the one message this take
  // puts into an empty frame, else a flit with credit returns only.
  assign fast_close = plan_cycle && take_single && single_any;
  assign plan_commit = plan_cycle && rp_pk_grant_s1 && (open_busy_q || single_any || crd_pk_ret_pending);
  assign plan_empty = !(open_busy_q || single_any);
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
  // after. The frames' counts are registered plus each debit a pool can take, and the debit register selects
  // among them, so the take never reaches these counts. A take that the idle fast path sends at once is never
  // held.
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
      pk_crd_held[pool] = debit_q[pool][1] ? held_out_q[pool][2] :
          (debit_q[pool][0] ? held_out_q[pool][1] : held_out_q[pool][0]);
    end
  end

  // Update the frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_buf_q      <= 1'b0;
      used_base_q     <= '0;
      bound_line_q    <= STRADDLE_HALVES;
      bound_flat_q    <= FLIT_HALVES;
      used_take_q     <= '0;
      open_line_q     <= 1'b0;
      open_busy_q     <= 1'b0;
      buf_count_q     <= '0;
      open_count_q    <= '0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
    end else if (lsm_pk_flush) begin
      open_buf_q      <= 1'b0;
      used_base_q     <= '0;
      bound_line_q    <= STRADDLE_HALVES;
      bound_flat_q    <= FLIT_HALVES;
      used_take_q     <= '0;
      open_line_q     <= 1'b0;
      open_busy_q     <= 1'b0;
      buf_count_q     <= '0;
      open_count_q    <= '0;
      buf_carry_in_q  <= '0;
      buf_carry_out_q <= '0;
    end else if (lsm_tx_adv) begin
      if (fast_close) begin
        // The frame goes out with only this message, which never straddles from an empty frame
        open_buf_q                  <= !open_buf_q;
        used_base_q                 <= '0;
        bound_line_q                <= STRADDLE_HALVES;
        bound_flat_q                <= FLIT_HALVES;
        used_take_q                 <= '0;
        open_line_q                 <= 1'b0;
        open_busy_q                 <= 1'b0;
        buf_count_q[open_buf_q]     <= take_count;
        buf_carry_out_q[open_buf_q] <= '0;
        buf_count_q[!open_buf_q]    <= '0;
        open_count_q                <= '0;
        buf_carry_in_q[!open_buf_q] <= '0;
      end else begin
        if (close_open) begin
          open_buf_q                  <= !open_buf_q;
          open_busy_q                 <= take_any || (open_carry != '0);
          used_base_q                 <= USED_W'({open_carry, 1'b0});
          bound_line_q                <= room_of(STRADDLE_HALVES, USED_W'({open_carry, 1'b0}));
          bound_flat_q                <= room_of(FLIT_HALVES, USED_W'({open_carry, 1'b0}));
          open_line_q                 <= take_line != '0;
          buf_carry_out_q[open_buf_q] <= open_carry;
          buf_carry_in_q[target_buf]  <= open_carry;
        end else begin
          open_busy_q  <= open_busy_q || take_any;
          used_base_q  <= open_used;
          bound_line_q <= room_of(STRADDLE_HALVES, open_used);
          bound_flat_q <= room_of(FLIT_HALVES, open_used);
          open_line_q  <= open_line || (take_line != '0);
        end
        used_take_q             <= take_cost;
        buf_count_q[target_buf] <= take_count;
        open_count_q            <= take_count;
      end
    end
  end

  // Store the heads at the next entries of their source, since entries past the count are free
  always_ff @(posedge clk) begin
    if (lsm_tx_adv) begin
      for (int unsigned source = 0; source < SRCS; source++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          for (int unsigned lane = 0; lane < 2; lane++) begin
            if (CNT_W'(entry) == base_count[source] + CNT_W'(lane)) begin
              ent_head_q[target_buf][source][entry] <= src_pk_msg[source][lane].head;
              if (source == SRC_MASKED) begin
                ent_mask_q[target_buf][entry] <= src_pk_msg[source][lane].mask;
                ent_ext_q[target_buf][entry]  <= src_pk_msg[source][lane].ext;
              end
            end
          end
        end
      end
    end
  end

  // Stage the lines and keep them in the frames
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
        .frame_count(buf_count_q[frame]),
        .frame_ext  (ent_ext_q[frame]),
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
      .ent_head  (ent_head_q[plan_buf_q]),
      .ent_mask  (ent_mask_q[plan_buf_q]),
      .line_data (line_data[plan_buf_q]),
      .line_atag (line_atag[plan_buf_q]),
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
