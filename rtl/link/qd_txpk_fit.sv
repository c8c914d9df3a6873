// Packer take and fit

module qd_txpk_fit
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic [  SRCS-1:0][         1:0] src_valid,
    input  logic [  SRCS-1:0][         1:0] src_line,
    input  logic [  SRCS-1:0][         1:0] src_ext,
    input  logic [ POOLS-1:0][TAKE_MAX-1:0] crd_avail,
    input  logic [  SRCS-1:0][   CNT_W-1:0] base_count,
    input  logic [ COSTS-1:0][  LEFT_W-1:0] left_line,
    input  logic [ COSTS-1:0][  LEFT_W-1:0] left_flat,
    input  logic [USED_W-1:0]               bound_line_room,
    input  logic [USED_W-1:0]               bound_flat_room,
    input  logic                            base_line,
    input  logic                            base_single,
    input  logic [  SRCS-1:0]               src_hold,
    input  logic [  SRCS-1:0][    SRCS-1:0] src_before,
    output logic [  SRCS-1:0]               src_request,
    output logic [  SRCS-1:0]               src_single,
    output logic [  SRCS-1:0][         1:0] src_take,
    output logic [  SRCS-1:0][  COST_W-1:0] take_cost,
    output logic [  SRCS-1:0]               take_line
);

  // Every source that has credit and room in the frame asks for its lane 0, or for both lanes. A source gets
  // what it asks for when that fits behind what every earlier source asks for, where an earlier source that
  // could not fit even alone is left out. The sum of the requests is an upper bound of what is taken, so no
  // second pass is needed and the take is one adder tree deep. A head that does not fit holds back the later
  // sources of its own protocol, which would otherwise spend the protocol's turn and starve it.
  //
  // Whether a head fits alone is judged against an upper bound of the room left (bound_line_room and
  // bound_flat_room), which is known early. Judging too many heads as fitting only adds to the sums and holds
  // back fewer sources, so the final check against the exact room left after the source's own cost (left_line
  // and left_flat, one for every cost) stays safe, and the exact room stays off the adder tree.

  logic [ SRCS-1:0][COST_W-1:0] cost_one;
  logic [ SRCS-1:0][COST_W-1:0] cost_two;
  logic [ SRCS-1:0]             line_one;
  logic [ SRCS-1:0]             line_two;
  logic [ SRCS-1:0]             want_one;
  logic [ SRCS-1:0]             want_two;
  logic [ SRCS-1:0]             alone_one;
  logic [ SRCS-1:0]             alone_two;
  logic [ SRCS-1:0][ SUM_W-1:0] demand;
  logic [ SRCS-1:0]             demand_line;
  logic [ SRCS-1:0][ SUM_W-1:0] ahead;
  logic [ SRCS-1:0]             ahead_line;
  logic [ SRCS-1:0]             single;
  logic [ SRCS-1:0]             held_back;
  logic [SUM_W-1:0]             bound_flat;
  logic [SUM_W-1:0]             bound_line;

  assign bound_line = SUM_W'(bound_line_room);
  assign bound_flat = base_line ? bound_line : SUM_W'(bound_flat_room);

  // Size, credit and class room of each source
  for (genvar source = 0; source < SRCS; source++) begin : g_src
    logic [TAKE_MAX-1:0] head_credit;
    logic                credit_one;
    logic                credit_two;
    logic [         1:0] ext;
    logic [         3:0] bound_one;
    logic [        15:0] bound_two;

    // Only coherent requests carry a mask, so the mask flag of every other source is left out
    assign ext = (source == SRC_MASKED) ? src_ext[source] : 2'b00;
    assign cost_one[source] = msg_cost(SRC_FULL[source], src_line[source][0], ext[0]);
    assign cost_two[source] = cost_one[source] + msg_cost(
        SRC_FULL[source], src_line[source][1], ext[1]
    );
    assign line_one[source] = src_line[source][0];
    assign line_two[source] = src_line[source][0] || src_line[source][1];

    // Read the flags of one and two credits
    assign head_credit = crd_avail[SRC_POOL[source]];
    if (SRC_WD[source]) begin : g_wd
      logic [TAKE_MAX-1:0] line_credit;

      assign line_credit = crd_avail[src_line_pool(source)];
      assign credit_one  = head_credit[0] && (!src_line[source][0] || line_credit[0]);
      assign credit_two  = head_credit[1] && ((src_line[source] == 2'b11) ? line_credit[1] :
          ((src_line[source] == 2'b00) || line_credit[0]));
    end else begin : g_plain
      assign credit_one = head_credit[0];
      assign credit_two = head_credit[1];
    end

    assign want_one[source] = src_valid[source][0] && credit_one && (base_count[source] < CNT_W'(ENTRIES)) &&
        (base_single || !src_hold[source]);
    assign want_two[source] = want_one[source] && src_valid[source][1] && credit_two &&
        (base_count[source] < CNT_W'(ENTRIES - 1)) && !base_single;
    assign src_request[source] = want_one[source];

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

    // Select by shift, because a source without extended messages narrows the index to its line bits and an
    // indexed read of the narrowed table would leave its spare codes unknown
    assign alone_one[source] = want_one[source] && 1'(bound_one >> {src_line[source][0], ext[0]});
    assign alone_two[source] = want_two[source] &&
        1'(bound_two >> {src_line[source][1], ext[1], src_line[source][0], ext[0]});
    assign demand[source] = alone_two[source] ? SUM_W'(cost_two[source]) :
        (alone_one[source] ? SUM_W'(cost_one[source]) : '0);
    assign demand_line[source] = alone_two[source] ? line_two[source] : (alone_one[source] && line_one[source]);
  end

  // Sum the demands of the earlier sources
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      ahead[source] = '0;
      ahead_line[source] = 1'b0;
      held_back[source] = 1'b0;
      for (int unsigned other = 0; other < SRCS; other++) begin
        if (src_before[source][other]) begin
          ahead[source] = ahead[source] + demand[other];
          ahead_line[source] = ahead_line[source] || demand_line[other];
          if ((src_proto(other) == src_proto(source)) && want_one[other] && !alone_one[other]) begin
            held_back[source] = 1'b1;
          end
        end
      end
    end
  end

  // An empty frame in a plan cycle goes out at once with the first requester's lane 0
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      single[source] = want_one[source];
      for (int unsigned other = 0; other < SRCS; other++) begin
        if (src_before[source][other] && want_one[other]) begin
          single[source] = 1'b0;
        end
      end
    end
  end

  assign src_single = single;

  // Select the room of a cost by compare, because a source's costs narrow the index and an indexed read of the
  // narrowed table would leave its spare codes unknown
  function automatic logic [LEFT_W-1:0] room_of_cost(logic [COSTS-1:0][LEFT_W-1:0] table_rooms,
                                                     logic [COST_W-1:0] cost);
    room_of_cost = '0;
    for (int unsigned entry = 0; entry < COSTS; entry++) begin
      if (cost == COST_W'(entry)) begin
        room_of_cost = table_rooms[entry];
      end
    end
  endfunction

  // Take what fits behind the earlier demands. The room left after each cost a source can have is worked out
  // from the open frame's size before the heads arrive, and a head only selects its own.
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      logic [LEFT_W-1:0] one_line;
      logic [LEFT_W-1:0] one_flat;
      logic [LEFT_W-1:0] two_line;
      logic [LEFT_W-1:0] two_flat;
      logic              fit_one;
      logic              fit_two;

      one_line = room_of_cost(left_line, cost_one[source]);
      one_flat = room_of_cost(left_flat, cost_one[source]);
      two_line = room_of_cost(left_line, cost_two[source]);
      two_flat = room_of_cost(left_flat, cost_two[source]);
      fit_one = (ahead_line[source] || line_one[source]) ?
          (!one_line[LEFT_W-1] && (LEFT_W'(ahead[source]) <= one_line)) :
          (!one_flat[LEFT_W-1] && (LEFT_W'(ahead[source]) <= one_flat));
      fit_two = (ahead_line[source] || line_two[source]) ?
          (!two_line[LEFT_W-1] && (LEFT_W'(ahead[source]) <= two_line)) :
          (!two_flat[LEFT_W-1] && (LEFT_W'(ahead[source]) <= two_flat));
      if (base_single) begin
        src_take[source] = {1'b0, single[source]};
      end else begin
        src_take[source][1] = alone_two[source] && fit_two && !held_back[source];
        src_take[source][0] = ((alone_two[source] && fit_two) || (alone_one[source] && fit_one)) &&
            !held_back[source];
      end
      take_cost[source] = '0;
      take_line[source] = 1'b0;
      if (src_take[source][1]) begin
        take_cost[source] = cost_two[source];
        take_line[source] = line_two[source];
      end else if (src_take[source][0]) begin
        take_cost[source] = cost_one[source];
        take_line[source] = line_one[source];
      end
    end
  end

endmodule
