// Top-level port checker

`define QD_CHK_LANES2(NAME, VALID, READY, PAYLOAD) \
  NAME``_order_a : assert property (@(posedge clk) disable iff (!rst_n) VALID[1] |-> VALID[0]); \
  NAME``_hold0_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[0] && !READY |=> VALID[0] && $stable(PAYLOAD[0])); \
  NAME``_hold1_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[1] && !READY |=> VALID[1] && $stable(PAYLOAD[1]));

`define QD_CHK_LANES1(NAME, VALID, READY, PAYLOAD) \
  NAME``_hold_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID && !READY |=> VALID && $stable(PAYLOAD));

module qd_top_chk
  import qd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  role_home,
    input logic     [HALF_W-1:0] phy_tx_data,
    input logic                  phy_tx_valid,
    input logic     [HALF_W-1:0] phy_rx_data,
    input logic                  phy_rx_valid,
    input logic                  phy_link_up,
    input logic                  phy_width_x8,
    input logic                  phy_retrain_req,
    input logic                  phy_retrain_ack,
    input logic     [  SB_W-1:0] sb_tx_msg,
    input logic                  sb_tx_valid,
    input logic                  sb_tx_ready,
    input logic     [  SB_W-1:0] sb_rx_msg,
    input logic                  sb_rx_valid,
    input logic     [       1:0] rq_req_valid,
    input logic                  rq_req_ready,
    input qd_creq_t [       1:0] rq_req,
    input logic                  rq_snp_valid,
    input logic                  rq_snp_ready,
    input qd_csnp_t              rq_snp,
    input logic     [       1:0] rq_cmp_valid,
    input logic                  rq_cmp_ready,
    input qd_crsp_t [       1:0] rq_cmp,
    input logic     [       1:0] rq_srsp_valid,
    input logic                  rq_srsp_ready,
    input qd_crsp_t [       1:0] rq_srsp,
    input logic     [       1:0] rq_rdat_valid,
    input logic                  rq_rdat_ready,
    input qd_cdat_t [       1:0] rq_rdat,
    input logic     [       1:0] rq_sdat_valid,
    input logic                  rq_sdat_ready,
    input qd_cdat_t [       1:0] rq_sdat,
    input logic     [       1:0] mc_req_valid,
    input logic                  mc_req_ready,
    input qd_creq_t [       1:0] mc_req,
    input logic                  mc_snp_valid,
    input logic                  mc_snp_ready,
    input qd_csnp_t              mc_snp,
    input logic     [       1:0] mc_cmp_valid,
    input logic                  mc_cmp_ready,
    input qd_crsp_t [       1:0] mc_cmp,
    input logic     [       1:0] mc_srsp_valid,
    input logic                  mc_srsp_ready,
    input qd_crsp_t [       1:0] mc_srsp,
    input logic     [       1:0] mc_rdat_valid,
    input logic                  mc_rdat_ready,
    input qd_cdat_t [       1:0] mc_rdat,
    input logic     [       1:0] mc_sdat_valid,
    input logic                  mc_sdat_ready,
    input qd_cdat_t [       1:0] mc_sdat,
    input logic                  tl_req_valid,
    input logic                  tl_req_ready,
    input logic                  tl_rdata_valid,
    input logic                  tl_rdata_ready,
    input logic                  tl_wrsp_valid,
    input logic                  tl_wrsp_ready,
    input logic                  s_axi_awready,
    input logic                  s_axi_wready,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_arready,
    input logic                  s_axi_rvalid,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_rready,
    input logic                  st_in_ready,
    input logic                  st_out_valid,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,

    // Internal nets of the top level
    input logic                  lsm_crd_snap,
    input logic [POOLS-1:0][1:0] up_rx_commit
);

  localparam int unsigned START_EDGES = 4;

  // Start with no edge seen, because simulation applies the asynchronous reset only at an edge
  logic       reset_held_q = 1'b0;
  logic [2:0] start_edges_q;
  logic       start_done;
  logic       host_ports_quiet;
  logic       home_ports_quiet;
  logic       axi_stream_quiet;
  logic       accept_ready;

  // Count edges after reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_edges_q <= '0;
    end else if (!start_done) begin
      start_edges_q <= start_edges_q + 3'd1;
    end
  end

  // Note a reset held over an edge
  always_ff @(posedge clk) begin
    reset_held_q <= !rst_n;
  end

  assign start_done = (start_edges_q == 3'(START_EDGES));

  // Group the outputs of each port set
  assign host_ports_quiet = !rq_req_ready && !rq_snp_valid && (rq_cmp_valid == 2'b00)
      && !rq_srsp_ready && (rq_rdat_valid == 2'b00) && !rq_sdat_ready;
  assign home_ports_quiet = (mc_req_valid == 2'b00) && !mc_snp_ready && !mc_cmp_ready
      && (mc_srsp_valid == 2'b00) && !mc_rdat_ready && (mc_sdat_valid == 2'b00) && !tl_req_valid
      && !tl_rdata_ready && !tl_wrsp_ready;
  assign axi_stream_quiet = !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready
      && !s_axi_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid
      && !m_axi_rready && !st_in_ready && !st_out_valid;
  assign accept_ready = rq_req_ready || rq_srsp_ready || rq_sdat_ready || mc_snp_ready
      || mc_cmp_ready || mc_rdat_ready || (apb_psel && apb_penable && apb_pready) || s_axi_awready
      || s_axi_wready || s_axi_arready || m_axi_bready || m_axi_rready || st_in_ready;

  // Quiet outputs in reset
  reset_quiet_a :
  assert property (@(posedge clk)
    !rst_n && reset_held_q |-> host_ports_quiet && home_ports_quiet && axi_stream_quiet
      && !phy_tx_valid
      && !sb_tx_valid && !apb_pready);

  // Nothing accepted before the fifth edge after release
  start_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) !start_done |-> !accept_ready);

  // Idle ports of the other role
  host_role_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_done && !role_home |-> home_ports_quiet);
  home_role_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_done && role_home |-> host_ports_quiet);

  // Strap stable after release
  role_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(role_home));

  // Coherent channels
  `QD_CHK_LANES2(rq_req, rq_req_valid, rq_req_ready, rq_req)
  `QD_CHK_LANES1(rq_snp, rq_snp_valid, rq_snp_ready, rq_snp)
  `QD_CHK_LANES2(rq_cmp, rq_cmp_valid, rq_cmp_ready, rq_cmp)
  `QD_CHK_LANES2(rq_srsp, rq_srsp_valid, rq_srsp_ready, rq_srsp)
  `QD_CHK_LANES2(rq_rdat, rq_rdat_valid, rq_rdat_ready, rq_rdat)
  `QD_CHK_LANES2(rq_sdat, rq_sdat_valid, rq_sdat_ready, rq_sdat)
  `QD_CHK_LANES2(mc_req, mc_req_valid, mc_req_ready, mc_req)
  `QD_CHK_LANES1(mc_snp, mc_snp_valid, mc_snp_ready, mc_snp)
  `QD_CHK_LANES2(mc_cmp, mc_cmp_valid, mc_cmp_ready, mc_cmp)
  `QD_CHK_LANES2(mc_srsp, mc_srsp_valid, mc_srsp_ready, mc_srsp)
  `QD_CHK_LANES2(mc_rdat, mc_rdat_valid, mc_rdat_ready, mc_rdat)
  `QD_CHK_LANES2(mc_sdat, mc_sdat_valid, mc_sdat_ready, mc_sdat)

  // Sideband and retrain handshakes
  `QD_CHK_LANES1(sb_tx, sb_tx_valid, sb_tx_ready, sb_tx_msg)
  retrain_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_retrain_req && !phy_retrain_ack |=> phy_retrain_req);

  // The port units register their free entries, so the CRD_INIT snapshot counts the queues of the cycle before.
  // No receive queue commit may fall in that cycle or in the snapshot's own. Writes ahead of the accept take no
  // free entry until they commit.
  snap_no_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsm_crd_snap |-> (up_rx_commit == '0) && ($past(up_rx_commit) == '0));

  // Registers without wait states
  apb_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && start_done |-> apb_pready);
  apb_error_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_psel && apb_penable && apb_pready);

endmodule

`undef QD_CHK_LANES2
`undef QD_CHK_LANES1

bind qd_top qd_top_chk u_qd_top_chk (.*);
