// Packer take and fit

module qd_txpk_fit
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic [  SRCS-1:0][FIT_VIEWS-1:0] src_valid,
    input  logic [  SRCS-1:0][FIT_VIEWS-1:0] src_line,
    input  logic [  SRCS-1:0][FIT_VIEWS-1:0] src_ext,
    input  logic [  SRCS-1:0][          1:0] src_pop,
    input  logic [ POOLS-1:0][ TAKE_MAX-1:0] crd_avail,
    input  logic [  SRCS-1:0]                count_room_one,
    input  logic [  SRCS-1:0]                count_room_two,
    input  logic [LEFT_W-1:0]                room_line,
    input  logic [LEFT_W-1:0]                room_flat,
    input  logic [LEFT_W-1:0]                room_sum,
    input  logic [LEFT_W-1:0]                room_carry,
    input  logic [USED_W-1:0]                bound_line_room,
    input  logic [USED_W-1:0]                bound_flat_room,
    input  logic                             base_line,
    input  logic                             base_single,
    input  logic [  SRCS-1:0]                src_hold,
    input  logic [  SRCS-1:0][     SRCS-1:0] src_before,
    output logic [  SRCS-1:0]                src_request,
    output logic [  SRCS-1:0]                src_single,
    output logic [  SRCS-1:0][          1:0] src_take
);

  // Every source that has credit and room in the frame asks for its lane 0, or for both lanes. A source gets
  // what it asks for when that fits behind what every earlier source asks for, where an earlier source that
  // could not fit even alone is left out. The sum of the requests is an upper bound of what is taken, so no
  // second pass is needed and the take is one adder tree deep. A head that does not fit holds back the later
  // sources of its own protocol, which would otherwise spend the protocol's turn and starve it.
  //
  // Whether a head fits alone is judged against an upper bound of the room left (bound_line_room and
  // bound_flat_room), which is known early. Judging too many heads as fitting only adds to the sums and holds
  // back fewer sources, so the final check against the exact room left after the source's own cost stays safe.
  //
  // The heads are entries n and n + 1 after a pop of n lanes. Every head's request is worked out for each n
  // and the registered pop only selects the results, so the pop's select stands after the head logic.

  logic [ SRCS-1:0][COST_W-1:0] cost_one;
  logic [ SRCS-1:0][COST_W-1:0] cost_two;
  logic [ SRCS-1:0]             line_one;
  logic [ SRCS-1:0]             line_two;
  logic [ SRCS-1:0]             want_one;
  logic [ SRCS-1:0]             want_lone;
  logic [ SRCS-1:0]             alone_one;
  logic [ SRCS-1:0]             alone_two;
  logic [ SRCS-1:0][ SUM_W-1:0] demand;
  logic [ SRCS-1:0]             demand_line;
  logic [ SRCS-1:0][LEFT_W-1:0] ahead_sum;
  logic [ SRCS-1:0][LEFT_W-1:0] ahead_carry;
  logic [ SRCS-1:0]             ahead_line;
  logic [ SRCS-1:0]             single;
  logic [ SRCS-1:0]             held_back;
  logic [SUM_W-1:0]             bound_flat;
  logic [SUM_W-1:0]             bound_line;

  assign bound_line = SUM_W'(bound_line_room);
  assign bound_flat = base_line ? bound_line : SUM_W'(bound_flat_room);

  // Size, credit and class room of each source, for each place of its heads
  for (genvar source = 0; source < SRCS; source++) begin : g_src
    logic [         2:0]             place;
    logic [         2:0][COST_W-1:0] place_cost_one;
    logic [         2:0][COST_W-1:0] place_cost_two;
    logic [         2:0]             place_line_one;
    logic [         2:0]             place_line_two;
    logic [         2:0]             place_want_one;
    logic [         2:0]             place_want_lone;
    logic [         2:0]             place_alone_one;
    logic [         2:0]             place_alone_two;
    logic [         2:0][ SUM_W-1:0] place_demand;
    logic [         2:0]             place_demand_line;
    logic [         3:0]             bound_one;
    logic [        15:0]             bound_two;
    logic [TAKE_MAX-1:0]             head_credit;
    logic [TAKE_MAX-1:0]             line_credit;
    logic                            room_one;
    logic                            room_two;
    logic                            room_lone;

    // Decode the registered pop into the place of the heads
    assign place[0] = !src_pop[source][0];
    assign place[1] = src_pop[source][0] && !src_pop[source][1];
    assign place[2] = src_pop[source][1];

    assign head_credit = crd_avail[SRC_POOL[source]];
    assign line_credit = SRC_WD[source] ? crd_avail[src_line_pool(source)] : '1;
    // Fit the frame as if it were busy, because a lone take ignores the sums. The busy flag of the open frame
    // arrives late, so it only selects the lone requests at the end.
    assign room_one = count_room_one[source] && !src_hold[source];
    assign room_two = count_room_two[source];
    assign room_lone = count_room_one[source];

    // Ask for what fits in the room alone. The bounds are known early, so every size a head can have is
    // compared with them ahead of the head, which then only selects a result.
    always_comb begin
      for (int unsigned code = 0; code < 4; code++) begin
        logic [COST_W-1:0] cost;
        logic              line;
        cost = msg_cost(SRC_FULL[source], code[1], code[0] && (source == SRC_MASKED));
        line = code[1];
        bound_one[code] = SUM_W'(cost) <= (line ? bound_line : bound_flat);
      end
      for (int unsigned code = 0; code < 16; code++) begin
        logic [COST_W-1:0] cost;
        logic              line;
        cost = msg_cost(SRC_FULL[source], code[1], code[0] && (source == SRC_MASKED)) +
            msg_cost(SRC_FULL[source], code[3], code[2] && (source == SRC_MASKED));
        line = code[1] || code[3];
        bound_two[code] = SUM_W'(cost) <= (line ? bound_line : bound_flat);
      end
    end

    // Work out the request of every place in full. The credit flags arrive after the heads, so the demand is
    // prepared for each outcome of the credit and the flags only choose.
    always_comb begin
      for (int unsigned first = 0; first < 3; first++) begin
        logic [      1:0] line;
        logic [      1:0] ext;
        logic             fit_one;
        logic             fit_two;
        logic             credit_one;
        logic             credit_two;
        logic [SUM_W-1:0] demand_both;
        logic [SUM_W-1:0] demand_lone;

        // Only coherent requests carry a mask, so the mask flag of every other source is left out
        line = {src_line[source][first+1], src_line[source][first]};
        ext = (source == SRC_MASKED) ? {src_ext[source][first+1], src_ext[source][first]} : 2'b00;
        place_cost_one[first] = msg_cost(SRC_FULL[source], line[0], ext[0]);
        place_cost_two[first] = place_cost_one[first] + msg_cost(SRC_FULL[source], line[1], ext[1]);
        place_line_one[first] = line[0];
        place_line_two[first] = line[0] || line[1];

        // Select by shift, because a source without extended messages narrows the index to its line bits and
        // an indexed read of the narrowed table would leave its spare codes unknown
        fit_one = src_valid[source][first] && room_one && 1'(bound_one >> {line[0], ext[0]});
        fit_two = src_valid[source][first] && room_one && src_valid[source][first+1] && room_two &&
            1'(bound_two >> {line[1], ext[1], line[0], ext[0]});
        demand_lone = fit_one ? SUM_W'(place_cost_one[first]) : '0;
        demand_both = fit_two ? SUM_W'(place_cost_two[first]) : demand_lone;

        credit_one = head_credit[0] && (!line[0] || line_credit[0]);
        credit_two = head_credit[1] && ((line == 2'b11) ? line_credit[1] : ((line == 2'b00) || line_credit[0]));
        place_want_one[first] = src_valid[source][first] && room_one && credit_one;
        place_want_lone[first] = src_valid[source][first] && room_lone && credit_one;
        place_alone_one[first] = fit_one && credit_one;
        place_demand[first] = !credit_one ? '0 : (credit_two ? demand_both : demand_lone);
        place_demand_line[first] = credit_one && ((credit_two && fit_two) ? place_line_two[first] :
            (fit_one && line[0]));
        place_alone_two[first] = fit_two && credit_one && credit_two;
      end
    end

    // Select the heads' results by the pop
    always_comb begin
      cost_one[source]    = '0;
      cost_two[source]    = '0;
      line_one[source]    = 1'b0;
      line_two[source]    = 1'b0;
      want_one[source]    = 1'b0;
      want_lone[source]   = 1'b0;
      alone_one[source]   = 1'b0;
      alone_two[source]   = 1'b0;
      demand[source]      = '0;
      demand_line[source] = 1'b0;
      for (int unsigned first = 0; first < 3; first++) begin
        cost_one[source] |= place[first] ? place_cost_one[first] : '0;
        cost_two[source] |= place[first] ? place_cost_two[first] : '0;
        line_one[source] |= place[first] && place_line_one[first];
        line_two[source] |= place[first] && place_line_two[first];
        want_one[source] |= place[first] && place_want_one[first];
        want_lone[source] |= place[first] && place_want_lone[first];
        alone_one[source] |= place[first] && place_alone_one[first];
        alone_two[source] |= place[first] && place_alone_two[first];
        demand[source] |= place[first] ? place_demand[first] : '0;
        demand_line[source] |= place[first] && place_demand_line[first];
      end
    end

    assign src_request[source] = base_single ? want_lone[source] : want_one[source];
  end

  // Add three terms without carrying
  function automatic logic [1:0][LEFT_W-1:0] compress(logic [LEFT_W-1:0] first, logic [LEFT_W-1:0] second,
                                                      logic [LEFT_W-1:0] third);
    compress[0] = first ^ second ^ third;
    compress[1] = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Sum the demands of the earlier sources with the two terms of the frame's size. The sum is left in
  // carry-save form, because the fit only needs the sign of the room less this sum, which one carry chain gives.
  for (genvar source = 0; source < SRCS; source++) begin : g_ahead
    logic [SRCS:0][LEFT_W-1:0] term;
    logic [   5:0][LEFT_W-1:0] level1;
    logic [   3:0][LEFT_W-1:0] level2;
    logic [   1:0][LEFT_W-1:0] level3;
    logic [   1:0][LEFT_W-1:0] level4;

    always_comb begin
      int unsigned index;

      ahead_line[source] = 1'b0;
      held_back[source]  = 1'b0;
      term               = '0;
      index              = 0;
      for (int unsigned other = 0; other < SRCS; other++) begin
        if (other != source) begin
          term[index] = src_before[source][other] ? LEFT_W'(demand[other]) : '0;
          index++;
        end
        if (src_before[source][other]) begin
          ahead_line[source] = ahead_line[source] || demand_line[other];
          if ((src_proto(other) == src_proto(source)) && want_one[other] && !alone_one[other]) begin
            held_back[source] = 1'b1;
          end
        end
      end
      term[SRCS-1]        = room_sum;
      term[SRCS]          = room_carry;

      // Reduce the nine terms to two
      level1[1:0]         = compress(term[0], term[1], term[2]);
      level1[3:2]         = compress(term[3], term[4], term[5]);
      level1[5:4]         = compress(term[6], term[7], term[8]);
      level2[1:0]         = compress(level1[0], level1[1], level1[2]);
      level2[3:2]         = compress(level1[3], level1[4], level1[5]);
      level3              = compress(level2[0], level2[1], level2[2]);
      level4              = compress(level3[0], level3[1], level2[3]);
      ahead_sum[source]   = level4[0];
      ahead_carry[source] = level4[1];
    end
  end

  // An empty frame in a plan cycle goes out at once with the first requester's lane 0
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      single[source] = want_lone[source];
      for (int unsigned other = 0; other < SRCS; other++) begin
        if (src_before[source][other] && want_lone[other]) begin
          single[source] = 1'b0;
        end
      end
    end
  end

  assign src_single = single;

  // Tell whether a room less the carry-save sum ahead is not negative, with one carry chain
  function automatic logic fits_after(logic [LEFT_W-1:0] room, logic [LEFT_W-1:0] sum, logic [LEFT_W-1:0] carry);
    logic [       1:0][LEFT_W-1:0] level;
    logic [LEFT_W-1:0]             diff;

    level = compress(room + LEFT_W'(2), ~sum, ~carry);
    diff  = level[0] + level[1];
    return !diff[LEFT_W-1];
  endfunction

  // Take what fits behind the earlier demands. The room left after each head's own cost is worked out while
  // the demands are summed, and only the last carry chain waits for both.
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      logic fit_one;
      logic fit_two;

      fit_one = (ahead_line[source] || line_one[source]) ?
          fits_after(room_line - LEFT_W'(cost_one[source]), ahead_sum[source], ahead_carry[source]) :
          fits_after(room_flat - LEFT_W'(cost_one[source]), ahead_sum[source], ahead_carry[source]);
      fit_two = (ahead_line[source] || line_two[source]) ?
          fits_after(room_line - LEFT_W'(cost_two[source]), ahead_sum[source], ahead_carry[source]) :
          fits_after(room_flat - LEFT_W'(cost_two[source]), ahead_sum[source], ahead_carry[source]);
      if (base_single) begin
        src_take[source] = {1'b0, single[source]};
      end else begin
        src_take[source][1] = alone_two[source] && fit_two && !held_back[source];
        src_take[source][0] = ((alone_two[source] && fit_two) || (alone_one[source] && fit_one)) && !held_back[source];
      end
    end
  end

endmodule
