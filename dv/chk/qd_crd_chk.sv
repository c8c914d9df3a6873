// Credit pool checks

module qd_crd_chk
  import qd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              role,
    input logic     [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail,
    input logic     [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    input logic     [POOLS-1:0][  RET_W-1:0] crd_pk_ret,
    input logic                              crd_pk_ret_pending,
    input logic                              pk_crd_ret_taken,
    input logic     [POOLS-1:0][ HELD_W-1:0] pk_crd_held,
    input logic                              up_crd_ret_valid,
    input logic     [POOLS-1:0][  RET_W-1:0] up_crd_ret,
    input logic     [POOLS-1:0]              up_crd_partial,
    input logic     [POOLS-1:0][        1:0] cp_crd_free,
    input logic     [POOLS-1:0][  CRD_W-1:0] cp_crd_avail,
    input logic                              lsm_crd_snap,
    input logic     [POOLS-1:0][  CRD_W-1:0] crd_lsm_init,
    input logic                              lsm_crd_load_valid,
    input qd_pool_e                          lsm_crd_load_pool,
    input logic     [CRD_W-1:0]              lsm_crd_load_count,
    input logic                              lsm_crd_clear,
    input logic                              crd_lsm_overflow,
    input logic     [POOLS-1:0][CRD_W:0]     credit_q
);

  localparam int MAX_ENTRIES = 256;
  localparam int RET_MAX = 7;

  int unsigned failures = 0;

  // Peer's pool sizes, as in the table of advertised receive entries
  localparam int HOST_SIZES[POOLS] = '{0, 0, 64, 256, 256, 128, 128, 128, 128, 256};
  localparam int HOME_SIZES[POOLS] = '{256, 256, 0, 64, 64, 128, 128, 128, 128, 256};

  // Independent count of the credits before the pending debit, and of the returns owed. The unit offers the
  // frees of the last cycle a cycle later.
  int               credit_ghost[POOLS];
  int               owed_ghost  [POOLS];
  int               freed_ghost [POOLS];
  int               spendable   [POOLS];
  logic [POOLS-1:0] above_ghost;
  logic [POOLS-1:0][AVAIL_W-1:0] avail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        credit_ghost[pool] <= 0;
        owed_ghost[pool]   <= 0;
        freed_ghost[pool]  <= 0;
      end
    end else if (lsm_crd_clear) begin
      for (int pool = 0; pool < POOLS; pool++) begin
        credit_ghost[pool] <= 0;
        owed_ghost[pool]   <= 0;
        freed_ghost[pool]  <= 0;
      end
    end else begin
      for (int pool = 0; pool < POOLS; pool++) begin
        freed_ghost[pool] <= int'(cp_crd_free[pool]);
        if (lsm_crd_load_valid && lsm_crd_load_pool == qd_pool_e'(pool)) begin
          credit_ghost[pool] <= int'(lsm_crd_load_count) - int'(pk_crd_held[pool]);
        end else begin
          credit_ghost[pool] <= credit_ghost[pool] - int'(pk_crd_debit[pool]) +
              (up_crd_ret_valid ? int'(up_crd_ret[pool]) : 0);
        end
        if (lsm_crd_snap) begin
          owed_ghost[pool] <= int'(cp_crd_free[pool]);
        end else begin
          owed_ghost[pool] <= owed_ghost[pool] + int'(cp_crd_free[pool]) -
              (pk_crd_ret_taken ? int'(crd_pk_ret[pool]) : 0);
        end
      end
    end
  end

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      spendable[pool]   = credit_ghost[pool] - int'(pk_crd_debit[pool]);
      above_ghost[pool] = spendable[pool] > ((role == ROLE_HOST) ? HOME_SIZES[pool] : HOST_SIZES[pool]);
    end
  end

  // Keep the flags that the packer's last take saw
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
    end else begin
      avail_q <= crd_pk_avail;
    end
  end

  // Tell how many credits the flags show, up to their four
  function automatic int shown(logic [AVAIL_W-1:0] avail);
    shown = 0;
    for (int level = 0; level < AVAIL_W; level++) begin
      if (avail[level]) begin
        shown = level + 1;
      end
    end
  endfunction

  // The stored count follows loads, debits and returns, and the flags show it net of the pending debit
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (credit_ghost[pool] >= 0 && credit_ghost[pool] < 512) |-> int'(credit_q[pool]) == credit_ghost[pool])
    else begin
      failures++;
      $error("pool %0d: count %0d, expected %0d", pool, credit_q[pool], credit_ghost[pool]);
    end

    a_credit_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      (spendable[pool] >= 0 && spendable[pool] < 512) |->
        shown(crd_pk_avail[pool]) == ((spendable[pool] > AVAIL_W) ? AVAIL_W : spendable[pool]) &&
        crd_pk_avail[pool] == AVAIL_W'((1 << shown(crd_pk_avail[pool])) - 1))
    else begin
      failures++;
      $error("pool %0d: flags %b, expected %0d credits", pool, crd_pk_avail[pool], spendable[pool]);
    end

    // The take of the last cycle saw its credits in the flags
    a_no_overspend :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pk_crd_debit[pool]) <= shown(avail_q[pool]))
    else begin
      failures++;
      $error("pool %0d: debit %0d above the %0d credits shown", pool, pk_crd_debit[pool], shown(avail_q[pool]));
    end

    a_quiet_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lsm_crd_load_valid && lsm_crd_load_pool == qd_pool_e'(pool)) |->
        !(up_crd_ret_valid && up_crd_ret[pool] != '0))
    else begin
      failures++;
      $error("pool %0d: return in the load cycle", pool);
    end

    // One source is taken a cycle, at most two lanes, so a pool never loses more than two credits a cycle
    a_debit_two :
    assert property (@(posedge clk) disable iff (!rst_n) pk_crd_debit[pool] <= DEBIT_W'(2))
    else begin
      failures++;
      $error("pool %0d: debit of %0d in one cycle", pool, pk_crd_debit[pool]);
    end

    a_return_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(crd_pk_ret[pool]) == ((owed_ghost[pool] - freed_ghost[pool] > RET_MAX) ? RET_MAX :
          owed_ghost[pool] - freed_ghost[pool]))
    else begin
      failures++;
      $error("pool %0d: offers %0d returns, owes %0d of which %0d were freed in the last cycle", pool,
             crd_pk_ret[pool], owed_ghost[pool], freed_ghost[pool]);
    end

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      owed_ghost[pool] >= 0 && owed_ghost[pool] <= MAX_ENTRIES)
    else begin
      failures++;
      $error("pool %0d: %0d returns owed", pool, owed_ghost[pool]);
    end

    a_init_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
      lsm_crd_snap && !lsm_crd_clear |=>
        crd_lsm_init[pool] == $past(
        cp_crd_avail[pool] - CRD_W'(up_crd_partial[pool])
    ))
    else begin
      failures++;
      $error("pool %0d: CRD_INIT count %0d does not match the snapshot", pool, crd_lsm_init[pool]);
    end
  end

  // Every payload flit takes the returns on offer, which are all zero when none are owed
  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    pk_crd_ret_taken && !crd_pk_ret_pending |-> crd_pk_ret == '0)
  else begin
    failures++;
    $error("returns offered with none owed");
  end

  a_take_snap :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_crd_snap |-> !pk_crd_ret_taken)
  else begin
    failures++;
    $error("returns taken in the snapshot cycle");
  end

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_pk_ret_pending == (owed_ghost.sum() with (int'(item != 0)) != 0))
  else begin
    failures++;
    $error("pending flag disagrees with the returns owed");
  end

  // A count above the peer's pool size is reported in the next cycle
  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lsm_crd_clear ##1 !lsm_crd_clear |-> crd_lsm_overflow == $past(
      |above_ghost
  ))
  else begin
    failures++;
    $error("credit overflow flag is %0d", crd_lsm_overflow);
  end

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) crd_lsm_overflow);

  c_return_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
    crd_pk_ret_pending && crd_pk_ret[POOL_C_RSP] == 3'd7);

  // Debit arriving in a pool's CRD_INIT load cycle
  logic [POOLS-1:0] load_debit;

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      load_debit[pool] = lsm_crd_load_valid && lsm_crd_load_pool == qd_pool_e'(pool) && pk_crd_debit[pool] != '0;
    end
  end

  c_load_debit_c_req :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_C_REQ]);

  c_load_debit_c_wd :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_C_WD]);

  c_load_debit_c_snp :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_C_SNP]);

  c_load_debit_c_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_C_RSP]);

  c_load_debit_c_dat :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_C_DAT]);

  c_load_debit_a_req :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_A_REQ]);

  c_load_debit_a_wd :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_A_WD]);

  c_load_debit_a_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_A_RSP]);

  c_load_debit_a_dat :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_A_DAT]);

  c_load_debit_s_dat :
  cover property (@(posedge clk) disable iff (!rst_n) load_debit[POOL_S_DAT]);

endmodule

bind qd_crd qd_crd_chk u_crd_chk (.*);
