// Checker for the AXI burst table

module qd_axib_tab_chk
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [  BURSTS-1:0]                  ent_valid_q,
    input logic [  BURSTS-1:0][   AXI_ID_W-1:0] ent_id_q,
    input logic [  BURSTS-1:0][BURST_IDX_W-1:0] ent_wait_q,
    input logic [  BURSTS-1:0]                  ent_head_q,
    input logic [  BURSTS-1:0]                  ent_bad_q,
    input logic [ AXI_IDS-1:0]                  id_head_q,
    input logic [  OPEN_W-1:0]                  open_q,
    input logic                                 alloc_pend_q,
    input logic [ AXI_IDS-1:0][     OPEN_W-1:0] id_open_q,
    input logic                                 free_q,
    input logic [AXI_ID_W-1:0]                  free_id_q,
    input logic                                 free,
    input logic                                 close
);

  logic [AXI_IDS-1:0]             head_seen;
  logic [AXI_IDS-1:0]             id_used;
  logic                           head_missing;
  logic [ BURSTS-1:0]             head_want;
  logic [AXI_IDS-1:0]             id_head_want;
  logic                           head_twice;
  logic [ OPEN_W-1:0]             valid_count;
  logic [AXI_IDS-1:0][OPEN_W-1:0] id_count;
  logic                           wait_bad;
  logic [AXI_IDS-1:0][OPEN_W-1:0] late_count;
  logic [ OPEN_W-1:0]             held_q;

  // Count bursts that left the table but are still open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + OPEN_W'(free) - OPEN_W'(close);
    end
  end

  // Count heads and entries per ID; the entry freed in the cycle before still counts for its ID
  always_comb begin
    late_count = '0;
    if (free_q) begin
      late_count[free_id_q] = OPEN_W'(1);
    end
    head_seen    = '0;
    head_want    = '0;
    id_head_want = '0;
    id_used      = '0;
    head_twice   = 1'b0;
    valid_count  = '0;
    id_count     = '0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      head_want[e] = ent_valid_q[e] && (ent_wait_q[e] == '0);
      if (head_want[e] && !ent_bad_q[e]) begin
        id_head_want[ent_id_q[e]] = 1'b1;
      end
      if (ent_valid_q[e]) begin
        id_used[ent_id_q[e]] = 1'b1;
        valid_count = valid_count + 1'b1;
        id_count[ent_id_q[e]] = id_count[ent_id_q[e]] + 1'b1;
        if (ent_wait_q[e] == '0) begin
          head_twice = head_twice || head_seen[ent_id_q[e]];
          head_seen[ent_id_q[e]] = 1'b1;
        end
      end
    end
    head_missing = 1'b0;
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      if (id_used[id] && !head_seen[id] && !(free_q && free_id_q == AXI_ID_W'(id))) begin
        head_missing = 1'b1;
      end
    end
    wait_bad = 1'b0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (ent_valid_q[e] && OPEN_W'(ent_wait_q[e]) >= id_count[ent_id_q[e]] + late_count[ent_id_q[e]]) begin
        wait_bad = 1'b1;
      end
    end
  end

  // One head per ID, and every wait count below the bursts of its ID
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) !head_twice);

  // The head flags follow the wait counts
  a_head_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ent_head_q == head_want);

  // The per-ID flags name exactly the IDs whose head is a supported burst
  a_id_head :
  assert property (@(posedge clk) disable iff (!rst_n) id_head_q == id_head_want);

  // Every ID with entries has its head, except in the cycle after one of its bursts was freed
  a_head_present :
  assert property (@(posedge clk) disable iff (!rst_n) !head_missing);

  a_wait_range :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_bad);

  // The per-ID counts match the table
  a_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) id_open_q == id_count + late_count);

  // Every open burst holds exactly one entry, or is the one burst whose last run has left the table
  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q == valid_count + OPEN_W'(alloc_pend_q) + held_q);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= OPEN_W'(1));

endmodule

bind qd_axib_tab qd_axib_tab_chk u_qd_axib_tab_chk (.*);
