// Packer definitions

package qd_txpk_pkg;

  import qd_pkg::*;

  // Frame sizes
  localparam int unsigned ENTRIES = CLASS_MAX;
  localparam int unsigned ENT_W = 2;
  localparam int unsigned CNT_W = 3;
  localparam int unsigned LINES = 4;
  localparam int unsigned LINE_IDX_W = 2;
  localparam int unsigned LINE_CNT_W = 3;
  localparam int unsigned KEY_W = 5;
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned GRAN_W = 2;
  localparam int unsigned POS_W = 6;

  // A source gives up to two messages a take, so the fit reads the credit flags of one and two credits
  localparam int unsigned TAKE_MAX = 2;

  // Space is counted in half-slots. A frame may run past the flit by one line's data slots.
  localparam int unsigned USED_W = 6;
  localparam int unsigned COST_W = 5;
  localparam int unsigned SUM_W = 8;
  localparam int unsigned LEFT_W = SUM_W + 1;
  localparam logic [USED_W-1:0] FLIT_HALVES = USED_W'(2 * SLOTS);
  localparam logic [USED_W-1:0] STRADDLE_HALVES = USED_W'(2 * (SLOTS + LINE_SLOTS));

  // Sources whose messages take a full slot, and the one whose requests may carry a byte mask
  localparam logic [SRCS-1:0] SRC_FULL = SRCS'((1 << SRC_C_REQ) | (1 << SRC_C_SNP) | (1 << SRC_A_REQ));
  localparam int unsigned SRC_MASKED = 32'(SRC_C_REQ);

  // Pools of each source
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
  localparam logic [SRCS-1:0] SRC_LINE = SRCS'((1 << SRC_C_REQ) | (1 << SRC_C_DAT) | (1 << SRC_A_REQ) |
      (1 << SRC_A_DAT) | (1 << SRC_S_DAT));

  function automatic qd_pool_e src_line_pool(int unsigned source);
    return (source == 32'(SRC_C_REQ)) ? POOL_C_WD : POOL_A_WD;
  endfunction

  // Protocol of each source
  function automatic int unsigned src_proto(int unsigned source);
    if (source < C_SRCS) begin
      return PROTO_COH;
    end
    return (source < 32'(SRC_S_DAT)) ? PROTO_AXI : PROTO_STR;
  endfunction

  // Place of each source in the slot layout: full-slot sources first, then half-slot sources
  localparam int unsigned FULL_SRCS = 3;
  localparam int unsigned HALF_SRCS = 5;
  localparam int unsigned FULL_ORDER[FULL_SRCS] = '{32'(SRC_C_REQ), 32'(SRC_C_SNP), 32'(SRC_A_REQ)};
  localparam int unsigned HALF_ORDER[HALF_SRCS] = '{
      32'(SRC_C_RSP),
      32'(SRC_C_DAT),
      32'(SRC_A_RSP),
      32'(SRC_A_DAT),
      32'(SRC_S_DAT)
  };

  function automatic logic [SRC_W-1:0] src_rank(int unsigned source);
    for (int unsigned index = 0; index < FULL_SRCS; index++) begin
      if (FULL_ORDER[index] == source) begin
        return SRC_W'(index);
      end
    end
    for (int unsigned index = 0; index < HALF_SRCS; index++) begin
      if (HALF_ORDER[index] == source) begin
        return SRC_W'(FULL_SRCS + index);
      end
    end
    return '0;
  endfunction

  // Count the half-slots of a message, with a whole slot for a mask
  function automatic logic [COST_W-1:0] msg_cost(logic full, logic line, logic ext);
    logic [COST_W-1:0] cost;
    cost = full ? COST_W'(2) : COST_W'(1);
    if (full && ext) begin
      cost = cost + COST_W'(2);
    end
    if (line) begin
      cost = cost + COST_W'(2 * LINE_SLOTS);
    end
    return cost;
  endfunction

  // Data slots a frame of this size leaves to the next flit
  function automatic logic [CARRY_W-1:0] carry_of(logic [USED_W-1:0] used);
    logic [USED_W-1:0] over;
    over = used - FLIT_HALVES + USED_W'(1);
    return (used > FLIT_HALVES) ? CARRY_W'(over >> 1) : '0;
  endfunction

  // Slot content chosen by the plan
  typedef enum logic [2:0] {
    SEL_NONE  = 3'd0,
    SEL_CARRY = 3'd1,
    SEL_LINE  = 3'd2,
    SEL_FULL  = 3'd3,
    SEL_MASK  = 3'd4,
    SEL_HALF  = 3'd5
  } qd_pk_sel_e;

  typedef struct packed {
    qd_pk_sel_e            kind;
    logic [SRC_W-1:0]      src;
    logic [ENT_W-1:0]      ent;
    logic                  hi_valid;
    logic [SRC_W-1:0]      hi_src;
    logic [ENT_W-1:0]      hi_ent;
    logic [LINE_IDX_W-1:0] line;
    logic [GRAN_W-1:0]     gran;
  } qd_pk_sel_t;

  // Layout of a planned frame: where each run of messages starts, and the lines in the order of their headers
  typedef struct packed {
    logic [CARRY_W-1:0]               carry;
    logic [CNT_W-1:0]                 req_count;
    logic [ENTRIES-1:0]               req_ext;
    logic [ENTRIES-1:0][POS_W-1:0]    req_slot;
    logic [FULL_SRCS:0][POS_W-1:0]    full_base;
    logic [HALF_SRCS:0][POS_W-1:0]    half_base;
    logic [POS_W-1:0]                 data_base;
    logic [LINE_CNT_W-1:0]            lines;
    logic [LINES-1:0][LINE_IDX_W-1:0] rank_line;
  } qd_pk_base_t;

endpackage
