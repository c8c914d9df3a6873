// Packer weighted round robin

module qd_txpk_arb
  import qd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            lsm_tx_adv,
    input  logic                            lsm_pk_flush,
    input  logic [PROTOS-1:0][WEIGHT_W-1:0] cfg_weight_proto,
    input  logic [C_SRCS-1:0][WEIGHT_W-1:0] cfg_weight_coh,
    input  logic [  SRCS-1:0]               src_request,
    input  logic [  SRCS-1:0]               src_eligible,
    output logic [  SRCS-1:0]               take_winner
);

  // Each group (protocols, coherent sources, AXI sources) keeps a holder and the turns it has used. A source
  // that requests but whose head does not fit keeps its turn while others fill the flit, and it fits at the
  // latest at the start of the next flit. The turn passes over a source only when it does not request.
  localparam int unsigned GROUP_MAX = 4;
  localparam int unsigned IDX_W = $clog2(GROUP_MAX);
  localparam int unsigned A_SRCS = 3;
  localparam int unsigned AXI_BASE = 32'(SRC_A_REQ);

  typedef struct packed {
    logic             found;
    logic [IDX_W-1:0] index;
  } pick_t;

  typedef struct packed {
    logic [IDX_W-1:0]    hold;
    logic [WEIGHT_W-1:0] used;
  } turn_t;

  function automatic pick_t rotate_pick(logic [GROUP_MAX-1:0] bits, logic [IDX_W-1:0] start,
                                        int unsigned size);
    pick_t result;
    result = '0;
    for (int unsigned offset = size; offset > 0; offset--) begin
      logic [IDX_W:0] wrapped;
      wrapped = (IDX_W + 1)'(start) + (IDX_W + 1)'(offset - 1);
      if (wrapped >= (IDX_W + 1)'(size)) begin
        wrapped = wrapped - (IDX_W + 1)'(size);
      end
      if (bits[wrapped[IDX_W-1:0]]) begin
        result = '{found: 1'b1, index: wrapped[IDX_W-1:0]};
      end
    end
    return result;
  endfunction

  // Move the turn to the first requester, then count a win by it
  function automatic turn_t advance(turn_t turn, logic [IDX_W-1:0] lead, logic [IDX_W-1:0] win,
                                    logic [WEIGHT_W-1:0] weight, int unsigned size);
    turn_t                result;
    logic  [WEIGHT_W-1:0] used;
    logic  [WEIGHT_W-1:0] turns;

    used   = (lead == turn.hold) ? turn.used : '0;
    turns  = (weight == '0) ? WEIGHT_W'(1) : weight;
    result = '{hold: lead, used: used};
    if (win == lead) begin
      if (used + WEIGHT_W'(1) >= turns) begin
        result.hold = (32'(lead) == size - 1) ? '0 : lead + IDX_W'(1);
        result.used = '0;
      end else begin
        result.used = used + WEIGHT_W'(1);
      end
    end
    return result;
  endfunction

  turn_t                 proto_turn_q;
  turn_t                 coh_turn_q;
  turn_t                 axi_turn_q;
  turn_t                 proto_turn_d;
  turn_t                 coh_turn_d;
  turn_t                 axi_turn_d;

  logic  [GROUP_MAX-1:0] proto_request;
  logic  [GROUP_MAX-1:0] proto_eligible;
  logic  [GROUP_MAX-1:0] coh_request;
  logic  [GROUP_MAX-1:0] coh_eligible;
  logic  [GROUP_MAX-1:0] axi_request;
  logic  [GROUP_MAX-1:0] axi_eligible;
  pick_t                 proto_lead;
  pick_t                 proto_win;
  pick_t                 coh_lead;
  pick_t                 coh_win;
  pick_t                 axi_lead;
  pick_t                 axi_win;
  logic  [   PROTOS-1:0] proto_pick;
  logic  [   C_SRCS-1:0] coh_pick;
  logic  [   A_SRCS-1:0] axi_pick;
  logic  [ WEIGHT_W-1:0] proto_weight;
  logic  [ WEIGHT_W-1:0] coh_weight;

  // Gather requests and eligibility by group
  assign coh_request = src_request[C_SRCS-1:0];
  assign coh_eligible = src_eligible[C_SRCS-1:0];
  assign axi_request = {1'b0, src_request[AXI_BASE+:A_SRCS]};
  assign axi_eligible = {1'b0, src_eligible[AXI_BASE+:A_SRCS]};
  assign proto_request = {1'b0, src_request[SRC_S_DAT], |axi_request, |coh_request};
  assign proto_eligible = {1'b0, src_eligible[SRC_S_DAT], |axi_eligible, |coh_eligible};

  // Rotate from each holder to the first requester and the first eligible
  assign proto_lead = rotate_pick(proto_request, proto_turn_q.hold, PROTOS);
  assign proto_win  = rotate_pick(proto_eligible, proto_turn_q.hold, PROTOS);
  assign coh_lead   = rotate_pick(coh_request, coh_turn_q.hold, C_SRCS);
  assign coh_win    = rotate_pick(coh_eligible, coh_turn_q.hold, C_SRCS);
  assign axi_lead   = rotate_pick(axi_request, axi_turn_q.hold, A_SRCS);
  assign axi_win    = rotate_pick(axi_eligible, axi_turn_q.hold, A_SRCS);

  always_comb begin
    proto_pick = '0;
    coh_pick   = '0;
    axi_pick   = '0;
    for (int unsigned index = 0; index < GROUP_MAX; index++) begin
      if (index < PROTOS) begin
        proto_pick[index] = proto_win.found && (proto_win.index == IDX_W'(index));
      end
      if (index < C_SRCS) begin
        coh_pick[index] = coh_win.found && (coh_win.index == IDX_W'(index));
      end
      if (index < A_SRCS) begin
        axi_pick[index] = axi_win.found && (axi_win.index == IDX_W'(index));
      end
    end
  end

  assign take_winner = {
    proto_pick[PROTO_STR],
    axi_pick & {A_SRCS{proto_pick[PROTO_AXI]}},
    coh_pick & {C_SRCS{proto_pick[PROTO_COH]}}
  };

  // Look up the weights of the groups' first requesters
  always_comb begin
    case (proto_lead.index)
      IDX_W'(PROTO_AXI): proto_weight = cfg_weight_proto[PROTO_AXI];
      IDX_W'(PROTO_STR): proto_weight = cfg_weight_proto[PROTO_STR];
      default:           proto_weight = cfg_weight_proto[PROTO_COH];
    endcase
  end

  assign coh_weight = cfg_weight_coh[coh_lead.index];

  // Advance the turns of the groups that took part in this take
  always_comb begin
    proto_turn_d = proto_turn_q;
    coh_turn_d   = coh_turn_q;
    axi_turn_d   = axi_turn_q;
    if (proto_win.found && proto_lead.found) begin
      proto_turn_d = advance(proto_turn_q, proto_lead.index, proto_win.index, proto_weight, PROTOS);
    end
    if (proto_pick[PROTO_COH] && coh_lead.found) begin
      coh_turn_d = advance(coh_turn_q, coh_lead.index, coh_win.index, coh_weight, C_SRCS);
    end
    if (proto_pick[PROTO_AXI] && axi_lead.found) begin
      axi_turn_d = advance(axi_turn_q, axi_lead.index, axi_win.index, WEIGHT_W'(1), A_SRCS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_turn_q <= '0;
      coh_turn_q   <= '0;
      axi_turn_q   <= '0;
    end else if (lsm_pk_flush) begin
      proto_turn_q <= '0;
      coh_turn_q   <= '0;
      axi_turn_q   <= '0;
    end else if (lsm_tx_adv) begin
      proto_turn_q <= proto_turn_d;
      coh_turn_q   <= coh_turn_d;
      axi_turn_q   <= axi_turn_d;
    end
  end

endmodule
