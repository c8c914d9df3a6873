// Quantock-D2D adapter top level

module qd_top
  import qd_pkg::*;
  import qd_axib_pkg::A_SRCS;
  import qd_tag_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  role_home,

  // PHY data
  output logic [HALF_W-1:0]     phy_tx_data,
  output logic                  phy_tx_valid,
  input  logic [HALF_W-1:0]     phy_rx_data,
  input  logic                  phy_rx_valid,

  // PHY control
  input  logic                  phy_link_up,
  input  logic                  phy_width_x8,
  output logic                  phy_retrain_req,
  input  logic                  phy_retrain_ack,

  // Sideband
  output logic [SB_W-1:0]       sb_tx_msg,
  output logic                  sb_tx_valid,
  input  logic                  sb_tx_ready,
  input  logic [SB_W-1:0]       sb_rx_msg,
  input  logic                  sb_rx_valid,

  // Host requester port
  input  logic [1:0]            rq_req_valid,
  output logic                  rq_req_ready,
  input  qd_creq_t [1:0]        rq_req,
  output logic                  rq_snp_valid,
  input  logic                  rq_snp_ready,
  output qd_csnp_t              rq_snp,
  output logic [1:0]            rq_cmp_valid,
  input  logic                  rq_cmp_ready,
  output qd_crsp_t [1:0]        rq_cmp,
  input  logic [1:0]            rq_srsp_valid,
  output logic                  rq_srsp_ready,
  input  qd_crsp_t [1:0]        rq_srsp,
  output logic [1:0]            rq_rdat_valid,
  input  logic                  rq_rdat_ready,
  output qd_cdat_t [1:0]        rq_rdat,
  input  logic [1:0]            rq_sdat_valid,
  output logic                  rq_sdat_ready,
  input  qd_cdat_t [1:0]        rq_sdat,

  // Home memory-controller port
  output logic [1:0]            mc_req_valid,
  input  logic                  mc_req_ready,
  output qd_creq_t [1:0]        mc_req,
  input  logic                  mc_snp_valid,
  output logic                  mc_snp_ready,
  input  qd_csnp_t              mc_snp,
  input  logic [1:0]            mc_cmp_valid,
  output logic                  mc_cmp_ready,
  input  qd_crsp_t [1:0]        mc_cmp,
  output logic [1:0]            mc_srsp_valid,
  input  logic                  mc_srsp_ready,
  output qd_crsp_t [1:0]        mc_srsp,
  input  logic [1:0]            mc_rdat_valid,
  output logic                  mc_rdat_ready,
  input  qd_cdat_t [1:0]        mc_rdat,
  output logic [1:0]            mc_sdat_valid,
  input  logic                  mc_sdat_ready,
  output qd_cdat_t [1:0]        mc_sdat,

  // Tag-line port
  output logic                  tl_req_valid,
  input  logic                  tl_req_ready,
  output logic                  tl_req_write,
  output logic [ADDR_W-1:0]     tl_req_addr,
  output logic [LINE_W-1:0]     tl_req_data,
  input  logic                  tl_rdata_valid,
  output logic                  tl_rdata_ready,
  input  logic [LINE_W-1:0]     tl_rdata,
  input  logic                  tl_wrsp_valid,
  output logic                  tl_wrsp_ready,

  // AXI4 subordinate
  input  logic                  s_axi_awvalid,
  output logic                  s_axi_awready,
  input  logic [AXI_ID_W-1:0]   s_axi_awid,
  input  logic [ADDR_W-1:0]     s_axi_awaddr,
  input  logic [7:0]            s_axi_awlen,
  input  logic [2:0]            s_axi_awsize,
  input  logic [1:0]            s_axi_awburst,
  input  logic                  s_axi_awlock,
  input  logic [3:0]            s_axi_awcache,
  input  logic [2:0]            s_axi_awprot,
  input  logic [3:0]            s_axi_awqos,
  input  logic [3:0]            s_axi_awregion,
  input  logic                  s_axi_wvalid,
  output logic                  s_axi_wready,
  input  logic [AXI_DATA_W-1:0] s_axi_wdata,
  input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
  input  logic                  s_axi_wlast,
  output logic                  s_axi_bvalid,
  input  logic                  s_axi_bready,
  output logic [AXI_ID_W-1:0]   s_axi_bid,
  output logic [1:0]            s_axi_bresp,
  input  logic                  s_axi_arvalid,
  output logic                  s_axi_arready,
  input  logic [AXI_ID_W-1:0]   s_axi_arid,
  input  logic [ADDR_W-1:0]     s_axi_araddr,
  input  logic [7:0]            s_axi_arlen,
  input  logic [2:0]            s_axi_arsize,
  input  logic [1:0]            s_axi_arburst,
  input  logic                  s_axi_arlock,
  input  logic [3:0]            s_axi_arcache,
  input  logic [2:0]            s_axi_arprot,
  input  logic [3:0]            s_axi_arqos,
  input  logic [3:0]            s_axi_arregion,
  output logic                  s_axi_rvalid,
  input  logic                  s_axi_rready,
  output logic [AXI_ID_W-1:0]   s_axi_rid,
  output logic [AXI_DATA_W-1:0] s_axi_rdata,
  output logic [1:0]            s_axi_rresp,
  output logic                  s_axi_rlast,

  // AXI4 manager
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_ID_W-1:0]   m_axi_awid,
  output logic [ADDR_W-1:0]     m_axi_awaddr,
  output logic [7:0]            m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic                  m_axi_awlock,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic [3:0]            m_axi_awqos,
  output logic [3:0]            m_axi_awregion,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [AXI_ID_W-1:0]   m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [AXI_ID_W-1:0]   m_axi_arid,
  output logic [ADDR_W-1:0]     m_axi_araddr,
  output logic [7:0]            m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  output logic [3:0]            m_axi_arqos,
  output logic [3:0]            m_axi_arregion,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [AXI_ID_W-1:0]   m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,

  // Stream
  input  logic                  st_in_valid,
  output logic                  st_in_ready,
  input  logic [LINE_W-1:0]     st_in_data,
  input  logic                  st_in_last,
  input  logic [6:0]            st_in_bytes,
  output logic                  st_out_valid,
  input  logic                  st_out_ready,
  output logic [LINE_W-1:0]     st_out_data,
  output logic                  st_out_last,
  output logic [6:0]            st_out_bytes,

  // APB4 registers
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,
  output logic                  irq
);

  // Reset and strap
  logic rst_n_unit;
  logic role;

  qd_reset u_reset (
    .clk       (clk),
    .rst_n     (rst_n),
    .role_home (role_home),
    .rst_n_unit(rst_n_unit),
    .role      (role)
  );

  // Registers
  qd_cfg_t    flt_cfg;
  qd_ls_sts_t lsm_flt_sts;
  qd_ls_evt_t lsm_flt_evt;
  qd_rp_evt_t rp_flt_evt;

  // Transmit pipeline
  logic                          lsm_tx_adv;
  logic [SRCS-1:0][FIT_VIEWS-1:0]      src_pk_valid;
  qd_txfit_t [SRCS-1:0][FIT_VIEWS-1:0] src_pk_fit;
  qd_txmsg_t [SRCS-1:0][1:0]     src_pk_msg;
  logic [SRCS-1:0][1:0]          pk_src_pop;
  logic                          rp_pk_plan_s1;
  logic                          rp_pk_grant_s1;
  logic                          pk_rp_valid_s3;
  logic                          pk_rp_half1_s3;
  logic [HALF_W-1:0]             pk_rp_data_s3;
  logic                          rp_cc_valid_s3;
  logic                          rp_cc_half1_s3;
  logic [HALF_W-1:0]             rp_cc_data_s3;
  logic [SEQ_W-1:0]              rp_cc_ack_s4;
  logic                          rp_cc_nak_s4;
  logic                          cc_lsm_valid_s5;
  logic                          cc_lsm_half1_s5;
  logic [HALF_W-1:0]             cc_lsm_data_s5;

  // Receive pipeline
  logic                          lsm_rx_valid_r1;
  logic                          lsm_rx_half1_r1;
  logic [HALF_W-1:0]             lsm_rx_data_r1;
  logic                          cc_rx_valid_r3;
  logic                          cc_rx_half1_r3;
  logic                          cc_rx_good_r3;
  logic                          rp_up_done_r3;
  logic                          rp_up_accept_r3;
  logic [POOLS-1:0][1:0]         up_rx_valid;
  qd_rxent_t [POOLS-1:0][1:0]    up_rx_ent;
  logic [POOLS-1:0][1:0]         up_rx_commit;

  // Credits
  logic [POOLS-1:0][AVAIL_W-1:0] crd_pk_avail;
  logic [POOLS-1:0][DEBIT_W-1:0] pk_crd_debit;
  logic [POOLS-1:0][RET_W-1:0]   crd_pk_ret;
  logic                          crd_pk_ret_pending;
  logic                          pk_crd_ret_taken;
  logic [POOLS-1:0][HELD_W-1:0]  pk_crd_held;
  logic                          up_crd_ret_valid;
  logic [POOLS-1:0][RET_W-1:0]   up_crd_ret;
  logic [POOLS-1:0]              up_crd_partial;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each unit drives zero for the pools of the others, which are not read
  logic [POOLS-1:0][1:0]         cp_crd_free;
  logic [POOLS-1:0][CRD_W-1:0]   cp_crd_avail;
  logic [POOLS-1:0][1:0]         ax_crd_free;
  logic [POOLS-1:0][CRD_W-1:0]   ax_crd_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]                    st_crd_free;
  logic [CRD_W-1:0]              st_crd_avail;
  logic [POOLS-1:0][1:0]         port_crd_free;
  logic [POOLS-1:0][CRD_W-1:0]   port_crd_avail;
  logic [POOLS-1:0][1:0]         up_cp_valid;
  logic [POOLS-1:0][CRD_W-1:0]   crd_lsm_init;
  logic                          crd_lsm_overflow;
  logic                          lsm_crd_snap;
  logic                          lsm_crd_load_valid;
  qd_pool_e                      lsm_crd_load_pool;
  logic [CRD_W-1:0]              lsm_crd_load_count;
  logic                          lsm_crd_clear;

  // Link control
  logic                          lsm_rp_active;
  logic                          lsm_rp_flush;
  logic                          lsm_rp_sync_valid;
  logic                          lsm_rp_ack_hold;
  logic [SEQ_W-1:0]              lsm_rp_sync_seq;
  logic [SEQ_W-1:0]              rp_lsm_next_seq;
  logic                          rp_lsm_empty;
  logic                          rp_lsm_retrain_req;
  logic                          rp_lsm_fatal;
  logic                          rp_lsm_bad_stream;
  logic                          lsm_up_flush;
  logic                          up_lsm_bad_encoding;
  logic                          lsm_pk_flush;
  logic                          lsm_cp_active;
  logic                          lsm_cp_link_reset;
  logic                          cp_lsm_overflow;
  logic                          ax_lsm_overflow;
  logic                          st_lsm_overflow;

  // Home tag path
  logic [1:0]                    cp_tx_req_valid;
  logic                          tx_cp_req_ready;
  qd_creq_t [1:0]                cp_tx_req;
  logic [1:0]                    tx_cp_cmp_valid;
  logic                          cp_tx_cmp_ready;
  qd_crsp_t [1:0]                tx_cp_cmp;
  logic [1:0]                    tx_cp_rdat_valid;
  logic                          cp_tx_rdat_ready;
  qd_cdat_t [1:0]                tx_cp_rdat;
  logic [1:0]                    tx_cp_rdat_pass;
  logic [1:0]                    tx_cp_rdat_zero;
  qd_status_e [1:0]              tx_cp_rdat_status;
  logic [1:0][ATAG_W-1:0]        tx_cp_rdat_atag;
  logic [1:0]                    tx_tc_look_valid;
  logic                          tc_tx_look_ready;
  qd_tlook_t [1:0]               tx_tc_look;
  logic [1:0]                    tc_tx_done_valid;
  qd_tdone_t [1:0]               tc_tx_done;
  logic [1:0]                    tc_tx_acc_valid;
  logic [1:0][TICKET_W-1:0]      tc_tx_acc;
  qd_tag_cfg_t                   flt_tag_cfg;
  logic                          flt_tc_rop_valid;
  qd_tag_rop_t                   flt_tc_rop;
  logic                          tc_flt_rop_busy;
  logic [1:0]                    tx_flt_fault_valid;
  qd_fault_t [1:0]               tx_flt_fault;
  qd_tx_evt_t                    tx_flt_evt;
  qd_tc_evt_t                    tc_flt_evt;
  logic                          cp_lsm_idle;

  // Low power
  logic                          lsm_cp_closed;
  logic [SEQ_W-1:0]              rp_lsm_tx_next;
  logic                          rp_lsm_acked;
  logic                          ax_lsm_idle;
  logic                          st_lsm_idle;

  // Coherent port queues
  logic [C_SRCS-1:0][FIT_VIEWS-1:0]      cp_pk_valid;
  qd_txfit_t [C_SRCS-1:0][FIT_VIEWS-1:0] cp_pk_fit;
  qd_txmsg_t [C_SRCS-1:0][1:0]   cp_pk_msg;
  logic [C_SRCS-1:0][1:0]        pk_cp_pop;

  // AXI and stream queues
  logic [A_SRCS-1:0][FIT_VIEWS-1:0]      ax_pk_valid;
  qd_txfit_t [A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_fit;
  qd_txmsg_t [A_SRCS-1:0][1:0]   ax_pk_msg;
  logic [FIT_VIEWS-1:0]          st_pk_valid;
  qd_txfit_t [FIT_VIEWS-1:0]     st_pk_fit;
  qd_txmsg_t [1:0]               st_pk_msg;

  // Give the coherent port the coherent pools only
  always_comb begin
    up_cp_valid = up_rx_valid;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (pool > POOL_C_DAT) begin
        up_cp_valid[pool] = 2'b00;
      end
    end
  end

  qd_cport u_cport (
    .clk              (clk),
    .rst_n            (rst_n_unit),
    .role             (role),
    .rq_req_valid     (rq_req_valid),
    .rq_req_ready     (rq_req_ready),
    .rq_req           (rq_req),
    .rq_snp_valid     (rq_snp_valid),
    .rq_snp_ready     (rq_snp_ready),
    .rq_snp           (rq_snp),
    .rq_cmp_valid     (rq_cmp_valid),
    .rq_cmp_ready     (rq_cmp_ready),
    .rq_cmp           (rq_cmp),
    .rq_srsp_valid    (rq_srsp_valid),
    .rq_srsp_ready    (rq_srsp_ready),
    .rq_srsp          (rq_srsp),
    .rq_rdat_valid    (rq_rdat_valid),
    .rq_rdat_ready    (rq_rdat_ready),
    .rq_rdat          (rq_rdat),
    .rq_sdat_valid    (rq_sdat_valid),
    .rq_sdat_ready    (rq_sdat_ready),
    .rq_sdat          (rq_sdat),
    .mc_req_valid     (cp_tx_req_valid),
    .mc_req_ready     (tx_cp_req_ready),
    .mc_req           (cp_tx_req),
    .mc_snp_valid     (mc_snp_valid),
    .mc_snp_ready     (mc_snp_ready),
    .mc_snp           (mc_snp),
    .mc_cmp_valid     (tx_cp_cmp_valid),
    .mc_cmp_ready     (cp_tx_cmp_ready),
    .mc_cmp           (tx_cp_cmp),
    .mc_srsp_valid    (mc_srsp_valid),
    .mc_srsp_ready    (mc_srsp_ready),
    .mc_srsp          (mc_srsp),
    .mc_rdat_valid    (tx_cp_rdat_valid),
    .mc_rdat_ready    (cp_tx_rdat_ready),
    .mc_rdat          (tx_cp_rdat),
    .mc_rdat_pass     (tx_cp_rdat_pass),
    .mc_rdat_zero     (tx_cp_rdat_zero),
    .mc_rdat_status   (tx_cp_rdat_status),
    .mc_rdat_atag     (tx_cp_rdat_atag),
    .mc_sdat_valid    (mc_sdat_valid),
    .mc_sdat_ready    (mc_sdat_ready),
    .mc_sdat          (mc_sdat),
    .cp_pk_valid      (cp_pk_valid),
    .cp_pk_fit        (cp_pk_fit),
    .cp_pk_msg        (cp_pk_msg),
    .pk_cp_pop        (pk_cp_pop),
    .up_rx_valid      (up_cp_valid),
    .up_rx_ent        (up_rx_ent),
    .up_rx_commit     (up_rx_commit),
    .cp_crd_free      (cp_crd_free),
    .cp_crd_avail     (cp_crd_avail),
    .cp_lsm_overflow  (cp_lsm_overflow),
    .cp_lsm_idle      (cp_lsm_idle),
    .lsm_cp_active    (lsm_cp_active),
    .lsm_cp_link_reset(lsm_cp_link_reset),
    .lsm_cp_closed    (lsm_cp_closed)
  );

  qd_axib u_axib (
    .clk              (clk),
    .rst_n            (rst_n_unit),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      (s_axi_awlen),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awlock     (s_axi_awlock),
    .s_axi_awcache    (s_axi_awcache),
    .s_axi_awprot     (s_axi_awprot),
    .s_axi_awqos      (s_axi_awqos),
    .s_axi_awregion   (s_axi_awregion),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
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
    .ax_pk_valid      (ax_pk_valid),
    .ax_pk_fit        (ax_pk_fit),
    .ax_pk_msg        (ax_pk_msg),
    .pk_ax_pop        (pk_src_pop[SRC_A_DAT:SRC_A_REQ]),
    .up_rx_valid      (up_rx_valid),
    .up_rx_ent        (up_rx_ent),
    .up_rx_commit     (up_rx_commit),
    .ax_crd_free      (ax_crd_free),
    .ax_crd_avail     (ax_crd_avail),
    .ax_lsm_overflow  (ax_lsm_overflow),
    .ax_lsm_idle      (ax_lsm_idle),
    .lsm_ax_link_reset(lsm_cp_link_reset),
    .lsm_ax_closed    (lsm_cp_closed)
  );

  qd_strm u_strm (
    .clk              (clk),
    .rst_n            (rst_n_unit),
    .st_in_valid      (st_in_valid),
    .st_in_ready      (st_in_ready),
    .st_in_data       (st_in_data),
    .st_in_last       (st_in_last),
    .st_in_bytes      (st_in_bytes),
    .st_out_valid     (st_out_valid),
    .st_out_ready     (st_out_ready),
    .st_out_data      (st_out_data),
    .st_out_last      (st_out_last),
    .st_out_bytes     (st_out_bytes),
    .st_pk_valid      (st_pk_valid),
    .st_pk_fit        (st_pk_fit),
    .st_pk_msg        (st_pk_msg),
    .pk_st_pop        (pk_src_pop[SRC_S_DAT]),
    .up_st_valid      (up_rx_valid[POOL_S_DAT]),
    .up_st_ent        (up_rx_ent[POOL_S_DAT]),
    .up_st_commit     (up_rx_commit[POOL_S_DAT]),
    .st_crd_free      (st_crd_free),
    .st_crd_avail     (st_crd_avail),
    .st_lsm_overflow  (st_lsm_overflow),
    .st_lsm_idle      (st_lsm_idle),
    .lsm_st_link_reset(lsm_cp_link_reset),
    .lsm_st_closed    (lsm_cp_closed)
  );

  // Tag checker between the memory-controller side of the port and the mc_* ports
  qd_tagx u_tagx (
    .clk               (clk),
    .rst_n             (rst_n_unit),
    .role              (role),
    .flt_tag_cfg       (flt_tag_cfg),
    .cp_tx_req_valid   (cp_tx_req_valid),
    .tx_cp_req_ready   (tx_cp_req_ready),
    .cp_tx_req         (cp_tx_req),
    .tx_cp_cmp_valid   (tx_cp_cmp_valid),
    .cp_tx_cmp_ready   (cp_tx_cmp_ready),
    .tx_cp_cmp         (tx_cp_cmp),
    .tx_cp_rdat_valid  (tx_cp_rdat_valid),
    .cp_tx_rdat_ready  (cp_tx_rdat_ready),
    .tx_cp_rdat        (tx_cp_rdat),
    .tx_cp_rdat_pass   (tx_cp_rdat_pass),
    .tx_cp_rdat_zero   (tx_cp_rdat_zero),
    .tx_cp_rdat_status (tx_cp_rdat_status),
    .tx_cp_rdat_atag   (tx_cp_rdat_atag),
    .mc_req_valid      (mc_req_valid),
    .mc_req_ready      (mc_req_ready),
    .mc_req            (mc_req),
    .mc_cmp_valid      (mc_cmp_valid),
    .mc_cmp_ready      (mc_cmp_ready),
    .mc_cmp            (mc_cmp),
    .mc_rdat_valid     (mc_rdat_valid),
    .mc_rdat_ready     (mc_rdat_ready),
    .mc_rdat           (mc_rdat),
    .tx_tc_look_valid  (tx_tc_look_valid),
    .tc_tx_look_ready  (tc_tx_look_ready),
    .tx_tc_look        (tx_tc_look),
    .tc_tx_done_valid  (tc_tx_done_valid),
    .tc_tx_done        (tc_tx_done),
    .tc_tx_acc_valid   (tc_tx_acc_valid),
    .tc_tx_acc         (tc_tx_acc),
    .tx_flt_fault_valid(tx_flt_fault_valid),
    .tx_flt_fault      (tx_flt_fault),
    .tx_flt_evt        (tx_flt_evt)
  );

  // Tag cache; the host holds the tag-line port idle
  qd_tagc u_tagc (
    .clk             (clk),
    .rst_n           (rst_n_unit),
    .role            (role),
    .flt_tag_cfg     (flt_tag_cfg),
    .tx_tc_look_valid(tx_tc_look_valid),
    .tc_tx_look_ready(tc_tx_look_ready),
    .tx_tc_look      (tx_tc_look),
    .tc_tx_done_valid(tc_tx_done_valid),
    .tc_tx_done      (tc_tx_done),
    .tc_tx_acc_valid (tc_tx_acc_valid),
    .tc_tx_acc       (tc_tx_acc),
    .flt_tc_rop_valid(flt_tc_rop_valid),
    .flt_tc_rop      (flt_tc_rop),
    .tc_flt_rop_busy (tc_flt_rop_busy),
    .tc_flt_evt      (tc_flt_evt),
    // The fault ring takes a record in every cycle
    .flt_tc_report_ready(1'b1),
    .tl_req_valid    (tl_req_valid),
    .tl_req_ready    (tl_req_ready),
    .tl_req_write    (tl_req_write),
    .tl_req_addr     (tl_req_addr),
    .tl_req_data     (tl_req_data),
    .tl_rdata_valid  (tl_rdata_valid),
    .tl_rdata_ready  (tl_rdata_ready),
    .tl_rdata        (tl_rdata),
    .tl_wrsp_valid   (tl_wrsp_valid),
    .tl_wrsp_ready   (tl_wrsp_ready)
  );

  // Connect the sources in the packer's order
  always_comb begin
    for (int unsigned src = 0; src < C_SRCS; src++) begin
      src_pk_valid[src] = cp_pk_valid[src];
      src_pk_fit[src]   = cp_pk_fit[src];
      src_pk_msg[src]   = cp_pk_msg[src];
    end
    for (int unsigned src = 0; src < A_SRCS; src++) begin
      src_pk_valid[32'(SRC_A_REQ)+src] = ax_pk_valid[src];
      src_pk_fit[32'(SRC_A_REQ)+src]   = ax_pk_fit[src];
      src_pk_msg[32'(SRC_A_REQ)+src]   = ax_pk_msg[src];
    end
    src_pk_valid[SRC_S_DAT] = st_pk_valid;
    src_pk_fit[SRC_S_DAT]   = st_pk_fit;
    src_pk_msg[SRC_S_DAT]   = st_pk_msg;
  end

  assign pk_cp_pop = pk_src_pop[C_SRCS-1:0];

  // Take each pool's freed and free entries from the unit that holds its queue
  assign port_crd_free  = {st_crd_free, ax_crd_free[POOL_A_DAT:POOL_A_REQ], cp_crd_free[POOL_C_DAT:POOL_C_REQ]};
  assign port_crd_avail = {st_crd_avail, ax_crd_avail[POOL_A_DAT:POOL_A_REQ], cp_crd_avail[POOL_C_DAT:POOL_C_REQ]};

  qd_txpk u_txpk (
    .clk                (clk),
    .rst_n              (rst_n_unit),
    .lsm_tx_adv         (lsm_tx_adv),
    .lsm_pk_flush       (lsm_pk_flush),
    .cfg_weight_proto   (flt_cfg.weight_proto),
    .cfg_weight_coh     (flt_cfg.weight_coh),
    .src_pk_valid       (src_pk_valid),
    .src_pk_fit         (src_pk_fit),
    .src_pk_msg         (src_pk_msg),
    .pk_src_pop         (pk_src_pop),
    .crd_pk_avail       (crd_pk_avail),
    .pk_crd_debit       (pk_crd_debit),
    .crd_pk_ret         (crd_pk_ret),
    .crd_pk_ret_pending (crd_pk_ret_pending),
    .pk_crd_ret_taken   (pk_crd_ret_taken),
    .pk_crd_held        (pk_crd_held),
    .rp_pk_plan_s1      (rp_pk_plan_s1),
    .rp_pk_grant_s1     (rp_pk_grant_s1),
    .pk_rp_valid_s3     (pk_rp_valid_s3),
    .pk_rp_half1_s3     (pk_rp_half1_s3),
    .pk_rp_data_s3      (pk_rp_data_s3)
  );

  qd_rply u_rply (
    .clk               (clk),
    .rst_n             (rst_n_unit),
    .lsm_tx_adv        (lsm_tx_adv),
    .cfg_rp_timeout    (flt_cfg.rp_timeout),
    .lsm_rp_active     (lsm_rp_active),
    .lsm_rp_flush      (lsm_rp_flush),
    .lsm_rp_sync_valid (lsm_rp_sync_valid),
    .lsm_rp_ack_hold   (lsm_rp_ack_hold),
    .lsm_rp_sync_seq   (lsm_rp_sync_seq),
    .rp_lsm_next_seq   (rp_lsm_next_seq),
    .rp_lsm_tx_next    (rp_lsm_tx_next),
    .rp_lsm_acked      (rp_lsm_acked),
    .rp_lsm_empty      (rp_lsm_empty),
    .rp_lsm_retrain_req(rp_lsm_retrain_req),
    .rp_lsm_fatal      (rp_lsm_fatal),
    .rp_pk_plan_s1     (rp_pk_plan_s1),
    .rp_pk_grant_s1    (rp_pk_grant_s1),
    .pk_rp_valid_s3    (pk_rp_valid_s3),
    .pk_rp_half1_s3    (pk_rp_half1_s3),
    .pk_rp_data_s3     (pk_rp_data_s3),
    .rp_cc_valid_s3    (rp_cc_valid_s3),
    .rp_cc_half1_s3    (rp_cc_half1_s3),
    .rp_cc_data_s3     (rp_cc_data_s3),
    .rp_cc_ack_s4      (rp_cc_ack_s4),
    .rp_cc_nak_s4      (rp_cc_nak_s4),
    .lsm_rp_rx_valid_r1(lsm_rx_valid_r1),
    .lsm_rp_rx_half1_r1(lsm_rx_half1_r1),
    .lsm_rp_rx_hdr_r1  (lsm_rx_data_r1[HDR_W-1:0]),
    .cc_rx_valid_r3    (cc_rx_valid_r3),
    .cc_rx_half1_r3    (cc_rx_half1_r3),
    .cc_rx_good_r3     (cc_rx_good_r3),
    .rp_up_done_r3     (rp_up_done_r3),
    .rp_up_accept_r3   (rp_up_accept_r3),
    .rp_lsm_bad_stream (rp_lsm_bad_stream),
    .rp_flt_evt        (rp_flt_evt)
  );

  qd_crc u_crc (
    .clk               (clk),
    .rst_n             (rst_n_unit),
    .lsm_cc_tx_adv     (lsm_tx_adv),
    .rp_cc_valid_s3    (rp_cc_valid_s3),
    .rp_cc_half1_s3    (rp_cc_half1_s3),
    .rp_cc_data_s3     (rp_cc_data_s3),
    .rp_cc_ack_s4      (rp_cc_ack_s4),
    .rp_cc_nak_s4      (rp_cc_nak_s4),
    .cc_lsm_valid_s5   (cc_lsm_valid_s5),
    .cc_lsm_half1_s5   (cc_lsm_half1_s5),
    .cc_lsm_data_s5    (cc_lsm_data_s5),
    .lsm_cc_rx_valid_r1(lsm_rx_valid_r1),
    .lsm_cc_rx_half1_r1(lsm_rx_half1_r1),
    .lsm_cc_rx_data_r1 (lsm_rx_data_r1),
    .cc_rx_valid_r3    (cc_rx_valid_r3),
    .cc_rx_half1_r3    (cc_rx_half1_r3),
    .cc_rx_good_r3     (cc_rx_good_r3)
  );

  qd_rxup #(
    .AXI_STR_EN(1'b1)
  ) u_rxup (
    .clk                (clk),
    .rst_n              (rst_n_unit),
    .lsm_up_valid_r1    (lsm_rx_valid_r1),
    .lsm_up_half1_r1    (lsm_rx_half1_r1),
    .lsm_up_data_r1     (lsm_rx_data_r1),
    .rp_up_done_r3      (rp_up_done_r3),
    .rp_up_accept_r3    (rp_up_accept_r3),
    .lsm_up_flush       (lsm_up_flush),
    .up_rx_valid        (up_rx_valid),
    .up_rx_ent          (up_rx_ent),
    .up_rx_commit       (up_rx_commit),
    .up_crd_ret_valid   (up_crd_ret_valid),
    .up_crd_ret         (up_crd_ret),
    .up_crd_partial     (up_crd_partial),
    .up_lsm_bad_encoding(up_lsm_bad_encoding)
  );

  qd_crd u_crd (
    .clk               (clk),
    .rst_n             (rst_n_unit),
    .role              (role),
    .crd_pk_avail      (crd_pk_avail),
    .pk_crd_debit      (pk_crd_debit),
    .crd_pk_ret        (crd_pk_ret),
    .crd_pk_ret_pending(crd_pk_ret_pending),
    .pk_crd_ret_taken  (pk_crd_ret_taken),
    .pk_crd_held       (pk_crd_held),
    .up_crd_ret_valid  (up_crd_ret_valid),
    .up_crd_ret        (up_crd_ret),
    .up_crd_partial    (up_crd_partial),
    .cp_crd_free       (port_crd_free),
    .cp_crd_avail      (port_crd_avail),
    .lsm_crd_snap      (lsm_crd_snap),
    .crd_lsm_init      (crd_lsm_init),
    .lsm_crd_load_valid(lsm_crd_load_valid),
    .lsm_crd_load_pool (lsm_crd_load_pool),
    .lsm_crd_load_count(lsm_crd_load_count),
    .lsm_crd_clear     (lsm_crd_clear),
    .crd_lsm_overflow  (crd_lsm_overflow)
  );

  qd_lsm u_lsm (
    .clk                (clk),
    .rst_n              (rst_n_unit),
    .role               (role),
    .cfg                (flt_cfg),
    .lsm_flt_sts        (lsm_flt_sts),
    .lsm_flt_evt        (lsm_flt_evt),
    .phy_tx_data        (phy_tx_data),
    .phy_tx_valid       (phy_tx_valid),
    .phy_rx_data        (phy_rx_data),
    .phy_rx_valid       (phy_rx_valid),
    .phy_link_up        (phy_link_up),
    .phy_width_x8       (phy_width_x8),
    .phy_retrain_req    (phy_retrain_req),
    .phy_retrain_ack    (phy_retrain_ack),
    .sb_tx_msg          (sb_tx_msg),
    .sb_tx_valid        (sb_tx_valid),
    .sb_tx_ready        (sb_tx_ready),
    .sb_rx_msg          (sb_rx_msg),
    .sb_rx_valid        (sb_rx_valid),
    .lsm_tx_adv         (lsm_tx_adv),
    .cc_lsm_valid_s5    (cc_lsm_valid_s5),
    .cc_lsm_half1_s5    (cc_lsm_half1_s5),
    .cc_lsm_data_s5     (cc_lsm_data_s5),
    .lsm_rx_valid_r1    (lsm_rx_valid_r1),
    .lsm_rx_half1_r1    (lsm_rx_half1_r1),
    .lsm_rx_data_r1     (lsm_rx_data_r1),
    .lsm_rp_active      (lsm_rp_active),
    .lsm_rp_flush       (lsm_rp_flush),
    .lsm_rp_sync_valid  (lsm_rp_sync_valid),
    .lsm_rp_ack_hold    (lsm_rp_ack_hold),
    .lsm_rp_sync_seq    (lsm_rp_sync_seq),
    .rp_lsm_next_seq    (rp_lsm_next_seq),
    .rp_lsm_empty       (rp_lsm_empty),
    .rp_lsm_retrain_req (rp_lsm_retrain_req),
    .rp_lsm_fatal       (rp_lsm_fatal),
    .rp_lsm_bad_stream  (rp_lsm_bad_stream),
    .lsm_crd_snap       (lsm_crd_snap),
    .crd_lsm_init       (crd_lsm_init),
    .lsm_crd_load_valid (lsm_crd_load_valid),
    .lsm_crd_load_pool  (lsm_crd_load_pool),
    .lsm_crd_load_count (lsm_crd_load_count),
    .lsm_crd_clear      (lsm_crd_clear),
    .crd_lsm_overflow   (crd_lsm_overflow),
    .lsm_up_flush       (lsm_up_flush),
    .up_lsm_bad_encoding(up_lsm_bad_encoding),
    .lsm_pk_flush       (lsm_pk_flush),
    .lsm_cp_active      (lsm_cp_active),
    .lsm_cp_link_reset  (lsm_cp_link_reset),
    .cp_lsm_overflow    (cp_lsm_overflow),
    .ax_lsm_overflow    (ax_lsm_overflow),
    .st_lsm_overflow    (st_lsm_overflow),
    .rp_lsm_acked       (rp_lsm_acked),
    .rp_lsm_tx_next     (rp_lsm_tx_next),
    .crd_lsm_ret_pending(crd_pk_ret_pending),
    .cp_lsm_idle        (cp_lsm_idle),
    .ax_lsm_idle        (ax_lsm_idle),
    .st_lsm_idle        (st_lsm_idle),
    .tx_lsm_req_valid   (mc_req_valid),
    .lsm_cp_closed      (lsm_cp_closed),
    .rq_req_valid       (rq_req_valid),
    .mc_snp_valid       (mc_snp_valid),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_arvalid      (s_axi_arvalid),
    .st_in_valid        (st_in_valid)
  );

  qd_flt u_flt (
    .clk        (clk),
    .rst_n      (rst_n_unit),
    .role       (role),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq        (irq),
    .flt_cfg    (flt_cfg),
    .lsm_flt_sts(lsm_flt_sts),
    .lsm_flt_evt(lsm_flt_evt),
    .rp_flt_evt (rp_flt_evt),
    .flt_tag_cfg       (flt_tag_cfg),
    .flt_tc_rop_valid  (flt_tc_rop_valid),
    .flt_tc_rop        (flt_tc_rop),
    .tc_flt_rop_busy   (tc_flt_rop_busy),
    .tx_flt_fault_valid(tx_flt_fault_valid),
    .tx_flt_fault      (tx_flt_fault),
    .tx_flt_evt        (tx_flt_evt),
    .tc_flt_evt        (tc_flt_evt)
  );

endmodule
