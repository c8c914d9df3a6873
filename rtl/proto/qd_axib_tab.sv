// AXI burst table

module qd_axib_tab
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Address handshake
    input  logic                   take,
    input  logic [   AXI_ID_W-1:0] take_id,
    input  logic                   take_bad,
    output logic [BURST_IDX_W-1:0] take_idx,
    output logic                   full,

    // Entry filled in the cycle after the handshake
    output logic                   fill,
    output logic [BURST_IDX_W-1:0] fill_idx,

    // Head entry freed
    input logic                free,
    input logic [  BURSTS-1:0] free_hot,
    input logic [AXI_ID_W-1:0] free_id,

    // Burst no longer open
    input  logic close,
    output logic idle,

    // Entries
    output logic [ BURSTS-1:0]               ent_head,
    output logic [ BURSTS-1:0][AXI_ID_W-1:0] ent_id,
    output logic [ BURSTS-1:0]               ent_bad,
    output logic [AXI_IDS-1:0]               id_head,
    output logic                             free_late
);

  logic [     BURSTS-1:0]                  ent_valid_q;
  logic [     BURSTS-1:0]                  ent_busy_q;
  logic [     BURSTS-1:0]                  alloc_hot;
  logic [     BURSTS-1:0]                  fill_hot_q;
  logic [     BURSTS-1:0][   AXI_ID_W-1:0] ent_id_q;
  logic [     BURSTS-1:0][BURST_IDX_W-1:0] ent_wait_q;
  logic [     BURSTS-1:0]                  ent_head_q;
  logic [     BURSTS-1:0]                  ent_bad_q;
  logic [    AXI_IDS-1:0]                  id_head_q;
  logic                                    alloc_bad_q;
  logic                                    promote;
  logic [    AXI_IDS-1:0]                  id_none;
  logic [    AXI_IDS-1:0]                  id_one;
  logic                                    alloc_first;
  logic [     OPEN_W-1:0]                  open_q;
  logic [     OPEN_W-1:0]                  open_up;
  logic [     OPEN_W-1:0]                  open_down;
  logic [BURST_IDX_W-1:0]                  alloc_idx;
  logic [BURST_IDX_W-1:0]                  alloc_wait;
  logic [BURST_IDX_W-1:0]                  alloc_count;
  logic                                    alloc_pend_q;
  logic [BURST_IDX_W-1:0]                  alloc_idx_q;
  logic [   AXI_ID_W-1:0]                  alloc_id_q;
  logic [    AXI_IDS-1:0][     OPEN_W-1:0] id_open_q;
  logic                                    free_q;
  logic [   AXI_ID_W-1:0]                  free_id_q;

  // Reserve a free entry at the handshake and fill it in the next cycle. This keeps the port off the wait
  // count, and no response of the burst can arrive that soon. The open count already includes the entry.
  // The busy flag is set at the handshake, so the search starts from flops alone.
  assign alloc_hot = lowest_set(~ent_busy_q);
  assign alloc_idx = hot_index(alloc_hot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pend_q <= 1'b0;
      fill_hot_q   <= '0;
      ent_busy_q   <= '0;
    end else begin
      alloc_pend_q <= take;
      fill_hot_q   <= take ? alloc_hot : '0;
      for (int unsigned e = 0; e < BURSTS; e++) begin
        if (take && alloc_hot[e]) begin
          ent_busy_q[e] <= 1'b1;
        end else if (free && free_hot[e]) begin
          ent_busy_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      alloc_idx_q <= alloc_idx;
      alloc_id_q  <= take_id;
      alloc_bad_q <= take_bad;
    end
  end

  // Apply a free to the wait and per-ID counts one cycle late, off the lookup path. The next burst of the
  // ID becomes its head a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free;
    end
  end

  always_ff @(posedge clk) begin
    if (free) begin
      free_id_q <= free_id;
    end
  end

  // Count the open bursts of each ID, since a population count over the table is too slow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open_q <= '0;
    end else begin
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        id_open_q[id] <= id_open_q[id] + OPEN_W'(alloc_pend_q && (alloc_id_q == AXI_ID_W'(id))) -
            OPEN_W'(free_q && (free_id_q == AXI_ID_W'(id)));
      end
    end
  end

  assign alloc_count = BURST_IDX_W'(id_open_q[alloc_id_q]);

  // Leave out a burst of the same ID freed in the cycle before, whose late decrement skips this entry.
  // A burst freed in the fill cycle itself is still counted, and its late decrement reaches the new entry.
  assign alloc_wait = (free_q && (free_id_q == alloc_id_q)) ? alloc_count - 1'b1 : alloc_count;

  // Step the open count from values prepared off the free path, which decides close late in the cycle
  assign open_up = open_q + 1'b1;
  assign open_down = open_q - 1'b1;

  // Tell whether the new entry is the head of its ID from per-ID flags, which is faster than its wait count
  always_comb begin
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      id_none[id] = (id_open_q[id] == '0);
      id_one[id]  = (id_open_q[id] == OPEN_W'(1));
    end
  end

  assign alloc_first = id_none[alloc_id_q] || (id_one[alloc_id_q] && free_q && (free_id_q == alloc_id_q));

  // Update the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= '0;
      open_q      <= '0;
    end else begin
      for (int unsigned e = 0; e < BURSTS; e++) begin
        if (fill_hot_q[e]) begin
          ent_valid_q[e] <= 1'b1;
        end else if (free && free_hot[e]) begin
          ent_valid_q[e] <= 1'b0;
        end
      end
      if (take && !close) begin
        open_q <= open_up;
      end else if (close && !take) begin
        open_q <= open_down;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (fill_hot_q[e]) begin
        ent_id_q[e]   <= alloc_id_q;
        ent_wait_q[e] <= alloc_wait;
        ent_bad_q[e]  <= alloc_bad_q;
      end else if (free_q && ent_valid_q[e] && (ent_id_q[e] == free_id_q) && (ent_wait_q[e] != '0)) begin
        ent_wait_q[e] <= ent_wait_q[e] - 1'b1;
      end
    end
  end

  // Keep the head flags in flops, since every response lookup starts from them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_head_q <= '0;
    end else begin
      for (int unsigned e = 0; e < BURSTS; e++) begin
        if (fill_hot_q[e]) begin
          ent_head_q[e] <= alloc_first;
        end else if (free && free_hot[e]) begin
          ent_head_q[e] <= 1'b0;
        end else if (free_q && ent_valid_q[e] && (ent_id_q[e] == free_id_q) &&
                     (ent_wait_q[e] == BURST_IDX_W'(1))) begin
          ent_head_q[e] <= 1'b1;
        end
      end
    end
  end

  // Find the supported burst that the late decrement makes the head of its ID
  always_comb begin
    promote = 1'b0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (ent_valid_q[e] && (ent_id_q[e] == free_id_q) && (ent_wait_q[e] == BURST_IDX_W'(1)) &&
          !ent_bad_q[e]) begin
        promote = 1'b1;
      end
    end
  end

  // Flag each ID whose head is a supported burst, so a response finds its head without the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_head_q <= '0;
    end else begin
      if (free) begin
        id_head_q[free_id] <= 1'b0;
      end
      if (alloc_pend_q && alloc_first && !alloc_bad_q) begin
        id_head_q[alloc_id_q] <= 1'b1;
      end
      if (free_q && promote) begin
        id_head_q[free_id_q] <= 1'b1;
      end
    end
  end

  // Outputs
  assign ent_head  = ent_head_q;

  assign take_idx  = alloc_idx;
  assign full      = (open_q == OPEN_W'(BURSTS));
  assign fill      = alloc_pend_q;
  assign fill_idx  = alloc_idx_q;
  assign idle      = (open_q == '0);
  assign ent_id    = ent_id_q;
  assign ent_bad   = ent_bad_q;
  assign id_head   = id_head_q;
  assign free_late = free_q;

endmodule
