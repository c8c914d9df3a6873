// Formal harness for qd_axib_tab

module qd_axib_tab_fv
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take,
    input logic [   AXI_ID_W-1:0] take_id,
    input logic                   take_bad,
    input logic [BURST_IDX_W-1:0] free_idx,
    input logic                   free
);

  localparam int unsigned COUNT_W = 3;

  logic [BURST_IDX_W-1:0]               take_idx;
  logic                                 full;
  logic                                 fill;
  logic [BURST_IDX_W-1:0]               fill_idx;
  logic [     BURSTS-1:0]               free_hot;
  logic [   AXI_ID_W-1:0]               free_id;
  logic                                 idle;
  logic [     BURSTS-1:0]               ent_head;
  logic [     BURSTS-1:0][AXI_ID_W-1:0] ent_id;
  logic [     BURSTS-1:0]               ent_bad;
  logic [    AXI_IDS-1:0]               id_head;
  logic                                 free_late;

  logic                                 take_watch;
  logic                                 take_other;
  logic                                 free_watch;
  logic                                 free_other;

  logic                                 started_q = 1'b0;
  logic [   AXI_ID_W-1:0]               watch_id_q;
  logic [   AXI_ID_W-1:0]               other_id_q;
  logic [    COUNT_W-1:0]               watch_num_q;
  logic [    COUNT_W-1:0]               taken_q;
  logic [    COUNT_W-1:0]               open_q;
  logic [    COUNT_W-1:0]               ahead_q;
  logic                                 held_q;
  logic [BURST_IDX_W-1:0]               watch_idx_q;

  // The bridge closes a burst when it frees its entry, as the write side does
  qd_axib_tab u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (take),
      .take_id  (take_id),
      .take_bad (take_bad),
      .take_idx (take_idx),
      .full     (full),
      .fill     (fill),
      .fill_idx (fill_idx),
      .free     (free),
      .free_hot (free_hot),
      .free_id  (free_id),
      .close    (free),
      .idle     (idle),
      .ent_head (ent_head),
      .ent_id   (ent_id),
      .ent_bad  (ent_bad),
      .id_head  (id_head),
      .free_late(free_late)
  );

  // Start in reset, with a watched ID and burst number picked at random
  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk) watch_id_q <= watch_id_q;

  always_ff @(posedge clk) other_id_q <= other_id_q;

  always_ff @(posedge clk) watch_num_q <= watch_num_q;

  // Take bursts of two IDs only, the watched one and one other picked at random. The table treats every ID
  // alike, and two IDs keep the unrolled proof small enough for its depth.
  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (take_id == watch_id_q || take_id == other_id_q);
  end

  // Free only a head entry, by its own ID, and take only into a free entry
  assign free_hot = BURSTS'(1) << free_idx;
  assign free_id  = ent_id[free_idx];

  always_comb begin
    if (free) assume (ent_head[free_idx]);
    if (take) assume (!full && !(&u_dut.ent_busy_q));
  end

  // Follow the watched burst from its handshake until its entry is freed
  assign take_watch = take && (take_id == watch_id_q) && (taken_q == watch_num_q) && !held_q;
  assign take_other = take && (take_id == watch_id_q) && !take_watch;
  assign free_watch = free && held_q && (free_idx == watch_idx_q);
  assign free_other = free && (free_id == watch_id_q) && !free_watch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q     <= '0;
      open_q      <= '0;
      ahead_q     <= '0;
      held_q      <= 1'b0;
      watch_idx_q <= '0;
    end else begin
      if (take && (take_id == watch_id_q) && (taken_q != '1)) begin
        taken_q <= taken_q + 1'b1;
      end
      open_q <= open_q + COUNT_W'(take_other) - COUNT_W'(free_other);
      if (take_watch) begin
        held_q      <= 1'b1;
        watch_idx_q <= take_idx;
        ahead_q     <= open_q - COUNT_W'(free_other);
      end else if (free_watch) begin
        held_q <= 1'b0;
      end else if (held_q && free_other) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      // The watched burst leaves only after every earlier burst of its ID
      if (free_watch) begin
        assert (ahead_q == '0);
      end

      // Only the oldest open burst of an ID is its head
      if (held_q && ent_head[watch_idx_q]) begin
        assert (ahead_q == '0);
      end
    end
  end

endmodule
