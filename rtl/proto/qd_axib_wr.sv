// AXI write bridge, subordinate side

module qd_axib_wr
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Subordinate AW, W and B
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [     LEN_W-1:0] s_axi_awlen,
    input  logic [    SIZE_W-1:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [    RESP_W-1:0] s_axi_bresp,

    // Line requests toward the link
    output logic                wr_txq_valid,
    output logic [AXI_ID_W-1:0] wr_txq_id,
    output logic [ LADDR_W-1:0] wr_txq_laddr,
    output logic [  MASK_W-1:0] wr_txq_mask,
    output logic [  LINE_W-1:0] wr_txq_data,
    input  logic                txq_wr_ready,

    // Write responses from the link
    input  logic       rxq_wr_valid,
    input  qd_ax_rsp_t rxq_wr_rsp,
    input  logic       rxq_wr_empty,
    output logic       wr_rxq_pop,

    // Link reset
    input  logic ax_closed,
    output logic wr_idle
);

  localparam int unsigned AWQ_DEPTH = 4;

  typedef struct packed {
    qd_ax_t                 ax;
    logic                   bad;
    logic [BURST_IDX_W-1:0] idx;
  } qd_awq_t;

  localparam int unsigned AWQ_W = $bits(qd_awq_t);
  localparam int unsigned B_W = $bits(qd_ax_rsp_t);

  // AW intake
  qd_ax_t                                     aw_cmd;
  logic                                       aw_take;
  logic                                       awq_ready;
  qd_awq_t                                    awq_in;
  logic                                       awq_valid;
  logic       [      AWQ_W-1:0]               awq_raw;
  qd_awq_t                                    awq_head;
  logic                                       awq_pop;

  // Walker
  logic                                       walk_active_q;
  qd_walk_t                                   walk_q;
  logic       [       HI_W-1:0]               walk_hi_q;
  logic       [   AXI_ID_W-1:0]               walk_id_q;
  logic       [BURST_IDX_W-1:0]               walk_idx_q;
  logic                                       walk_bad_q;
  logic       [     MASK_W-1:0]               walk_mask_q;
  logic       [     LINE_W-1:0]               walk_data_q;
  logic                                       beat_take;
  logic                                       beat_ends;
  logic                                       beat_last;
  logic                                       line_send;
  logic       [      LANES-1:0]               beat_strb;
  logic       [     MASK_W-1:0]               merge_mask;
  logic       [     LINE_W-1:0]               merge_data;

  // Burst table
  logic                                       tab_full;
  logic       [BURST_IDX_W-1:0]               take_idx;
  logic                                       tab_fill;
  logic       [BURST_IDX_W-1:0]               tab_fill_idx;
  logic                                       free_late;
  logic       [     BURSTS-1:0][AXI_ID_W-1:0] ent_id;
  logic       [     BURSTS-1:0]               ent_bad;
  logic       [    AXI_IDS-1:0]               id_head;
  logic       [     BURSTS-1:0]               ent_all_q;
  logic       [     BURSTS-1:0][ BEATS_W-1:0] ent_sent_q;
  logic       [     BURSTS-1:0][ BEATS_W-1:0] ent_done_q;
  logic       [     BURSTS-1:0][  RESP_W-1:0] ent_resp_q;

  // Responses
  logic       [     BURSTS-1:0]               ent_head;
  logic       [     BURSTS-1:0]               bad_head;
  logic       [     BURSTS-1:0]               drain_head;
  logic       [     BURSTS-1:0]               bad_pick_q;
  logic       [     BURSTS-1:0]               drain_pick_q;
  logic       [     BURSTS-1:0]               bad_sel;
  logic       [     BURSTS-1:0]               drain_sel;
  logic       [     BURSTS-1:0]               rsp_head;
  logic                                       bq_ready;
  logic                                       bq_push;
  qd_ax_rsp_t                                 bq_in;
  logic       [        B_W-1:0]               bq_raw;
  qd_ax_rsp_t                                 bq_head;
  logic                                       act_bad;
  logic                                       act_rsp;
  logic                                       act_drain;
  logic       [     BURSTS-1:0]               act_hot;
  logic       [   AXI_ID_W-1:0]               act_id;
  logic       [     BURSTS-1:0]               ent_one_left;
  logic                                       act_one_left;
  logic       [     RESP_W-1:0]               act_resp;
  logic                                       rsp_found;
  logic                                       rsp_complete;
  logic       [     RESP_W-1:0]               rsp_resp;
  logic                                       ent_free;

  // Take AW while the table and the AW queue have room
  assign aw_cmd.id = s_axi_awid;
  assign aw_cmd.addr = s_axi_awaddr;
  assign aw_cmd.len = s_axi_awlen;
  assign aw_cmd.size = s_axi_awsize;
  assign aw_cmd.burst = s_axi_awburst;

  assign s_axi_awready = awq_ready && !ax_closed && !tab_full;
  assign aw_take = s_axi_awvalid && s_axi_awready;

  assign awq_in.ax = aw_cmd;
  assign awq_in.bad = ax_bad(aw_cmd);
  assign awq_in.idx = take_idx;

  qd_fifo #(
      .WIDTH(AWQ_W),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_take),
      .in_ready (awq_ready),
      .in_data  (awq_in),
      .out_valid(awq_valid),
      .out_ready(awq_pop),
      .out_data (awq_raw),
      // The queue occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign awq_head = qd_awq_t'(awq_raw);

  // Take W beats of the burst at the walker, and hold a beat that ends a line until the queue has room
  assign beat_ends = beat_ends_line(walk_q);
  assign beat_last = (walk_q.left == BEATS_W'(1));
  assign s_axi_wready = walk_active_q && (!beat_ends || walk_bad_q || ax_closed || txq_wr_ready);
  assign beat_take = s_axi_wvalid && s_axi_wready;
  assign line_send = beat_take && beat_ends && !walk_bad_q && !ax_closed;
  assign awq_pop = awq_valid && (!walk_active_q || (beat_take && beat_last));

  // Merge the touched, strobed lanes into the line
  assign beat_strb = s_axi_wstrb & beat_lanes(walk_q.addr, walk_q.size);

  always_comb begin
    merge_mask = walk_mask_q;
    merge_data = walk_data_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (beat_strb[lane]) begin
        merge_mask[{walk_q.addr[5], 5'(lane)}] = 1'b1;
        merge_data[{walk_q.addr[5], 5'(lane)}*8+:8] = s_axi_wdata[lane*8+:8];
      end
    end
  end

  assign wr_txq_valid = line_send;
  assign wr_txq_id = walk_id_q;
  assign wr_txq_laddr = {walk_hi_q, walk_q.addr[PAGE_W-1:6]};
  assign wr_txq_mask = merge_mask;
  assign wr_txq_data = merge_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
    end else if (awq_pop) begin
      walk_active_q <= 1'b1;
    end else if (beat_take && beat_last) begin
      walk_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (awq_pop) begin
      walk_q      <= walk_start(awq_head.ax);
      walk_hi_q   <= awq_head.ax.addr[ADDR_W-1:PAGE_W];
      walk_id_q   <= awq_head.ax.id;
      walk_idx_q  <= awq_head.idx;
      walk_bad_q  <= awq_head.bad;
      walk_mask_q <= '0;
      walk_data_q <= '0;
    end else if (beat_take) begin
      walk_q.addr <= walk_addr(walk_q, BEATS_W'(1));
      walk_q.left <= walk_q.left - BEATS_W'(1);
      walk_mask_q <= beat_ends ? '0 : merge_mask;
      walk_data_q <= beat_ends ? '0 : merge_data;
    end
  end

  // A burst stays open until its B is queued
  qd_axib_tab u_tab (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (aw_take),
      .take_id  (s_axi_awid),
      .take_bad (awq_in.bad),
      .take_idx (take_idx),
      .full     (tab_full),
      .fill     (tab_fill),
      .fill_idx (tab_fill_idx),
      .free     (ent_free),
      .free_hot (act_hot),
      .free_id  (act_id),
      .close    (ent_free),
      .idle     (wr_idle),
      .ent_head (ent_head),
      .ent_id   (ent_id),
      .ent_bad  (ent_bad),
      .id_head  (id_head),
      .free_late(free_late)
  );

  // Answer unsupported bursts first, then received responses, then open bursts after a link reset
  always_comb begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      bad_head[e]   = ent_head[e] && ent_all_q[e] && ent_bad[e];
      drain_head[e] = ent_head[e] && ent_all_q[e];
      rsp_head[e]   = ent_head[e] && !ent_bad[e] && (ent_id[e] == rxq_wr_rsp.id);
    end
  end

  // Register the pick among unsupported and drained heads, since the search is slow, and keep it while the
  // entry still qualifies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_pick_q   <= '0;
      drain_pick_q <= '0;
    end else begin
      bad_pick_q   <= lowest_set(bad_head);
      drain_pick_q <= lowest_set(drain_head);
    end
  end

  assign bad_sel   = bad_pick_q & bad_head;
  assign drain_sel = drain_pick_q & drain_head;

  assign rsp_found = id_head[rxq_wr_rsp.id];

  always_comb begin
    act_bad   = 1'b0;
    act_rsp   = 1'b0;
    act_drain = 1'b0;
    act_hot   = '0;
    if (|bad_sel) begin
      act_bad = bq_ready;
      act_hot = bad_sel;
    end else if (rxq_wr_valid) begin
      act_rsp = bq_ready && rsp_found;
      act_hot = rsp_head;
    end else if (ax_closed && rxq_wr_empty && (|drain_sel)) begin
      act_drain = bq_ready;
      act_hot   = drain_sel;
    end
  end

  // Mark the entries that wait for their last response, ahead of the selection
  always_comb begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      ent_one_left[e] = ent_all_q[e] && (ent_done_q[e] + BEATS_W'(1) == ent_sent_q[e]);
    end
  end

  // Select the entry with AND-OR gates, since at most one bit is set
  always_comb begin
    act_id = '0;
    act_one_left = 1'b0;
    act_resp = '0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (act_hot[e]) begin
        act_id = act_id | ent_id[e];
        act_one_left = act_one_left | ent_one_left[e];
        act_resp = act_resp | ent_resp_q[e];
      end
    end
  end

  assign rsp_resp = resp_max(act_resp, rxq_wr_rsp.resp);
  assign rsp_complete = act_one_left;
  assign ent_free = act_bad || act_drain || (act_rsp && rsp_complete);

  // Pop a used response, and drop one that no open burst waits for once a late free has settled
  assign wr_rxq_pop = rxq_wr_valid && !(|bad_sel) && (rsp_found ? act_rsp : !free_late && !(|bad_head));

  assign bq_push = ent_free;
  assign bq_in.id = act_id;
  assign bq_in.resp = act_rsp ? rsp_resp : RESP_SLVERR;

  qd_fifo #(
      .WIDTH(B_W),
      .DEPTH(4)
  ) u_bq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (bq_push),
      .in_ready (bq_ready),
      .in_data  (bq_in),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data (bq_raw),
      // The queue occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bq_head     = qd_ax_rsp_t'(bq_raw);
  assign s_axi_bid   = bq_head.id;
  assign s_axi_bresp = bq_head.resp;

  // Update the write fields of the table
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (tab_fill && (tab_fill_idx == BURST_IDX_W'(e))) begin
        ent_all_q[e]  <= 1'b0;
        ent_sent_q[e] <= '0;
        ent_done_q[e] <= '0;
        ent_resp_q[e] <= RESP_OKAY;
      end else begin
        if (beat_take && beat_last && (walk_idx_q == BURST_IDX_W'(e))) begin
          ent_all_q[e] <= 1'b1;
        end
        if (line_send && (walk_idx_q == BURST_IDX_W'(e))) begin
          ent_sent_q[e] <= ent_sent_q[e] + BEATS_W'(1);
        end
        if (act_rsp && act_hot[e]) begin
          ent_done_q[e] <= ent_done_q[e] + BEATS_W'(1);
          ent_resp_q[e] <= rsp_resp;
        end
      end
    end
  end

endmodule
