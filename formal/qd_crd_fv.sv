// Formal harness for qd_crd

module qd_crd_fv
  import qd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              role,
    input logic     [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit,
    input logic                              pk_crd_ret_taken,
    input logic     [POOLS-1:0][ HELD_W-1:0] pk_crd_held,
    input logic                              up_crd_ret_valid,
    input logic     [POOLS-1:0][  RET_W-1:0] up_crd_ret,
    input logic     [POOLS-1:0]              up_crd_partial,
    input logic     [POOLS-1:0][        1:0] cp_crd_free,
    input logic     [POOLS-1:0][  CRD_W-1:0] cp_crd_avail,
    input logic                              lsm_crd_snap,
    input logic                              lsm_crd_load_valid,
    input qd_pool_e                          lsm_crd_load_pool,
    input logic     [CRD_W-1:0]              lsm_crd_load_count,
    input logic                              lsm_crd_clear
);

  // Ghost counts are wide enough that no legal sequence wraps them
  localparam int unsigned GHOST_W = CRD_W + 2;

  logic [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail;
  logic [POOLS-1:0][  RET_W-1:0] crd_pk_ret;
  logic                          crd_pk_ret_pending;
  logic [POOLS-1:0][  CRD_W-1:0] crd_lsm_init;
  logic                          crd_lsm_overflow;

  logic                          started_q = 1'b0;
  logic                          role_q;
  logic [POOLS-1:0][GHOST_W-1:0] outstanding_q;
  logic [POOLS-1:0][GHOST_W-1:0] owed_ghost_q;
  logic [POOLS-1:0]              loaded_q;
  logic [POOLS-1:0][GHOST_W-1:0] peer_size;
  logic [POOLS-1:0][GHOST_W-1:0] own_size;
  logic [POOLS-1:0]              load_hit;

  qd_crd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .role              (role),
      .crd_pk_avail      (crd_pk_avail),
      .pk_crd_debit      (pk_crd_debit),
      .crd_pk_ret        (crd_pk_ret),
      .crd_pk_ret_pending(crd_pk_ret_pending),
      .pk_crd_ret_taken  (pk_crd_ret_taken),
      .pk_crd_held       (pk_crd_held),
      .up_crd_ret_valid  (up_crd_ret_valid),
      .up_crd_ret        (up_crd_ret),
      .up_crd_partial    (up_crd_partial),
      .cp_crd_free       (cp_crd_free),
      .cp_crd_avail      (cp_crd_avail),
      .lsm_crd_snap      (lsm_crd_snap),
      .crd_lsm_init      (crd_lsm_init),
      .lsm_crd_load_valid(lsm_crd_load_valid),
      .lsm_crd_load_pool (lsm_crd_load_pool),
      .lsm_crd_load_count(lsm_crd_load_count),
      .lsm_crd_clear     (lsm_crd_clear),
      .crd_lsm_overflow  (crd_lsm_overflow)
  );

  // Start in reset with the role strap fixed
  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk) role_q <= role;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (role == role_q);
  end

  // Size the pools of both dies
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      peer_size[pool] = GHOST_W'(pool_entries(qd_pool_e'(pool), !role));
      own_size[pool]  = GHOST_W'(pool_entries(qd_pool_e'(pool), role));
      load_hit[pool]  = lsm_crd_load_valid && (lsm_crd_load_pool == qd_pool_e'(pool));
    end
  end

  // Keep the packer, the peer and the link state machine to their rules. The packer spends at most
  // two credits a pool a cycle, never more than it holds, and takes no returns in a snapshot
  // cycle. Its held count includes its pending debit. The peer returns only what it was sent and
  // loads no more than its pool. Its frees never exceed the entries that the own pool holds.
  always_comb begin
    if (rst_n) begin
      assume (!(lsm_crd_snap && pk_crd_ret_taken));
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        assume (pk_crd_debit[pool] <= DEBIT_W'(2));
        assume (GHOST_W'(pk_crd_debit[pool]) <= GHOST_W'(u_dut.credit_q[pool]));
        assume (HELD_W'(pk_crd_debit[pool]) <= pk_crd_held[pool]);
        if (load_hit[pool]) begin
          assume (GHOST_W'(lsm_crd_load_count) <= peer_size[pool]);
          assume (lsm_crd_load_count >= CRD_W'(pk_crd_held[pool]));
          assume (!up_crd_ret_valid || up_crd_ret[pool] == '0);
        end
        if (up_crd_ret_valid) begin
          assume (GHOST_W'(up_crd_ret[pool]) <= outstanding_q[pool]);
        end
        assume (owed_ghost_q[pool] + GHOST_W'(cp_crd_free[pool]) <= own_size[pool]);
      end
    end
  end

  // Count the credits outstanding at the peer and the returns owed to it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      owed_ghost_q  <= '0;
      loaded_q      <= '0;
    end else if (lsm_crd_clear) begin
      loaded_q <= '1;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        outstanding_q[pool] <= peer_size[pool];
        owed_ghost_q[pool]  <= '0;
      end
    end else begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (load_hit[pool]) begin
          loaded_q[pool] <= 1'b1;
          outstanding_q[pool] <= peer_size[pool] - GHOST_W'(lsm_crd_load_count) + GHOST_W'(pk_crd_held[pool]);
        end else begin
          outstanding_q[pool] <= outstanding_q[pool] + GHOST_W'(pk_crd_debit[pool]) -
              (up_crd_ret_valid ? GHOST_W'(up_crd_ret[pool]) : '0);
        end
        if (lsm_crd_snap) begin
          owed_ghost_q[pool] <= GHOST_W'(cp_crd_free[pool]);
        end else begin
          owed_ghost_q[pool] <= owed_ghost_q[pool] + GHOST_W'(cp_crd_free[pool]) -
              (pk_crd_ret_taken ? GHOST_W'(crd_pk_ret[pool]) : '0);
        end
      end
    end
  end

  // The stored count, which the pending debit has not reached yet, plus the credits outstanding make up the
  // peer's pool once a load or a clear has set it. The flags show the count net of the pending debit.
  always_comb begin
    if (rst_n) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        assert (outstanding_q[pool] <= peer_size[pool]);
        if (loaded_q[pool]) begin
          assert (GHOST_W'(u_dut.credit_q[pool]) + outstanding_q[pool] == peer_size[pool]);
        end else begin
          assert (u_dut.credit_q[pool] == '0 && outstanding_q[pool] == '0);
        end
        for (int unsigned level = 0; level < AVAIL_W; level++) begin
          assert (crd_pk_avail[pool][level] ==
                  (GHOST_W'(u_dut.credit_q[pool]) >= GHOST_W'(pk_crd_debit[pool]) + GHOST_W'(level + 1)));
        end
      end
    end
  end

  // Every freed entry is returned once, and a flit never offers more than is owed
  always_comb begin
    if (rst_n) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        assert (GHOST_W'(crd_pk_ret[pool]) <= owed_ghost_q[pool]);
        assert (GHOST_W'(u_dut.owed_q[pool]) + GHOST_W'(u_dut.freed_q[pool]) == owed_ghost_q[pool]);
      end
      assert (crd_pk_ret_pending == (owed_ghost_q != '0));
      assert (!crd_lsm_overflow);
    end
  end

endmodule
