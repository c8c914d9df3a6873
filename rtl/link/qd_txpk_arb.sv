// Packer weighted round robin

module qd_txpk_arb
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            lsm_tx_adv,
    input  logic                            lsm_pk_flush,
    input  logic [PROTOS-1:0][WEIGHT_W-1:0] cfg_weight_proto,
    input  logic [C_SRCS-1:0][WEIGHT_W-1:0] cfg_weight_coh,
    input  logic [  SRCS-1:0]               src_request,
    input  logic [  SRCS-1:0][         1:0] src_taken,
    input  logic [  SRCS-1:0][  COST_W-1:0] src_cost_one,
    input  logic [  SRCS-1:0][  COST_W-1:0] src_cost_two,
    input  logic [  SRCS-1:0]               src_line,
    output logic [  SRCS-1:0][    SRCS-1:0] src_before,
    output logic [  SRCS-1:0]               src_spent
);

  // Three groups share one scheme: the protocols, the coherent channels and the AXI channels. Every member
  // has a balance that each message it sends lowers. Members with a positive balance come first, each group
  // in the order of its rotating pointer. When no requesting member has a positive balance, every balance
  // grows by its weight, up to the weight, and the pointer moves on. The protocols count half-slots and get
  // QUANTUM half-slots per unit of weight, the channels count messages.
  localparam int unsigned GROUPS = 3;
  localparam int unsigned G_PROTO = 0;
  localparam int unsigned G_COH = 1;
  localparam int unsigned G_AXI = 2;
  localparam int unsigned GROUP_MAX = 4;
  localparam int unsigned IDX_W = 2;
  localparam int unsigned BAL_W = 10;
  localparam int unsigned NUM_W = 7;
  localparam int unsigned AXI_SRCS = 3;
  localparam int unsigned QUANTUM = 16;
  localparam int unsigned GROUP_SIZE[GROUPS] = '{PROTOS, C_SRCS, AXI_SRCS};
  localparam int unsigned GROUP_SCALE[GROUPS] = '{QUANTUM, 1, 1};
  localparam int unsigned GROUP_DEBT[GROUPS] = '{QUANTUM, 32, 32};

  // Member of each source in its protocol's group
  function automatic int unsigned src_member(int unsigned source);
    if (source < C_SRCS) begin
      return source;
    end
    return (source < 32'(SRC_S_DAT)) ? source - C_SRCS : 0;
  endfunction

  typedef logic signed [BAL_W-1:0] bal_t;

  bal_t [GROUPS-1:0][GROUP_MAX-1:0]                bal_q;
  bal_t [GROUPS-1:0][GROUP_MAX-1:0]                bal_d;
  logic [GROUPS-1:0][    IDX_W-1:0]                ptr_q;
  logic [GROUPS-1:0][    IDX_W-1:0]                ptr_d;
  logic [GROUPS-1:0][GROUP_MAX-1:0]                req_q;
  logic [GROUPS-1:0][GROUP_MAX-1:0]                req;
  logic [  SRCS-1:0][          1:0]                taken_q;
  logic [  SRCS-1:0][   COST_W-1:0]                cost_one_q;
  logic [  SRCS-1:0][   COST_W-1:0]                cost_two_q;
  logic [  SRCS-1:0][   COST_W-1:0]                cost;
  logic [PROTOS-1:0]                               line_q;
  logic [PROTOS-1:0]                               line;
  logic [GROUPS-1:0][GROUP_MAX-1:0]                left;
  logic [PROTOS-1:0]                               spent;
  bal_t [GROUPS-1:0][GROUP_MAX-1:0]                charged;
  logic [GROUPS-1:0][GROUP_MAX-1:0][    NUM_W-1:0] num;
  logic [GROUPS-1:0][GROUP_MAX-1:0][ WEIGHT_W-1:0] weight;
  logic [GROUPS-1:0][GROUP_MAX-1:0][GROUP_MAX-1:0] member_before;
  logic [GROUPS-1:0]                               refill;

  // Price last cycle's take from the costs of its heads, which are known ahead of the take
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      cost[source] = taken_q[source][1] ? cost_two_q[source] : (taken_q[source][0] ? cost_one_q[source] : '0);
    end
  end

  // Gather requests, last cycle's messages and weights by group
  always_comb begin
    req    = '0;
    num    = '0;
    weight = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      int unsigned proto;
      int unsigned member;
      proto  = src_proto(source);
      member = src_member(source);
      req[G_PROTO][proto] |= src_request[source];
      num[G_PROTO][proto] += NUM_W'(cost[source]);
      if (proto == PROTO_COH) begin
        req[G_COH][member] = src_request[source];
        num[G_COH][member] = NUM_W'(taken_q[source][0]) + NUM_W'(taken_q[source][1]);
      end
      if (proto == PROTO_AXI) begin
        req[G_AXI][member] = src_request[source];
        num[G_AXI][member] = NUM_W'(taken_q[source][0]) + NUM_W'(taken_q[source][1]);
      end
    end
    for (int unsigned member = 0; member < GROUP_MAX; member++) begin
      if (member < PROTOS) begin
        weight[G_PROTO][member] = (cfg_weight_proto[member] == '0) ? WEIGHT_W'(1) : cfg_weight_proto[member];
      end
      if (member < C_SRCS) begin
        weight[G_COH][member] = (cfg_weight_coh[member] == '0) ? WEIGHT_W'(1) : cfg_weight_coh[member];
      end
      if (member < AXI_SRCS) begin
        weight[G_AXI][member] = WEIGHT_W'(1);
      end
    end
  end

  // Note the protocols that ask for a line
  always_comb begin
    line = '0;
    for (int unsigned source = 0; source < SRCS; source++) begin
      line[src_proto(source)] |= src_request[source] && src_line[source];
    end
  end

  // Charge the last take
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        charged[group][member] = bal_q[group][member] - bal_t'({1'b0, num[group][member]});
      end
    end
  end

  // Judge the weight left from the registered balances, so that no adder stands in front of the order. A
  // member can therefore overdraw its balance by one take.
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        left[group][member] = bal_q[group][member] > 0;
      end
    end
  end

  // Order each group by the weight left and the pointer
  for (genvar group = 0; group < GROUPS; group++) begin : g_order
    logic [GROUP_MAX-1:0][IDX_W:0] key;

    always_comb begin
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        logic [IDX_W:0] turn;
        turn = (IDX_W + 1)'(member) - (IDX_W + 1)'(ptr_q[group]);
        if (turn[IDX_W]) begin
          turn = turn + (IDX_W + 1)'(GROUP_SIZE[group]);
        end
        key[member] = {!left[group][member], turn[IDX_W-1:0]};
      end
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        for (int unsigned other = 0; other < GROUP_MAX; other++) begin
          member_before[group][member][other] = (member < GROUP_SIZE[group]) &&
              (other < GROUP_SIZE[group]) && (key[other] < key[member]);
        end
      end
    end
  end

  // Put each source behind the sources of earlier protocols and earlier members of its own
  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned other = 0; other < SRCS; other++) begin
        if (src_proto(other) != src_proto(source)) begin
          src_before[source][other] = member_before[G_PROTO][src_proto(source)][src_proto(other)];
        end else if (src_proto(source) == PROTO_COH) begin
          src_before[source][other] = member_before[G_COH][src_member(source)][src_member(other)];
        end else if (src_proto(source) == PROTO_AXI) begin
          src_before[source][other] = member_before[G_AXI][src_member(source)][src_member(other)];
        end else begin
          src_before[source][other] = 1'b0;
        end
      end
    end
  end

  // Keep the debt within its floor, and refill a group whose requesters have all spent their balance. The
  // take is charged a cycle late, from registers, to keep the balances off the take path.
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      refill[group] = 1'b1;
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        bal_d[group][member] = (charged[group][member] < -bal_t'(GROUP_DEBT[group])) ?
            -bal_t'(GROUP_DEBT[group]) : charged[group][member];
        if (req_q[group][member] && (bal_d[group][member] > 0)) begin
          refill[group] = 1'b0;
        end
      end
      ptr_d[group] = ptr_q[group];
      for (int unsigned member = 0; member < GROUP_MAX; member++) begin
        bal_t filled;
        bal_t limit;
        limit  = bal_t'({1'b0, weight[group][member]}) * bal_t'(GROUP_SCALE[group]);
        filled = bal_d[group][member] + limit;
        if (refill[group]) begin
          bal_d[group][member] = (filled > limit) ? limit : filled;
        end
      end
      if (refill[group]) begin
        ptr_d[group] = (32'(ptr_q[group]) == GROUP_SIZE[group] - 1) ? '0 : ptr_q[group] + IDX_W'(1);
      end
    end
  end

  // Hold back a spent protocol from the first take of a frame while a protocol with weight left asks for a
  // line, which it may only fit in the second take. The flags are registered, so the hold is known early.
  always_comb begin
    for (int unsigned proto = 0; proto < PROTOS; proto++) begin
      spent[proto] = !left[G_PROTO][proto] &&
          ((left[G_PROTO][PROTOS-1:0] & line_q & ~(PROTOS'(1) << proto)) != '0);
    end
    for (int unsigned source = 0; source < SRCS; source++) begin
      src_spent[source] = spent[src_proto(source)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_q      <= '0;
      ptr_q      <= '0;
      req_q      <= '0;
      taken_q    <= '0;
      cost_one_q <= '0;
      cost_two_q <= '0;
      line_q     <= '0;
    end else if (lsm_pk_flush) begin
      bal_q      <= '0;
      ptr_q      <= '0;
      req_q      <= '0;
      taken_q    <= '0;
      cost_one_q <= '0;
      cost_two_q <= '0;
      line_q     <= '0;
    end else if (lsm_tx_adv) begin
      bal_q      <= bal_d;
      ptr_q      <= ptr_d;
      req_q      <= req;
      taken_q    <= src_taken;
      cost_one_q <= src_cost_one;
      cost_two_q <= src_cost_two;
      line_q     <= line;
    end
  end

endmodule
