// AXI4 bridge and its queues

module qd_axib
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 subordinate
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
    input  logic                  s_axi_wlast,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [    RESP_W-1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [     LEN_W-1:0] s_axi_arlen,
    input  logic [    SIZE_W-1:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [           3:0] s_axi_arregion,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [    RESP_W-1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // AXI4 manager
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

    // Packer
    output logic      [A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_valid,
    output qd_txfit_t [A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_fit,
    output qd_txmsg_t [A_SRCS-1:0][          1:0] ax_pk_msg,
    input  logic      [A_SRCS-1:0][          1:0] pk_ax_pop,

    // Unpacker
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the AXI pools have queues here, and each keeps the fields its class uses
    input logic      [POOLS-1:0][1:0] up_rx_valid,
    input qd_rxent_t [POOLS-1:0][1:0] up_rx_ent,
    input logic      [POOLS-1:0][1:0] up_rx_commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Credits
    output logic [POOLS-1:0][      1:0] ax_crd_free,
    output logic [POOLS-1:0][CRD_W-1:0] ax_crd_avail,

    // Link state
    output logic ax_lsm_overflow,
    output logic ax_lsm_idle,
    input  logic lsm_ax_link_reset,
    input  logic lsm_ax_closed
);

  localparam int unsigned TXREQ_W = $bits(qd_ax_txreq_t);
  localparam int unsigned RXREQ_W = $bits(qd_ax_rxreq_t);
  localparam int unsigned RSP_W = $bits(qd_ax_rsp_t);
  localparam int unsigned WLINE_W = $bits(qd_ax_wline_t);
  localparam int unsigned DAT_W = $bits(qd_ax_dat_t);
  localparam int unsigned FIT_W = $bits(qd_txfit_t);
  localparam qd_txfit_t RSP_FIT = '{line: 1'b0, ext: 1'b0};
  localparam qd_txfit_t DAT_FIT = '{line: 1'b1, ext: 1'b0};
  localparam int unsigned RX_FREE_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned TX_LINE_CNT_W = $clog2(TX_LINE_DEPTH + 1);
  localparam int unsigned TX_RSP_CNT_W = $clog2(TX_RSP_DEPTH + 1);
  localparam logic [RX_FREE_W-1:0] RX_EMPTY = RX_FREE_W'(RX_DEPTH);
  localparam int unsigned A_REQ = 0;
  localparam int unsigned A_RSP = 1;
  localparam int unsigned A_DAT = 2;

  logic                                         rd_closed_q;
  logic                                         wr_closed_q;
  logic                                         unused_wlast;
  logic                                         rd_idle;
  logic                                         wr_idle;

  // Request ports as the bridge sees them, shut while the link drains or sleeps
  logic                                         open_awvalid;
  logic                                         open_awready;
  logic                                         open_arvalid;
  logic                                         open_arready;

  // Credit sums and flags, registered for the credit unit and the link state machine
  logic        [        POOLS-1:0][        1:0] crd_free_d;
  logic        [        POOLS-1:0][  CRD_W-1:0] crd_avail_d;
  logic        [        POOLS-1:0][        1:0] crd_free_q;
  logic        [        POOLS-1:0][  CRD_W-1:0] crd_avail_q;
  logic                                         pools_full;
  logic                                         outputs_idle;
  logic                                         idle_q;
  logic                                         overflow_q;
  logic        [TX_LINE_CNT_W-1:0]              txq_req_count;
  logic        [ TX_RSP_CNT_W-1:0]              txq_rsp_count;

  // Subordinate to the request queue
  logic                                         rd_txq_valid;
  logic        [     AXI_ID_W-1:0]              rd_txq_id;
  logic        [      LADDR_W-1:0]              rd_txq_laddr;
  qd_ax_geom_t                                  rd_txq_geom;
  qd_axattr_t                                   rd_txq_attr;
  logic                                         wr_txq_valid;
  logic        [     AXI_ID_W-1:0]              wr_txq_id;
  logic        [      LADDR_W-1:0]              wr_txq_laddr;
  qd_ax_geom_t                                  wr_txq_geom;
  qd_axattr_t                                   wr_txq_attr;
  logic        [       MASK_W-1:0]              wr_txq_mask;
  logic        [       LINE_W-1:0]              wr_txq_data;
  qd_ax_lreq_t                                  rd_lreq;
  qd_ax_lreq_t                                  wr_lreq;
  logic        [              1:0]              txq_req_in_valid;
  logic        [              1:0][TXREQ_W-1:0] txq_req_in_data;
  logic                                         txq_req_ready;
  qd_txfit_t   [              1:0]              txq_req_in_fit;
  logic        [              1:0][TXREQ_W-1:0] txq_req_out_data;

  // Manager to the response queues
  logic                                         mgr_txq_rsp_valid;
  qd_ax_rsp_t                                   mgr_txq_rsp;
  logic                                         txq_rsp_ready;
  logic        [              1:0][  RSP_W-1:0] txq_rsp_out_data;
  logic        [              1:0]              mgr_txq_dat_valid;
  qd_ax_dat_t  [              1:0]              mgr_txq_dat;
  logic                                         txq_dat_ready;
  logic        [TX_LINE_CNT_W-1:0]              txq_dat_count;
  logic        [              1:0][  DAT_W-1:0] txq_dat_out_data;

  // Receive queues. Each is read one entry a cycle, so lane 1 of its head is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [              1:0]              rxq_req_in_valid;
  logic        [              1:0][RXREQ_W-1:0] rxq_req_in_data;
  logic        [              1:0]              rxq_req_out_valid;
  logic        [              1:0][RXREQ_W-1:0] rxq_req_out_data;
  logic                                         rxq_req_pop;
  logic        [    RX_FREE_W-1:0]              rxq_req_free;
  logic                                         rxq_req_overflow;
  logic        [              1:0]              rxq_wd_in_valid;
  logic        [              1:0][WLINE_W-1:0] rxq_wd_in_data;
  logic        [              1:0]              rxq_wd_out_valid;
  logic        [              1:0][WLINE_W-1:0] rxq_wd_out_data;
  logic                                         rxq_wd_pop;
  logic        [    RX_FREE_W-1:0]              rxq_wd_free;
  logic                                         rxq_wd_overflow;
  logic        [              1:0][  RSP_W-1:0] rxq_rsp_in_data;
  logic        [              1:0]              rxq_rsp_out_valid;
  logic        [              1:0][  RSP_W-1:0] rxq_rsp_out_data;
  logic                                         rxq_rsp_pop;
  logic        [    RX_FREE_W-1:0]              rxq_rsp_free;
  logic                                         rxq_rsp_overflow;
  logic        [              1:0][  DAT_W-1:0] rxq_dat_in_data;
  logic        [              1:0]              rxq_dat_out_valid;
  logic        [              1:0][  DAT_W-1:0] rxq_dat_out_data;
  logic                                         rxq_dat_pop;
  logic        [    RX_FREE_W-1:0]              rxq_dat_free;
  logic                                         rxq_dat_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count W beats by AWLEN
  assign unused_wlast = s_axi_wlast;

  // Report the bridge idle, registered below
  assign ax_lsm_idle  = idle_q;

  // Close AR and AW from a link reset until the older bursts of their own side are answered. They reopen
  // apart, so a master that feeds old W beats from a new read makes progress.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_closed_q <= 1'b0;
    end else if (lsm_ax_link_reset) begin
      rd_closed_q <= 1'b1;
    end else if (rd_idle) begin
      rd_closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_closed_q <= 1'b0;
    end else if (lsm_ax_link_reset) begin
      wr_closed_q <= 1'b1;
    end else if (wr_idle) begin
      wr_closed_q <= 1'b0;
    end
  end

  // Close AW and AR in low power by gating valid and ready. W beats of bursts already taken keep flowing, so
  // a drain can finish.
  assign open_awvalid  = s_axi_awvalid && !lsm_ax_closed;
  assign s_axi_awready = open_awready && !lsm_ax_closed;
  assign open_arvalid  = s_axi_arvalid && !lsm_ax_closed;
  assign s_axi_arready = open_arready && !lsm_ax_closed;

  qd_axib_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axi_arvalid    (open_arvalid),
      .s_axi_arready    (open_arready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arlock     (s_axi_arlock),
      .s_axi_arcache    (s_axi_arcache),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arqos      (s_axi_arqos),
      .s_axi_arregion   (s_axi_arregion),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .rd_txq_valid     (rd_txq_valid),
      .rd_txq_id        (rd_txq_id),
      .rd_txq_laddr     (rd_txq_laddr),
      .rd_txq_geom      (rd_txq_geom),
      .rd_txq_attr      (rd_txq_attr),
      .txq_rd_ready     (txq_req_ready),
      .rxq_rd_valid     (rxq_dat_out_valid[0]),
      .rxq_rd_dat       (qd_ax_dat_t'(rxq_dat_out_data[0])),
      .rxq_rd_empty     (rxq_dat_free == RX_EMPTY),
      .rd_rxq_pop       (rxq_dat_pop),
      .lsm_ax_link_reset(lsm_ax_link_reset),
      .ax_closed        (rd_closed_q),
      .rd_idle          (rd_idle)
  );

  qd_axib_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (open_awvalid),
      .s_axi_awready (open_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .wr_txq_valid  (wr_txq_valid),
      .wr_txq_id     (wr_txq_id),
      .wr_txq_laddr  (wr_txq_laddr),
      .wr_txq_geom   (wr_txq_geom),
      .wr_txq_attr   (wr_txq_attr),
      .wr_txq_mask   (wr_txq_mask),
      .wr_txq_data   (wr_txq_data),
      .txq_wr_ready  (txq_req_ready),
      .rxq_wr_valid  (rxq_rsp_out_valid[0]),
      .rxq_wr_rsp    (qd_ax_rsp_t'(rxq_rsp_out_data[0])),
      .rxq_wr_empty  (rxq_rsp_free == RX_EMPTY),
      .wr_rxq_pop    (rxq_rsp_pop),
      .ax_closed     (wr_closed_q),
      .wr_idle       (wr_idle)
  );

  qd_axib_mgr u_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awregion   (m_axi_awregion),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arregion   (m_axi_arregion),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .rxq_mgr_req_valid(rxq_req_out_valid[0]),
      .rxq_mgr_req      (qd_ax_rxreq_t'(rxq_req_out_data[0])),
      .mgr_rxq_req_pop  (rxq_req_pop),
      .rxq_mgr_wd_valid (rxq_wd_out_valid[0]),
      .rxq_mgr_wd       (qd_ax_wline_t'(rxq_wd_out_data[0])),
      .mgr_rxq_wd_pop   (rxq_wd_pop),
      .mgr_txq_rsp_valid(mgr_txq_rsp_valid),
      .mgr_txq_rsp      (mgr_txq_rsp),
      .txq_mgr_rsp_ready(txq_rsp_ready),
      .mgr_txq_dat_valid(mgr_txq_dat_valid),
      .mgr_txq_dat      (mgr_txq_dat),
      .txq_mgr_dat_ready(txq_dat_ready),
      .txq_mgr_dat_count(txq_dat_count),
      .lsm_ax_link_reset(lsm_ax_link_reset)
  );

  // Line requests, writes in lane 0 when both come in one cycle. The write's valid comes from flops and the W
  // port, while the read's waits for the bad-burst check of the AR port, so only the write chooses the lane.
  always_comb begin
    rd_lreq       = '0;
    rd_lreq.id    = rd_txq_id;
    rd_lreq.laddr = rd_txq_laddr;
    rd_lreq.geom  = rd_txq_geom;
    rd_lreq.attr  = rd_txq_attr;
    wr_lreq       = '0;
    wr_lreq.write = 1'b1;
    wr_lreq.id    = wr_txq_id;
    wr_lreq.laddr = wr_txq_laddr;
    wr_lreq.geom  = wr_txq_geom;
    wr_lreq.attr  = wr_txq_attr;
    wr_lreq.mask  = wr_txq_mask;
    wr_lreq.data  = wr_txq_data;
  end

  assign txq_req_in_valid   = {rd_txq_valid && wr_txq_valid, rd_txq_valid || wr_txq_valid};
  assign txq_req_in_data[0] = wr_txq_valid ? lreq_encode(wr_lreq) : lreq_encode(rd_lreq);
  assign txq_req_in_data[1] = lreq_encode(rd_lreq);
  assign txq_req_in_fit[0]  = '{line: wr_txq_valid, ext: 1'b0};
  assign txq_req_in_fit[1]  = '{line: 1'b0, ext: 1'b0};

  // The queues show the packer their entries before the registered pop, from flops
  qd_txq #(
      .WIDTH(TXREQ_W),
      .FIT_W(FIT_W),
      .DEPTH(TX_LINE_DEPTH)
  ) u_txq_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_ax_link_reset),
      .in_valid        (txq_req_in_valid),
      .in_ready        (txq_req_ready),
      .in_data         (txq_req_in_data),
      .in_fit          (txq_req_in_fit),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (ax_pk_valid[A_REQ]),
      .out_fit         (ax_pk_fit[A_REQ]),
      .out_data        (txq_req_out_data),
      .out_pop         (pk_ax_pop[A_REQ]),
      .count           (txq_req_count)
  );

  qd_txq #(
      .WIDTH   (RSP_W),
      .FIT_W   (FIT_W),
      .DEPTH   (TX_RSP_DEPTH),
      .IN_LANES(1)
  ) u_txq_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_ax_link_reset),
      .in_valid        ({1'b0, mgr_txq_rsp_valid}),
      .in_ready        (txq_rsp_ready),
      .in_data         ({mgr_txq_rsp, mgr_txq_rsp}),
      .in_fit          ({RSP_FIT, RSP_FIT}),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (ax_pk_valid[A_RSP]),
      .out_fit         (ax_pk_fit[A_RSP]),
      .out_data        (txq_rsp_out_data),
      .out_pop         (pk_ax_pop[A_RSP]),
      .count           (txq_rsp_count)
  );

  qd_txq #(
      .WIDTH(DAT_W),
      .FIT_W(FIT_W),
      .DEPTH(TX_LINE_DEPTH)
  ) u_txq_dat (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_ax_link_reset),
      .in_valid        (mgr_txq_dat_valid),
      .in_ready        (txq_dat_ready),
      .in_data         (mgr_txq_dat),
      .in_fit          ({DAT_FIT, DAT_FIT}),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (ax_pk_valid[A_DAT]),
      .out_fit         (ax_pk_fit[A_DAT]),
      .out_data        (txq_dat_out_data),
      .out_pop         (pk_ax_pop[A_DAT]),
      .count           (txq_dat_count)
  );

  // Turn the head payload into packer messages
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      qd_ax_txreq_t   req;
      qd_ax_rsp_t     rsp;
      qd_ax_dat_t     dat;
      qd_hslot_arsp_t rsp_slot;
      qd_hslot_arsp_t dat_slot;

      req = qd_ax_txreq_t'(txq_req_out_data[lane]);
      rsp = qd_ax_rsp_t'(txq_rsp_out_data[lane]);
      dat = qd_ax_dat_t'(txq_dat_out_data[lane]);

      ax_pk_msg[A_REQ][lane] = '0;
      ax_pk_msg[A_REQ][lane].full = 1'b1;
      ax_pk_msg[A_REQ][lane].line = req.write;
      ax_pk_msg[A_REQ][lane].head = req.head;
      ax_pk_msg[A_REQ][lane].atag = req.atag;
      ax_pk_msg[A_REQ][lane].data = req.data;

      rsp_slot = '0;
      rsp_slot.kind = MK_A_RSP;
      rsp_slot.id = rsp.id;
      rsp_slot.resp = rsp.resp;
      ax_pk_msg[A_RSP][lane] = '0;
      ax_pk_msg[A_RSP][lane].head = SLOT_W'(rsp_slot);

      dat_slot = '0;
      dat_slot.kind = MK_A_DAT;
      dat_slot.id = dat.id;
      dat_slot.resp = dat.resp;
      dat_slot.resp_second = dat.resp_second;
      dat_slot.two = dat.two;
      ax_pk_msg[A_DAT][lane] = '0;
      ax_pk_msg[A_DAT][lane].line = 1'b1;
      ax_pk_msg[A_DAT][lane].head = SLOT_W'(dat_slot);
      ax_pk_msg[A_DAT][lane].data = dat.data;
    end
  end

  // Receive entries
  for (genvar lane = 0; lane < 2; lane++) begin : g_push
    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved fields of the images are not kept
    qd_slot_areq_t  req_slot;
    qd_areq_read_t  read_half;
    qd_hslot_arsp_t rsp_slot;
    qd_hslot_arsp_t dat_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    qd_ax_wline_t   wline;
    qd_ax_rxreq_t   rxreq;
    qd_ax_rsp_t     rsp;
    qd_ax_dat_t     dat;

    assign req_slot = qd_slot_areq_t'(up_rx_ent[POOL_A_REQ][lane].head);
    assign rsp_slot = qd_hslot_arsp_t'(up_rx_ent[POOL_A_RSP][lane].head[HSLOT_W-1:0]);
    assign dat_slot = qd_hslot_arsp_t'(up_rx_ent[POOL_A_DAT][lane].head[HSLOT_W-1:0]);

    assign rxreq.write = (req_slot.kind == MK_A_WREQ);
    assign rxreq.id = req_slot.id;
    assign rxreq.laddr = req_slot.laddr;
    assign read_half = qd_areq_read_t'(req_slot.mask);
    assign rxreq.geom.offset = req_slot.offset;
    assign rxreq.geom.size = req_slot.size;
    assign rxreq.geom.shape = req_slot.shape;
    assign rxreq.attr = read_half.attr;
    assign rxreq.mask = req_slot.mask;
    assign rxreq.geom.stop = read_half.stop;
    assign wline.attr = qd_axattr_t'(up_rx_ent[POOL_A_WD][lane].atag);
    assign wline.data = up_rx_ent[POOL_A_WD][lane].data;
    assign rsp.id = rsp_slot.id;
    assign rsp.resp = rsp_slot.resp;
    assign dat.id = dat_slot.id;
    assign dat.resp = dat_slot.resp;
    assign dat.resp_second = dat_slot.resp_second;
    assign dat.two = dat_slot.two;
    assign dat.data = up_rx_ent[POOL_A_DAT][lane].data;

    assign rxq_req_in_data[lane] = rxreq;
    assign rxq_wd_in_data[lane] = wline;
    assign rxq_rsp_in_data[lane] = rsp;
    assign rxq_dat_in_data[lane] = dat;
  end

  // The manager's queues are flushed by a link reset and the subordinate's are kept
  assign rxq_req_in_valid = lsm_ax_link_reset ? 2'b00 : up_rx_valid[POOL_A_REQ];
  assign rxq_wd_in_valid  = lsm_ax_link_reset ? 2'b00 : up_rx_valid[POOL_A_WD];

  qd_rqueue #(
      .WIDTH(RXREQ_W),
      .DEPTH(RX_DEPTH)
  ) u_rxq_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (lsm_ax_link_reset),
      .in_valid (rxq_req_in_valid),
      .in_data  (rxq_req_in_data),
      .in_commit(up_rx_commit[POOL_A_REQ][0]),
      .out_valid(rxq_req_out_valid),
      .out_data (rxq_req_out_data),
      .out_pop  ({1'b0, rxq_req_pop}),
      .free     (rxq_req_free),
      .overflow (rxq_req_overflow)
  );

  qd_rqueue #(
      .WIDTH(WLINE_W),
      .DEPTH(RX_DEPTH)
  ) u_rxq_wd (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (lsm_ax_link_reset),
      .in_valid (rxq_wd_in_valid),
      .in_data  (rxq_wd_in_data),
      .in_commit(up_rx_commit[POOL_A_WD][0]),
      .out_valid(rxq_wd_out_valid),
      .out_data (rxq_wd_out_data),
      .out_pop  ({1'b0, rxq_wd_pop}),
      .free     (rxq_wd_free),
      .overflow (rxq_wd_overflow)
  );

  qd_rqueue #(
      .WIDTH(RSP_W),
      .DEPTH(RX_DEPTH)
  ) u_rxq_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (up_rx_valid[POOL_A_RSP]),
      .in_data  (rxq_rsp_in_data),
      .in_commit(up_rx_commit[POOL_A_RSP][0]),
      .out_valid(rxq_rsp_out_valid),
      .out_data (rxq_rsp_out_data),
      .out_pop  ({1'b0, rxq_rsp_pop}),
      .free     (rxq_rsp_free),
      .overflow (rxq_rsp_overflow)
  );

  qd_rqueue #(
      .WIDTH(DAT_W),
      .DEPTH(RX_DEPTH)
  ) u_rxq_dat (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (up_rx_valid[POOL_A_DAT]),
      .in_data  (rxq_dat_in_data),
      .in_commit(up_rx_commit[POOL_A_DAT][0]),
      .out_valid(rxq_dat_out_valid),
      .out_data (rxq_dat_out_data),
      .out_pop  ({1'b0, rxq_dat_pop}),
      .free     (rxq_dat_free),
      .overflow (rxq_dat_overflow)
  );

  // Entries freed and advertised per pool
  always_comb begin
    crd_free_d = '0;
    crd_avail_d = '0;
    crd_free_d[POOL_A_REQ] = {1'b0, rxq_req_pop};
    crd_free_d[POOL_A_WD] = {1'b0, rxq_wd_pop};
    crd_free_d[POOL_A_RSP] = {1'b0, rxq_rsp_pop};
    crd_free_d[POOL_A_DAT] = {1'b0, rxq_dat_pop};
    crd_avail_d[POOL_A_REQ] = CRD_W'(rxq_req_free);
    crd_avail_d[POOL_A_WD] = CRD_W'(rxq_wd_free);
    crd_avail_d[POOL_A_RSP] = CRD_W'(rxq_rsp_free);
    crd_avail_d[POOL_A_DAT] = CRD_W'(rxq_dat_free);
  end

  // Note every AXI pool at its full size and no message left at an output
  always_comb begin
    pools_full = 1'b1;
    for (int unsigned pool = 32'(POOL_A_REQ); pool <= 32'(POOL_A_DAT); pool++) begin
      if (crd_avail_d[pool] != CRD_W'(RX_DEPTH)) begin
        pools_full = 1'b0;
      end
    end
  end

  assign outputs_idle = !s_axi_bvalid && !s_axi_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid;

  // Register the credit sums and the flags. The freed and the free entries take the same cycle of delay, so
  // the CRD_INIT snapshot still counts every entry once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q  <= '0;
      crd_avail_q <= '0;
      idle_q      <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      crd_free_q <= crd_free_d;
      crd_avail_q <= crd_avail_d;
      idle_q      <= rd_idle && wr_idle && (txq_req_count == '0) && (txq_rsp_count == '0) &&
          (txq_dat_count == '0) && pools_full && outputs_idle;
      overflow_q <= rxq_req_overflow || rxq_wd_overflow || rxq_rsp_overflow || rxq_dat_overflow;
    end
  end

  assign ax_crd_free     = crd_free_q;
  assign ax_crd_avail    = crd_avail_q;
  assign ax_lsm_overflow = overflow_q;

endmodule
