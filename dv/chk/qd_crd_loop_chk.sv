// Credit loop checker for qd_crd

module qd_crd_loop_chk
  import qd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              role,
    input logic     [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail,
    input logic     [POOLS-1:0][    CRD_W:0] credit_q,
    input logic     [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    input logic     [POOLS-1:0][  RET_W-1:0] crd_pk_ret,
    input logic                              crd_pk_ret_pending,
    input logic                              pk_crd_ret_taken,
    input logic     [POOLS-1:0][ HELD_W-1:0] pk_crd_held,
    input logic                              up_crd_ret_valid,
    input logic     [POOLS-1:0][  RET_W-1:0] up_crd_ret,
    input logic     [POOLS-1:0][        1:0] cp_crd_free,
    input logic                              lsm_crd_snap,
    input logic                              lsm_crd_load_valid,
    input qd_pool_e                          lsm_crd_load_pool,
    input logic     [CRD_W-1:0]              lsm_crd_load_count,
    input logic                              lsm_crd_clear
);

  int               outstanding[POOLS];
  int               owed       [POOLS];
  int               peer_size  [POOLS];
  logic [POOLS-1:0] loaded;
  logic [POOLS-1:0] broken;
  logic [POOLS-1:0] load_hit;

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      peer_size[pool] = int'(pool_entries(qd_pool_e'(pool), !role));
      load_hit[pool]  = lsm_crd_load_valid && (lsm_crd_load_pool == qd_pool_e'(pool));
    end
  end

  // Count the credits outstanding at the peer and the returns owed to it. The debit in pk_crd_debit is not
  // outstanding yet, and a load takes it off through pk_crd_held. A test that makes the peer return more than
  // it holds stops the pool's checks until the link clears the pools.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
      broken <= '0;
      for (int pool = 0; pool < POOLS; pool++) begin
        outstanding[pool] <= 0;
        owed[pool]        <= 0;
      end
    end else if (lsm_crd_clear) begin
      loaded <= '1;
      broken <= '0;
      for (int pool = 0; pool < POOLS; pool++) begin
        outstanding[pool] <= peer_size[pool];
        owed[pool]        <= 0;
      end
    end else begin
      for (int pool = 0; pool < POOLS; pool++) begin
        if (load_hit[pool]) begin
          loaded[pool] <= 1'b1;
          outstanding[pool] <= peer_size[pool] - int'(lsm_crd_load_count) + int'(pk_crd_held[pool]);
        end else begin
          outstanding[pool] <= outstanding[pool] + int'(pk_crd_debit[pool]) -
              (up_crd_ret_valid ? int'(up_crd_ret[pool]) : 0);
        end
        if (up_crd_ret_valid && int'(up_crd_ret[pool]) > outstanding[pool]) begin
          broken[pool] <= 1'b1;
        end
        if (lsm_crd_snap) begin
          owed[pool] <= int'(cp_crd_free[pool]);
        end else begin
          owed[pool] <= owed[pool] + int'(cp_crd_free[pool]) -
              (pk_crd_ret_taken ? int'(crd_pk_ret[pool]) : 0);
        end
      end
    end
  end

  // Qualify with the sampled broken flag, never in disable iff. A clear resets the flag and the counts at the
  // same edge, and disable iff reads the flag's new value against the old counts.
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    // The stored count, which the pending debit has not reached yet, plus the credits outstanding make up the
    // peer's pool
    a_crd_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        !broken[pool] |-> outstanding[pool] >= 0 && outstanding[pool] <= peer_size[pool]);

    a_crd_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        !broken[pool] && loaded[pool] |-> int'(credit_q[pool]) + outstanding[pool] == peer_size[pool]);

    a_crd_unloaded :
    assert property (@(posedge clk) disable iff (!rst_n)
        !broken[pool] && !loaded[pool] |-> credit_q[pool] == '0 && crd_pk_avail[pool] == '0 &&
        outstanding[pool] == 0);

    // The pending debit never takes the count below zero
    a_crd_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        !broken[pool] && loaded[pool] |-> int'(credit_q[pool]) >= int'(pk_crd_debit[pool]));

    // Returns on offer never exceed those owed
    a_crd_return_owed :
    assert property (@(posedge clk) disable iff (!rst_n) int'(crd_pk_ret[pool]) <= owed[pool]);
  end

  a_crd_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_pk_ret_pending == (owed.sum() with (int'(item != 0)) != 0));

endmodule

bind qd_crd qd_crd_loop_chk u_qd_crd_loop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .role              (role),
    .crd_pk_avail      (crd_pk_avail),
    .credit_q          (credit_q),
    .pk_crd_debit      (pk_crd_debit),
    .crd_pk_ret        (crd_pk_ret),
    .crd_pk_ret_pending(crd_pk_ret_pending),
    .pk_crd_ret_taken  (pk_crd_ret_taken),
    .pk_crd_held       (pk_crd_held),
    .up_crd_ret_valid  (up_crd_ret_valid),
    .up_crd_ret        (up_crd_ret),
    .cp_crd_free       (cp_crd_free),
    .lsm_crd_snap      (lsm_crd_snap),
    .lsm_crd_load_valid(lsm_crd_load_valid),
    .lsm_crd_load_pool (lsm_crd_load_pool),
    .lsm_crd_load_count(lsm_crd_load_count),
    .lsm_crd_clear     (lsm_crd_clear)
);
