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
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [           3:0] s_axi_awregion,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [    RESP_W-1:0] s_axi_bresp,

    // Line requests toward the link
    output logic                       wr_txq_valid,
    output logic        [AXI_ID_W-1:0] wr_txq_id,
    output logic        [ LADDR_W-1:0] wr_txq_laddr,
    output qd_ax_geom_t                wr_txq_geom,
    output qd_axattr_t                 wr_txq_attr,
    output logic        [  MASK_W-1:0] wr_txq_mask,
    output logic        [  LINE_W-1:0] wr_txq_data,
    input  logic                       txq_wr_ready,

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
  logic                                       aw_bad;
  logic                                       aw_unpaired;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the end of the first run tells whether an exclusive write fits one line request
  qd_run_t                                    aw_run;
  /* verilator lint_on UNUSEDSIGNAL */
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
  qd_axattr_t                                 walk_attr_q;
  logic       [            5:0]               walk_pos_q;
  logic       [            5:0]               walk_offset_q;
  logic                                       walk_first_q;
  logic       [            5:0]               size_bits_q;
  logic       [            4:0]               lane_base_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The end shape of a run needs no walk state
  qd_run_t                                    send_shape;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic       [     BURSTS-1:0][  RESP_W-1:0] ent_local_q;
  logic       [     RESP_W-1:0]               act_local;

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
  assign aw_cmd.attr.lock = s_axi_awlock;
  assign aw_cmd.attr.cache = s_axi_awcache;
  assign aw_cmd.attr.prot = s_axi_awprot;
  assign aw_cmd.attr.qos = s_axi_awqos;
  assign aw_cmd.attr.region = s_axi_awregion;

  assign s_axi_awready = awq_ready && !ax_closed && !tab_full;
  assign aw_take = s_axi_awvalid && s_axi_awready;

  // Answer an exclusive write of more than one line request locally, with OKAY and nothing sent
  assign aw_bad = ax_bad(aw_cmd);
  assign aw_run = walk_run(walk_start(aw_cmd));
  assign aw_unpaired = s_axi_awlock && !aw_run.last;

  assign awq_in.ax = aw_cmd;
  assign awq_in.bad = aw_bad || aw_unpaired;
  assign awq_in.idx = take_idx;

  always_ff @(posedge clk) begin
    if (aw_take) begin
      ent_local_q[take_idx] <= aw_bad ? RESP_SLVERR : RESP_OKAY;
    end
  end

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
  assign beat_ends = beat_ends_line(walk_q, walk_pos_q);
  assign beat_last = (walk_q.left == BEATS_W'(1));
  assign s_axi_wready = walk_active_q && (!beat_ends || walk_bad_q || ax_closed || txq_wr_ready);
  assign beat_take = s_axi_wvalid && s_axi_wready;
  assign line_send = beat_take && beat_ends && !walk_bad_q && !ax_closed;
  assign awq_pop = awq_valid && (!walk_active_q || (beat_take && beat_last));

  assign beat_strb = s_axi_wstrb & beat_lanes(walk_q.addr, walk_q.size);

  // Merge the touched, strobed lanes into the line, by address or at the packed position. A FIXED beat's
  // container starts at the aligned lane base, so the lane of a packed byte is the base with the byte's offset in
  // the container set into it, and each byte is read from the bus in one step.
  always_comb begin
    merge_mask = walk_mask_q;
    merge_data = walk_data_q;
    for (int unsigned byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      logic [5:0] at;
      logic [4:0] lane;

      at   = 6'(byte_idx);
      lane = lane_base_q | (at[4:0] & size_bits_q[4:0]);
      if (walk_q.burst == BURST_FIXED) begin
        if ((at & ~size_bits_q) == walk_pos_q && beat_strb[lane]) begin
          merge_mask[byte_idx] = 1'b1;
          merge_data[byte_idx*8+:8] = s_axi_wdata[lane*8+:8];
        end
      end else if (at[5] == walk_q.addr[5] && beat_strb[at[4:0]]) begin
        merge_mask[byte_idx] = 1'b1;
        merge_data[byte_idx*8+:8] = s_axi_wdata[at[4:0]*8+:8];
      end
    end
  end

  // Work out the shape of the run that this beat ends
  assign send_shape = beat_shape(walk_q, walk_pos_q);
  assign wr_txq_mask = merge_mask;

  assign wr_txq_valid = line_send;
  assign wr_txq_id = walk_id_q;
  assign wr_txq_laddr = {walk_hi_q, walk_q.addr[PAGE_W-1:6]};
  assign wr_txq_data = merge_data;
  assign wr_txq_geom.offset = walk_first_q ? walk_q.addr[5:0] : walk_offset_q;
  assign wr_txq_geom.size = walk_q.size;
  assign wr_txq_geom.shape = send_shape.shape;
  assign wr_txq_geom.stop = send_shape.stop;
  assign wr_txq_attr = walk_attr_q;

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
      walk_q       <= walk_start(awq_head.ax);
      walk_hi_q    <= awq_head.ax.addr[ADDR_W-1:PAGE_W];
      walk_id_q    <= awq_head.ax.id;
      walk_idx_q   <= awq_head.idx;
      walk_bad_q   <= awq_head.bad;
      walk_attr_q  <= awq_head.ax.attr;
      size_bits_q  <= 6'(size_mask(awq_head.ax.size));
      lane_base_q  <= awq_head.ax.addr[4:0] & ~5'(size_mask(awq_head.ax.size));
      walk_mask_q  <= '0;
      walk_data_q  <= '0;
      walk_pos_q   <= '0;
      walk_first_q <= 1'b1;
    end else if (beat_take) begin
      walk_q.addr  <= walk_addr(walk_q, BEATS_W'(1));
      walk_q.left  <= walk_q.left - BEATS_W'(1);
      walk_mask_q  <= beat_ends ? '0 : merge_mask;
      walk_data_q  <= beat_ends ? '0 : merge_data;
      walk_pos_q   <= beat_ends ? '0 : walk_pos_q + size_bits_q + 6'd1;
      walk_first_q <= beat_ends;
      if (walk_first_q) begin
        walk_offset_q <= walk_q.addr[5:0];
      end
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
    act_local = '0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (act_hot[e]) begin
        act_id = act_id | ent_id[e];
        act_one_left = act_one_left | ent_one_left[e];
        act_resp = act_resp | ent_resp_q[e];
        act_local = act_local | ent_local_q[e];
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
  assign bq_in.resp = act_rsp ? rsp_resp : (act_bad ? act_local : RESP_SLVERR);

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
