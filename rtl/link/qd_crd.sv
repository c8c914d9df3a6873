// Credit pools

module qd_crd
  import qd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              role,
    output logic     [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail,
    input  logic     [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    output logic     [POOLS-1:0][  RET_W-1:0] crd_pk_ret,
    output logic                              crd_pk_ret_pending,
    input  logic                              pk_crd_ret_taken,
    input  logic     [POOLS-1:0][ HELD_W-1:0] pk_crd_held,
    input  logic                              up_crd_ret_valid,
    input  logic     [POOLS-1:0][  RET_W-1:0] up_crd_ret,
    input  logic     [POOLS-1:0]              up_crd_partial,
    input  logic     [POOLS-1:0][        1:0] cp_crd_free,
    input  logic     [POOLS-1:0][  CRD_W-1:0] cp_crd_avail,
    input  logic                              lsm_crd_snap,
    output logic     [POOLS-1:0][  CRD_W-1:0] crd_lsm_init,
    input  logic                              lsm_crd_load_valid,
    input  qd_pool_e                          lsm_crd_load_pool,
    input  logic     [CRD_W-1:0]              lsm_crd_load_count,
    input  logic                              lsm_crd_clear,
    output logic                              crd_lsm_overflow
);

  // One spare bit keeps a count that overflows from wrapping back into range. The packer debits a pool by two
  // at most, so the count is flagged at one to six credits and the pending debit selects four of the flags.
  localparam int unsigned SUM_W = CRD_W + 1;
  localparam int unsigned DEBIT_MAX = 2;
  localparam int unsigned LEVELS = AVAIL_W + DEBIT_MAX;
  localparam logic [RET_W-1:0] RET_MAX = {RET_W{1'b1}};
  localparam logic [POOLS-1:0][SUM_W-1:0] LESS_ONE_RESET = {POOLS{SUM_W'(0) - SUM_W'(1)}};
  localparam logic [POOLS-1:0][SUM_W-1:0] LESS_TWO_RESET = {POOLS{SUM_W'(0) - SUM_W'(2)}};

  logic [POOLS-1:0][  SUM_W-1:0] credit_d;
  logic [POOLS-1:0][  SUM_W-1:0] credit_q;
  logic [POOLS-1:0][  SUM_W-1:0] less_one_q;
  logic [POOLS-1:0][  SUM_W-1:0] less_two_q;
  logic [POOLS-1:0][ LEVELS-1:0] enough_d;
  logic [POOLS-1:0][ LEVELS-1:0] enough_q;
  logic [POOLS-1:0][  SUM_W-1:0] spendable;
  logic [POOLS-1:0][  CRD_W-1:0] limit;
  logic [POOLS-1:0]              load_hit;
  logic [POOLS-1:0]              above_limit;

  logic [POOLS-1:0][       1:0] freed_q;
  logic [POOLS-1:0][ CRD_W-1:0] owed_d;
  logic [POOLS-1:0][ CRD_W-1:0] owed_q;
  logic [POOLS-1:0][ RET_W-1:0] ret_d;
  logic [POOLS-1:0][ RET_W-1:0] ret_q;
  logic [POOLS-1:0][ CRD_W-1:0] owed_keep;
  logic [POOLS-1:0][ CRD_W-1:0] owed_sent;
  logic [POOLS-1:0][ RET_W-1:0] ret_keep;
  logic [POOLS-1:0][ RET_W-1:0] ret_sent;
  logic [POOLS-1:0]             owed_keep_any;
  logic [POOLS-1:0]             owed_sent_any;
  logic                         pending_d;
  logic                         pending_q;
  logic                         overflow_q;

  logic [POOLS-1:0][ CRD_W-1:0] init_q;

  // Decode the pool being loaded
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      load_hit[pool] = lsm_crd_load_valid && (lsm_crd_load_pool == qd_pool_e'(pool));
    end
  end

  // Take the pending debit off the stored count. The packer registers its debit, so it arrives early and only
  // selects among the count stored whole, less one and less two.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      spendable[pool] = pk_crd_debit[pool][1] ? less_two_q[pool] :
          (pk_crd_debit[pool][0] ? less_one_q[pool] : credit_q[pool]);
      credit_d[pool] = spendable[pool];
      if (up_crd_ret_valid) begin
        credit_d[pool] = credit_d[pool] + SUM_W'(up_crd_ret[pool]);
      end

      // Messages the packer debited before the load and has not sent yet take entries the peer counts as free.
      // The held count includes the pending debit, so the load replaces the count whatever that debit is, and
      // the debit is taken off once.
      if (load_hit[pool]) begin
        credit_d[pool] = SUM_W'(lsm_crd_load_count) - SUM_W'(pk_crd_held[pool]);
      end
    end
  end

  // Flag the next count at one to six credits
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      for (int unsigned level = 0; level < LEVELS; level++) begin
        enough_d[pool][level] = credit_d[pool] > SUM_W'(level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q   <= '0;
      less_one_q <= LESS_ONE_RESET;
      less_two_q <= LESS_TWO_RESET;
      enough_q   <= '0;
    end else if (lsm_crd_clear) begin
      credit_q   <= '0;
      less_one_q <= LESS_ONE_RESET;
      less_two_q <= LESS_TWO_RESET;
      enough_q   <= '0;
    end else begin
      credit_q <= credit_d;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        less_one_q[pool] <= credit_d[pool] - SUM_W'(1);
        less_two_q[pool] <= credit_d[pool] - SUM_W'(2);
      end
      enough_q <= enough_d;
    end
  end

  // Compare with the peer's pool size rather than the last load. A load after a retrain or link
  // reset advertises only the entries free at that time, and the returns of the others follow it.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      limit[pool]       = pool_entries(qd_pool_e'(pool), !role);
      above_limit[pool] = spendable[pool] > SUM_W'(limit[pool]);
    end
  end

  // Flag an overflow one cycle after the count, to keep the compare off the adder path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (lsm_crd_clear) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= |above_limit;
    end
  end

  // Register the entries freed at the ports, so that the owed counts start from flops. The returns follow the
  // frees a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else if (lsm_crd_clear) begin
      freed_q <= '0;
    end else begin
      freed_q <= cp_crd_free;
    end
  end

  // Returns owed to the peer. The packer decides late whether this cycle's flit takes the returns, so both
  // outcomes are prepared and the decision only selects one.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      owed_keep[pool] = owed_q[pool] + CRD_W'(freed_q[pool]);
      owed_sent[pool] = owed_keep[pool] - CRD_W'(ret_q[pool]);
      owed_d[pool] = pk_crd_ret_taken ? owed_sent[pool] : owed_keep[pool];

      // The snapshot already counts every entry freed before this cycle, and this cycle's frees wait in their
      // register
      if (lsm_crd_snap) begin
        owed_d[pool] = '0;
        owed_keep[pool] = '0;
        owed_sent[pool] = '0;
      end

      ret_keep[pool] = (owed_keep[pool] > CRD_W'(RET_MAX)) ? RET_MAX : owed_keep[pool][RET_W-1:0];
      ret_sent[pool] = (owed_sent[pool] > CRD_W'(RET_MAX)) ? RET_MAX : owed_sent[pool][RET_W-1:0];
      owed_keep_any[pool] = (owed_keep[pool] != '0);
      owed_sent_any[pool] = (owed_sent[pool] != '0);
    end
  end

  assign ret_d = pk_crd_ret_taken ? ret_sent : ret_keep;

  // Flag pending returns from the next owed counts and the next registered frees, so the flag leaves a flop
  assign pending_d = (pk_crd_ret_taken ? (|owed_sent_any) : (|owed_keep_any)) || (cp_crd_free != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q    <= '0;
      ret_q     <= '0;
      pending_q <= 1'b0;
    end else if (lsm_crd_clear) begin
      owed_q    <= '0;
      ret_q     <= '0;
      pending_q <= 1'b0;
    end else begin
      owed_q    <= owed_d;
      ret_q     <= ret_d;
      pending_q <= pending_d;
    end
  end

  // Advertised free entries, less those held by partly received lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
    end else if (lsm_crd_clear) begin
      init_q <= '0;
    end else if (lsm_crd_snap) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        init_q[pool] <= cp_crd_avail[pool] - CRD_W'(up_crd_partial[pool]);
      end
    end
  end

  // Show the flags net of the pending debit
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      crd_pk_avail[pool] = pk_crd_debit[pool][1] ? enough_q[pool][DEBIT_MAX+:AVAIL_W] :
          (pk_crd_debit[pool][0] ? enough_q[pool][1+:AVAIL_W] : enough_q[pool][0+:AVAIL_W]);
    end
  end

  assign crd_pk_ret         = ret_q;
  assign crd_pk_ret_pending = pending_q;
  assign crd_lsm_init       = init_q;
  assign crd_lsm_overflow   = overflow_q;

endmodule
