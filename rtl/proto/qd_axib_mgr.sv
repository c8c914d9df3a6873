// AXI manager bridge

module qd_axib_mgr
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Manager port
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [     LEN_W-1:0] m_axi_awlen,
    output logic [    SIZE_W-1:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic [           3:0] m_axi_awregion,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [    RESP_W-1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [     LEN_W-1:0] m_axi_arlen,
    output logic [    SIZE_W-1:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic [           3:0] m_axi_arregion,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [    RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Line requests and write lines from the link
    input  logic         rxq_mgr_req_valid,
    input  qd_ax_rxreq_t rxq_mgr_req,
    output logic         mgr_rxq_req_pop,
    input  logic         rxq_mgr_wd_valid,
    input  qd_ax_wline_t rxq_mgr_wd,
    output logic         mgr_rxq_wd_pop,

    // Responses toward the link
    output logic                                     mgr_txq_rsp_valid,
    output qd_ax_rsp_t                               mgr_txq_rsp,
    input  logic                                     txq_mgr_rsp_ready,
    output logic       [                        1:0] mgr_txq_dat_valid,
    output qd_ax_dat_t [                        1:0] mgr_txq_dat,
    input  logic                                     txq_mgr_dat_ready,
    input  logic       [$clog2(TX_LINE_DEPTH+1)-1:0] txq_mgr_dat_count,

    // Link reset
    input logic lsm_ax_link_reset
);

  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned COUNT_W = $clog2(TX_LINE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] DAT_ROOM = COUNT_W'(TX_LINE_DEPTH - 2);
  localparam logic [MGR_CNT_W-1:0] MGR_LIMIT = MGR_CNT_W'(MGR_MAX - 1);

  // Drain after a link reset
  logic                                      drain_q;
  logic         [ MGR_CNT_W-1:0]             rd_out_q;
  logic         [ MGR_CNT_W-1:0]             wr_out_q;

  // Decode stage
  logic                                      dec_valid_q;
  qd_ax_rxreq_t                              dec_q;
  qd_ax_rxreq_t                              dec_in;
  logic                                      dec_load;

  // Issue registers
  logic                                      issue_rd;
  logic                                      issue_wr;
  logic                                      ar_free;
  logic                                      aw_free;
  logic                                      w_free;
  qd_ax_geom_t                               req_geom;
  logic         [    MASK_W-1:0]             req_mask;
  logic         [     LEN_W-1:0]             req_len;
  logic         [           1:0]             req_burst;
  qd_ax_wline_t                              wd_line;
  logic                                      ar_valid_q;
  logic         [  AXI_ID_W-1:0]             ar_id_q;
  logic         [    ADDR_W-1:0]             ar_addr_q;
  logic         [     LEN_W-1:0]             ar_len_q;
  logic         [    SIZE_W-1:0]             ar_size_q;
  logic         [           1:0]             ar_burst_q;
  qd_axattr_t                                ar_attr_q;
  logic                                      aw_valid_q;
  logic         [  AXI_ID_W-1:0]             aw_id_q;
  logic         [    ADDR_W-1:0]             aw_addr_q;
  logic         [     LEN_W-1:0]             aw_len_q;
  logic         [    SIZE_W-1:0]             aw_size_q;
  logic         [           1:0]             aw_burst_q;
  qd_axattr_t                                aw_attr_q;

  // W beat generator
  logic                                      w_valid_q;
  qd_walk_t                                  w_walk_q;
  logic         [    LINE_W-1:0]             w_data_q;
  logic         [    MASK_W-1:0]             w_mask_q;
  logic         [    PAGE_W-1:0]             w_span_q;
  logic         [    PAGE_W-1:0]             w_align_q;
  logic         [    PAGE_W-1:0]             w_aligned;
  logic         [    PAGE_W-1:0]             w_advanced;
  logic         [    PAGE_W-1:0]             w_next_addr;
  logic         [           5:0]             w_size_bits;
  logic         [           6:0]             w_step;
  logic         [     LANES-1:0]             w_lanes;
  logic         [    BEAT_W-1:0]             w_fixed_data;
  logic         [AXI_STRB_W-1:0]             w_fixed_strb;
  logic                                      w_take;
  logic                                      w_end;

  // Read return
  logic                                      r_take;
  logic                                      r_pend;
  logic                                      r_open;
  logic                                      r_close;
  logic                                      r_single;
  logic                                      r_direct;
  logic                                      b_take;
  logic         [   AXI_IDS-1:0]             pend_q;
  logic                                      first_valid_q;
  logic         [  AXI_ID_W-1:0]             first_id_q;
  logic         [    BEAT_W-1:0]             first_data_q;
  logic         [    RESP_W-1:0]             first_resp_q;
  logic         [   AXI_IDS-1:0][RESP_W-1:0] id_resp_q;
  logic                                      late_valid_q;
  logic         [  AXI_ID_W-1:0]             late_id_q;
  logic         [    BEAT_W-1:0]             late_data_q;
  logic         [    RESP_W-1:0]             late_resp_q;
  logic         [    RESP_W-1:0]             late_resp_second_q;
  logic         [    BEAT_W-1:0]             ram_rdata;
  qd_ax_dat_t                                late_dat;
  qd_ax_dat_t                                now_dat;
  logic                                      late_push;
  logic                                      now_push;

  // Find a write's stop from its end marker one stage ahead of the issue, since the search and the length behind
  // it miss the clock together
  always_comb begin
    dec_in = rxq_mgr_req;
    if (rxq_mgr_req.write && (rxq_mgr_req.geom.shape == SHAPE_FIXED_STOP ||
                              rxq_mgr_req.geom.shape == SHAPE_INCR_STOP)) begin
      dec_in.geom.stop = mask_top(rxq_mgr_req.mask);
      dec_in.mask[dec_in.geom.stop] = 1'b0;
    end
  end

  assign dec_load = rxq_mgr_req_valid && (!dec_valid_q || issue_rd || issue_wr) && !drain_q &&
      !lsm_ax_link_reset;
  assign mgr_rxq_req_pop = dec_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else if (lsm_ax_link_reset) begin
      dec_valid_q <= 1'b0;
    end else if (dec_load) begin
      dec_valid_q <= 1'b1;
    end else if (issue_rd || issue_wr) begin
      dec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load) begin
      dec_q <= dec_in;
    end
  end

  assign wd_line = rxq_mgr_wd;
  assign req_geom = dec_q.geom;
  assign req_mask = dec_q.mask;

  assign req_len = geom_len(req_geom);
  assign req_burst = geom_burst(req_geom);

  // Issue the decoded request when its channel is free
  assign ar_free = !ar_valid_q || m_axi_arready;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign w_free = !w_valid_q || (w_take && w_end);

  assign issue_rd = dec_valid_q && !dec_q.write && !drain_q && !lsm_ax_link_reset && ar_free &&
      (rd_out_q <= MGR_LIMIT);
  assign issue_wr = dec_valid_q && dec_q.write && rxq_mgr_wd_valid && !drain_q && !lsm_ax_link_reset &&
      aw_free && w_free && (wr_out_q <= MGR_LIMIT);
  assign mgr_rxq_wd_pop = issue_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (issue_rd) begin
        ar_valid_q <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
      if (issue_wr) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
      if (issue_wr) begin
        w_valid_q <= 1'b1;
      end else if (w_take && w_end) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_rd) begin
      ar_id_q    <= dec_q.id;
      ar_addr_q  <= {dec_q.laddr, req_geom.offset};
      ar_len_q   <= req_len;
      ar_size_q  <= req_geom.size;
      ar_burst_q <= req_burst;
      ar_attr_q  <= dec_q.attr;
    end
    if (issue_wr) begin
      aw_id_q    <= dec_q.id;
      aw_addr_q  <= {dec_q.laddr, req_geom.offset};
      aw_len_q   <= req_len;
      aw_size_q  <= req_geom.size;
      aw_burst_q <= req_burst;
      aw_attr_q  <= wd_line.attr;
    end
  end

  // Start the W beats with the AW
  always_ff @(posedge clk) begin
    if (issue_wr) begin
      w_walk_q.addr  <= PAGE_W'(req_geom.offset);
      w_walk_q.size  <= req_geom.size;
      w_walk_q.burst <= req_burst;
      w_walk_q.wrap  <= (PAGE_W'(req_len) << req_geom.size) | size_mask(req_geom.size);
      w_walk_q.left  <= BEATS_W'(req_len);
      w_data_q       <= wd_line.data;
      w_mask_q       <= req_mask;
      w_span_q       <= PAGE_W'(1) << req_geom.size;
      w_align_q      <= ~size_mask(req_geom.size);
    end else if (w_take) begin
      w_walk_q.addr <= w_next_addr;
      w_walk_q.left <= w_walk_q.left - BEATS_W'(1);

      // Shift the packed FIXED beats down, so the next one starts at byte 0
      if (w_walk_q.burst == BURST_FIXED) begin
        w_data_q <= w_data_q >> {w_step, 3'd0};
        w_mask_q <= w_mask_q >> w_step;
      end
    end
  end

  // Step the address from the registered span and alignment. The size decode also steers the 512 data bits, and
  // its fanout must stay off the adder.
  assign w_aligned = w_walk_q.addr & w_align_q;
  assign w_advanced = w_aligned + w_span_q;
  always_comb begin
    case (w_walk_q.burst)
      BURST_FIXED: w_next_addr = w_walk_q.addr;
      BURST_WRAP: w_next_addr = (w_aligned & ~w_walk_q.wrap) | (w_advanced & w_walk_q.wrap);
      default: w_next_addr = w_advanced;
    endcase
  end

  // Drive each beat on the lanes it touches, from its address or from the packed bytes
  assign w_size_bits = 6'(size_mask(w_walk_q.size));
  assign w_step = {1'b0, w_size_bits} + 7'd1;
  assign w_lanes = beat_lanes(w_walk_q.addr, w_walk_q.size);
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [4:0] part;

      part = 5'(lane) & w_size_bits[4:0];
      w_fixed_data[lane*8+:8] = 8'(w_data_q >> {part, 3'd0});
      w_fixed_strb[lane] = 1'(w_mask_q >> part);
    end
  end

  assign w_take = w_valid_q && m_axi_wready;
  // Count the beats after the current one, so the length loads without an increment
  assign w_end = (w_walk_q.left == '0);
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wlast = w_end;
  always_comb begin
    if (w_walk_q.burst == BURST_FIXED) begin
      m_axi_wdata = w_fixed_data;
      m_axi_wstrb = w_fixed_strb & w_lanes;
    end else begin
      m_axi_wdata = w_walk_q.addr[5] ? w_data_q[LINE_W-1:BEAT_W] : w_data_q[BEAT_W-1:0];
      m_axi_wstrb = (w_walk_q.addr[5] ? w_mask_q[MASK_W-1:AXI_STRB_W] : w_mask_q[AXI_STRB_W-1:0]) & w_lanes;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = ar_size_q;
  assign m_axi_arburst = ar_burst_q;
  assign m_axi_arlock = ar_attr_q.lock;
  assign m_axi_arcache = ar_attr_q.cache;
  assign m_axi_arprot = ar_attr_q.prot;
  assign m_axi_arqos = ar_attr_q.qos;
  assign m_axi_arregion = ar_attr_q.region;

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = aw_size_q;
  assign m_axi_awburst = aw_burst_q;
  assign m_axi_awlock = aw_attr_q.lock;
  assign m_axi_awcache = aw_attr_q.cache;
  assign m_axi_awprot = aw_attr_q.prot;
  assign m_axi_awqos = aw_attr_q.qos;
  assign m_axi_awregion = aw_attr_q.region;

  // Take B while the response queue has room, or always while draining
  assign m_axi_bready = drain_q || txq_mgr_rsp_ready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign mgr_txq_rsp_valid = b_take && !drain_q && !lsm_ax_link_reset;
  assign mgr_txq_rsp.id = m_axi_bid;
  assign mgr_txq_rsp.resp = m_axi_bresp;

  // Take R while the line queue can hold this beat's message and one from the RAM
  assign m_axi_rready = drain_q ||
      (txq_mgr_dat_ready && (txq_mgr_dat_count + COUNT_W'(late_valid_q) <= DAT_ROOM));
  assign r_take = m_axi_rvalid && m_axi_rready;

  // Pair the beats of each transaction: a beat opens a pair, closes one, or goes alone as the last
  assign r_pend = pend_q[m_axi_rid];
  assign r_open = r_take && !r_pend && !m_axi_rlast;
  assign r_close = r_take && r_pend;
  assign r_single = r_take && !r_pend && m_axi_rlast;
  assign r_direct = r_close && first_valid_q && (first_id_q == m_axi_rid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else if (r_take) begin
      pend_q[m_axi_rid] <= r_open;
    end
  end

  // Keep the first beat of every open pair by ID, and the latest one in a register
  qd_ram_1r1w #(
      .DEPTH(AXI_IDS),
      .WIDTH(BEAT_W)
  ) u_half (
      .clk  (clk),
      .wen  (r_open),
      .waddr(m_axi_rid),
      .wdata(m_axi_rdata),
      .ren  (r_close && !r_direct),
      .raddr(m_axi_rid),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      late_valid_q  <= 1'b0;
    end else begin
      if (r_open) begin
        first_valid_q <= 1'b1;
      end else if (r_direct) begin
        first_valid_q <= 1'b0;
      end
      late_valid_q <= r_close && !r_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (r_open) begin
      first_id_q           <= m_axi_rid;
      first_data_q         <= m_axi_rdata;
      first_resp_q         <= m_axi_rresp;
      id_resp_q[m_axi_rid] <= m_axi_rresp;
    end
    if (r_close && !r_direct) begin
      late_id_q          <= m_axi_rid;
      late_data_q        <= m_axi_rdata;
      late_resp_q        <= id_resp_q[m_axi_rid];
      late_resp_second_q <= m_axi_rresp;
    end
  end

  // Push the pair from the RAM first, as the older, and the one closed or sent alone now beside it
  assign late_push = late_valid_q && !drain_q && !lsm_ax_link_reset;
  assign now_push = (r_direct || r_single) && !drain_q && !lsm_ax_link_reset;

  assign late_dat.id = late_id_q;
  assign late_dat.two = 1'b1;
  assign late_dat.resp = late_resp_q;
  assign late_dat.resp_second = late_resp_second_q;
  assign late_dat.data = {late_data_q, ram_rdata};

  always_comb begin
    now_dat.id = m_axi_rid;
    now_dat.two = r_direct;
    now_dat.resp = r_direct ? first_resp_q : m_axi_rresp;
    now_dat.resp_second = r_direct ? m_axi_rresp : RESP_OKAY;
    now_dat.data = r_direct ? {m_axi_rdata, first_data_q} : {{BEAT_W{1'b0}}, m_axi_rdata};
  end

  always_comb begin
    mgr_txq_dat_valid = '0;
    mgr_txq_dat[0] = late_push ? late_dat : now_dat;
    mgr_txq_dat[1] = now_dat;
    if (late_push) begin
      mgr_txq_dat_valid = {now_push, 1'b1};
    end else if (now_push) begin
      mgr_txq_dat_valid = 2'b01;
    end
  end

  // Count transactions, and drain those issued before a link reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      drain_q  <= 1'b0;
    end else begin
      rd_out_q <= rd_out_q + MGR_CNT_W'(issue_rd) - MGR_CNT_W'(r_take && m_axi_rlast);
      wr_out_q <= wr_out_q + MGR_CNT_W'(issue_wr) - MGR_CNT_W'(b_take);
      if (lsm_ax_link_reset) begin
        drain_q <= 1'b1;
      end else if (rd_out_q == '0 && wr_out_q == '0) begin
        drain_q <= 1'b0;
      end
    end
  end

endmodule
