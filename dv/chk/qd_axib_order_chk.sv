// Per-ID order checker for the AXI burst table

module qd_axib_order_chk
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take,
    input logic [   AXI_ID_W-1:0] take_id,
    input logic [BURST_IDX_W-1:0] alloc_idx,
    input logic                   free,
    input logic [     BURSTS-1:0] free_hot,
    input logic [   AXI_ID_W-1:0] free_id,
    input logic [     BURSTS-1:0] ent_head_q
);

  logic [ BURSTS-1:0]               open_q;
  logic [ BURSTS-1:0][AXI_ID_W-1:0] id_q;
  logic [ BURSTS-1:0][  OPEN_W-1:0] ahead_q;
  logic [AXI_IDS-1:0][  OPEN_W-1:0] id_open_q;
  logic                             free_known;
  logic                             free_oldest;
  logic                             head_oldest;

  // Count the older open bursts of the same ID ahead of each entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      id_open_q <= '0;
    end else begin
      for (int unsigned e = 0; e < BURSTS; e++) begin
        if (free && free_hot[e]) begin
          open_q[e] <= 1'b0;
        end
      end
      if (take) begin
        open_q[alloc_idx] <= 1'b1;
      end
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        id_open_q[id] <= id_open_q[id] + OPEN_W'(take && take_id == AXI_ID_W'(id)) -
            OPEN_W'(free && free_id == AXI_ID_W'(id));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (take && alloc_idx == BURST_IDX_W'(e)) begin
        id_q[e]    <= take_id;
        ahead_q[e] <= id_open_q[take_id] - OPEN_W'(free && free_id == take_id);
      end else if (free && open_q[e] && !free_hot[e] && id_q[e] == free_id && ahead_q[e] != '0) begin
        ahead_q[e] <= ahead_q[e] - 1'b1;
      end
    end
  end

  // Compare the freed entry and the head flags with the counts
  always_comb begin
    free_known  = $onehot(free_hot) && |(free_hot & open_q);
    free_oldest = 1'b1;
    head_oldest = 1'b1;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (free_hot[e] && (id_q[e] != free_id)) begin
        free_known = 1'b0;
      end
      if (free_hot[e] && (ahead_q[e] != '0)) begin
        free_oldest = 1'b0;
      end
      if (ent_head_q[e] && open_q[e] && (ahead_q[e] != '0)) begin
        head_oldest = 1'b0;
      end
    end
  end

  // A freed entry holds an open burst of the freed ID
  a_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> free_known);

  // The responses of one ID leave in request order
  a_free_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> free_oldest);

  // Only the oldest open burst of an ID is its head
  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) head_oldest);

endmodule

bind qd_axib_tab qd_axib_order_chk u_qd_axib_order_chk (.*);
