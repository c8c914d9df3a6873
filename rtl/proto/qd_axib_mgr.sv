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
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [    RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Line requests and write lines from the link
    input  logic                      rxq_mgr_req_valid,
    input  qd_ax_rxreq_t              rxq_mgr_req,
    output logic                      mgr_rxq_req_pop,
    input  logic                      rxq_mgr_wd_valid,
    input  logic         [LINE_W-1:0] rxq_mgr_wd_data,
    output logic                      mgr_rxq_wd_pop,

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
  logic                                   drain_q;
  logic       [MGR_CNT_W-1:0]             rd_out_q;
  logic       [MGR_CNT_W-1:0]             wr_out_q;

  // Issue registers
  logic                                   issue_rd;
  logic                                   issue_wr;
  logic                                   ar_free;
  logic                                   aw_free;
  logic                                   w_free;
  logic                                   ar_valid_q;
  logic       [ AXI_ID_W-1:0]             ar_id_q;
  logic       [  LADDR_W-1:0]             ar_laddr_q;
  logic                                   aw_valid_q;
  logic       [ AXI_ID_W-1:0]             aw_id_q;
  logic       [  LADDR_W-1:0]             aw_laddr_q;
  logic                                   w_valid_q;
  logic                                   w_beat_q;
  logic       [   LINE_W-1:0]             w_data_q;
  logic       [   MASK_W-1:0]             w_mask_q;
  logic                                   w_take;

  // Read return
  logic                                   r_take;
  logic                                   r_first;
  logic                                   r_direct;
  logic                                   b_take;
  logic                                   first_valid_q;
  logic       [ AXI_ID_W-1:0]             first_id_q;
  logic       [   BEAT_W-1:0]             first_data_q;
  logic       [   RESP_W-1:0]             first_resp_q;
  logic       [  AXI_IDS-1:0][RESP_W-1:0] id_resp_q;
  logic                                   late_valid_q;
  logic       [ AXI_ID_W-1:0]             late_id_q;
  logic       [   BEAT_W-1:0]             late_data_q;
  logic       [   RESP_W-1:0]             late_resp_q;
  logic       [   BEAT_W-1:0]             ram_rdata;
  qd_ax_dat_t                             late_dat;
  qd_ax_dat_t                             direct_dat;
  logic                                   late_push;
  logic                                   direct_push;

  // Issue the queue head when its channel is free
  assign ar_free = !ar_valid_q || m_axi_arready;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign w_free = !w_valid_q || (w_beat_q && m_axi_wready);

  assign issue_rd = rxq_mgr_req_valid && !rxq_mgr_req.write && !drain_q && !lsm_ax_link_reset &&
      ar_free && (rd_out_q <= MGR_LIMIT);
  assign issue_wr = rxq_mgr_req_valid && rxq_mgr_req.write && rxq_mgr_wd_valid && !drain_q &&
      !lsm_ax_link_reset && aw_free && w_free && (wr_out_q <= MGR_LIMIT);
  assign mgr_rxq_req_pop = issue_rd || issue_wr;
  assign mgr_rxq_wd_pop = issue_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      w_beat_q   <= 1'b0;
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
        w_beat_q  <= 1'b0;
      end else if (w_take) begin
        w_valid_q <= !w_beat_q;
        w_beat_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_rd) begin
      ar_id_q    <= rxq_mgr_req.id;
      ar_laddr_q <= rxq_mgr_req.laddr;
    end
    if (issue_wr) begin
      aw_id_q    <= rxq_mgr_req.id;
      aw_laddr_q <= rxq_mgr_req.laddr;
      w_data_q   <= rxq_mgr_wd_data;
      w_mask_q   <= rxq_mgr_req.mask;
    end
  end

  // Every transaction is one line in two 32-byte beats
  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = {ar_laddr_q, 6'd0};
  assign m_axi_arlen = LEN_W'(1);
  assign m_axi_arsize = SIZE_MAX;
  assign m_axi_arburst = BURST_INCR;

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = {aw_laddr_q, 6'd0};
  assign m_axi_awlen = LEN_W'(1);
  assign m_axi_awsize = SIZE_MAX;
  assign m_axi_awburst = BURST_INCR;

  assign w_take = w_valid_q && m_axi_wready;
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata = w_beat_q ? w_data_q[LINE_W-1:BEAT_W] : w_data_q[BEAT_W-1:0];
  assign m_axi_wstrb = w_beat_q ? w_mask_q[MASK_W-1:AXI_STRB_W] : w_mask_q[AXI_STRB_W-1:0];
  assign m_axi_wlast = w_beat_q;

  // Take B while the response queue has room, or always while draining
  assign m_axi_bready = drain_q || txq_mgr_rsp_ready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign mgr_txq_rsp_valid = b_take && !drain_q && !lsm_ax_link_reset;
  assign mgr_txq_rsp.id = m_axi_bid;
  assign mgr_txq_rsp.resp = m_axi_bresp;

  // Take R while the line queue can hold this beat's line and one from the RAM
  assign m_axi_rready = drain_q ||
      (txq_mgr_dat_ready && (txq_mgr_dat_count + COUNT_W'(late_valid_q) <= DAT_ROOM));
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_first = r_take && !m_axi_rlast;
  assign r_direct = r_take && m_axi_rlast && first_valid_q && (first_id_q == m_axi_rid);

  // Keep the first half of every line by ID, and the latest one in a register
  qd_ram_1r1w #(
      .DEPTH(AXI_IDS),
      .WIDTH(BEAT_W)
  ) u_half (
      .clk  (clk),
      .wen  (r_first),
      .waddr(m_axi_rid),
      .wdata(m_axi_rdata),
      .ren  (r_take && m_axi_rlast && !r_direct),
      .raddr(m_axi_rid),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      late_valid_q  <= 1'b0;
    end else begin
      if (r_first) begin
        first_valid_q <= 1'b1;
      end else if (r_direct) begin
        first_valid_q <= 1'b0;
      end
      late_valid_q <= r_take && m_axi_rlast && !r_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (r_first) begin
      first_id_q           <= m_axi_rid;
      first_data_q         <= m_axi_rdata;
      first_resp_q         <= m_axi_rresp;
      id_resp_q[m_axi_rid] <= m_axi_rresp;
    end
    if (r_take && m_axi_rlast && !r_direct) begin
      late_id_q   <= m_axi_rid;
      late_data_q <= m_axi_rdata;
      late_resp_q <= resp_max(id_resp_q[m_axi_rid], m_axi_rresp);
    end
  end

  // Push the line from the RAM first, as the older, and the direct one beside it
  assign late_push = late_valid_q && !drain_q && !lsm_ax_link_reset;
  assign direct_push = r_direct && !drain_q && !lsm_ax_link_reset;

  assign late_dat.id = late_id_q;
  assign late_dat.resp = late_resp_q;
  assign late_dat.data = {late_data_q, ram_rdata};
  assign direct_dat.id = m_axi_rid;
  assign direct_dat.resp = resp_max(first_resp_q, m_axi_rresp);
  assign direct_dat.data = {m_axi_rdata, first_data_q};

  always_comb begin
    mgr_txq_dat_valid = '0;
    mgr_txq_dat[0] = late_push ? late_dat : direct_dat;
    mgr_txq_dat[1] = direct_dat;
    if (late_push) begin
      mgr_txq_dat_valid = {direct_push, 1'b1};
    end else if (direct_push) begin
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
