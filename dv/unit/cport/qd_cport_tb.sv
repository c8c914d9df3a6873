// Host and home coherent ports for the unit testbench

module qd_cport_tb
  import qd_pkg::*;
(
    input logic clk,
    input logic h_rst_n,
    input logic m_rst_n,

    // Host die requester port
    input  logic     [1:0] h_rq_req_valid,
    output logic           h_rq_req_ready,
    input  qd_creq_t [1:0] h_rq_req,
    output logic           h_rq_snp_valid,
    input  logic           h_rq_snp_ready,
    output qd_csnp_t       h_rq_snp,
    output logic     [1:0] h_rq_cmp_valid,
    input  logic           h_rq_cmp_ready,
    output qd_crsp_t [1:0] h_rq_cmp,
    input  logic     [1:0] h_rq_srsp_valid,
    output logic           h_rq_srsp_ready,
    input  qd_crsp_t [1:0] h_rq_srsp,
    output logic     [1:0] h_rq_rdat_valid,
    input  logic           h_rq_rdat_ready,
    output qd_cdat_t [1:0] h_rq_rdat,
    input  logic     [1:0] h_rq_sdat_valid,
    output logic           h_rq_sdat_ready,
    input  qd_cdat_t [1:0] h_rq_sdat,

    // Home die memory-controller port
    output logic     [1:0] m_mc_req_valid,
    input  logic           m_mc_req_ready,
    output qd_creq_t [1:0] m_mc_req,
    input  logic           m_mc_snp_valid,
    output logic           m_mc_snp_ready,
    input  qd_csnp_t       m_mc_snp,
    input  logic     [1:0] m_mc_cmp_valid,
    output logic           m_mc_cmp_ready,
    input  qd_crsp_t [1:0] m_mc_cmp,
    output logic     [1:0] m_mc_srsp_valid,
    input  logic           m_mc_srsp_ready,
    output qd_crsp_t [1:0] m_mc_srsp,
    input  logic     [1:0] m_mc_rdat_valid,
    output logic           m_mc_rdat_ready,
    input  qd_cdat_t [1:0] m_mc_rdat,
    input  logic       [1:0]             m_mc_rdat_pass,
    input  logic       [1:0]             m_mc_rdat_zero,
    input  qd_status_e [1:0]             m_mc_rdat_status,
    input  logic       [1:0][ATAG_W-1:0] m_mc_rdat_atag,
    output logic     [1:0] m_mc_sdat_valid,
    input  logic           m_mc_sdat_ready,
    output qd_cdat_t [1:0] m_mc_sdat,

    // Link side of each die
    output logic      [C_SRCS-1:0][FIT_VIEWS-1:0] h_cp_pk_valid,
    output qd_txfit_t [C_SRCS-1:0][FIT_VIEWS-1:0] h_cp_pk_fit,
    output qd_txmsg_t [C_SRCS-1:0][          1:0] h_cp_pk_msg,
    input  logic      [C_SRCS-1:0][          1:0] h_pk_cp_pop,
    input  logic      [ POOLS-1:0][          1:0] h_up_rx_valid,
    input  qd_rxent_t [ POOLS-1:0][          1:0] h_up_rx_ent,
    output logic      [ POOLS-1:0][          1:0] h_cp_crd_free,
    output logic      [ POOLS-1:0][    CRD_W-1:0] h_cp_crd_avail,
    output logic                                  h_cp_lsm_overflow,
    input  logic                                  h_lsm_cp_active,
    input  logic                                  h_lsm_cp_link_reset,
    output logic      [C_SRCS-1:0][FIT_VIEWS-1:0] m_cp_pk_valid,
    output qd_txfit_t [C_SRCS-1:0][FIT_VIEWS-1:0] m_cp_pk_fit,
    output qd_txmsg_t [C_SRCS-1:0][          1:0] m_cp_pk_msg,
    input  logic      [C_SRCS-1:0][          1:0] m_pk_cp_pop,
    input  logic      [ POOLS-1:0][          1:0] m_up_rx_valid,
    input  qd_rxent_t [ POOLS-1:0][          1:0] m_up_rx_ent,
    output logic      [ POOLS-1:0][          1:0] m_cp_crd_free,
    output logic      [ POOLS-1:0][    CRD_W-1:0] m_cp_crd_avail,
    output logic                                  m_cp_lsm_overflow,
    input  logic                                  m_lsm_cp_active,
    input  logic                                  m_lsm_cp_link_reset,

    // Ports of the other role on each die, which must stay idle
    output logic idle_fault
);

  // Offer traffic on the idle ports of each die
  qd_creq_t [1:0] junk_req;
  qd_csnp_t       junk_snp;
  qd_crsp_t [1:0] junk_rsp;
  qd_cdat_t [1:0] junk_dat;

  logic           h_mc_snp_ready;
  logic           h_mc_cmp_ready;
  logic           h_mc_rdat_ready;
  logic     [1:0] h_mc_req_valid;
  logic     [1:0] h_mc_srsp_valid;
  logic     [1:0] h_mc_sdat_valid;
  qd_creq_t [1:0] h_mc_req;
  qd_crsp_t [1:0] h_mc_srsp;
  qd_cdat_t [1:0] h_mc_sdat;
  logic           m_rq_req_ready;
  logic           m_rq_srsp_ready;
  logic           m_rq_sdat_ready;
  logic           m_rq_snp_valid;
  logic     [1:0] m_rq_cmp_valid;
  logic     [1:0] m_rq_rdat_valid;
  qd_csnp_t       m_rq_snp;
  qd_crsp_t [1:0] m_rq_cmp;
  qd_cdat_t [1:0] m_rq_rdat;

  always_comb begin
    junk_req = '1;
    junk_snp = '1;
    junk_rsp = '1;
    junk_dat = '1;
  end

  // Commit every written pair in the next cycle, as the unpacker does for an accepted flit
  logic [POOLS-1:0][1:0] h_up_rx_commit;
  logic [POOLS-1:0][1:0] m_up_rx_commit;

  always_ff @(posedge clk or negedge h_rst_n) begin
    if (!h_rst_n) begin
      h_up_rx_commit <= '0;
    end else begin
      h_up_rx_commit <= h_up_rx_valid;
    end
  end

  always_ff @(posedge clk or negedge m_rst_n) begin
    if (!m_rst_n) begin
      m_up_rx_commit <= '0;
    end else begin
      m_up_rx_commit <= m_up_rx_valid;
    end
  end

  qd_cport u_host (
      .clk              (clk),
      .rst_n            (h_rst_n),
      .role             (ROLE_HOST),
      .rq_req_valid     (h_rq_req_valid),
      .rq_req_ready     (h_rq_req_ready),
      .rq_req           (h_rq_req),
      .rq_snp_valid     (h_rq_snp_valid),
      .rq_snp_ready     (h_rq_snp_ready),
      .rq_snp           (h_rq_snp),
      .rq_cmp_valid     (h_rq_cmp_valid),
      .rq_cmp_ready     (h_rq_cmp_ready),
      .rq_cmp           (h_rq_cmp),
      .rq_srsp_valid    (h_rq_srsp_valid),
      .rq_srsp_ready    (h_rq_srsp_ready),
      .rq_srsp          (h_rq_srsp),
      .rq_rdat_valid    (h_rq_rdat_valid),
      .rq_rdat_ready    (h_rq_rdat_ready),
      .rq_rdat          (h_rq_rdat),
      .rq_sdat_valid    (h_rq_sdat_valid),
      .rq_sdat_ready    (h_rq_sdat_ready),
      .rq_sdat          (h_rq_sdat),
      .mc_req_valid     (h_mc_req_valid),
      .mc_req_ready     (1'b1),
      .mc_req           (h_mc_req),
      .mc_snp_valid     (1'b1),
      .mc_snp_ready     (h_mc_snp_ready),
      .mc_snp           (junk_snp),
      .mc_cmp_valid     (2'b11),
      .mc_cmp_ready     (h_mc_cmp_ready),
      .mc_cmp           (junk_rsp),
      .mc_srsp_valid    (h_mc_srsp_valid),
      .mc_srsp_ready    (1'b1),
      .mc_srsp          (h_mc_srsp),
      .mc_rdat_valid    (2'b11),
      .mc_rdat_ready    (h_mc_rdat_ready),
      .mc_rdat          (junk_dat),
      .mc_rdat_pass     (2'b11),
      .mc_rdat_zero     (2'b11),
      .mc_rdat_status   ({ST_TAG_MISM, ST_TAG_MISM}),
      .mc_rdat_atag     ('1),
      .mc_sdat_valid    (h_mc_sdat_valid),
      .mc_sdat_ready    (1'b1),
      .mc_sdat          (h_mc_sdat),
      .cp_pk_valid      (h_cp_pk_valid),
      .cp_pk_fit        (h_cp_pk_fit),
      .cp_pk_msg        (h_cp_pk_msg),
      .pk_cp_pop        (h_pk_cp_pop),
      .up_rx_valid      (h_up_rx_valid),
      .up_rx_ent        (h_up_rx_ent),
      .up_rx_commit     (h_up_rx_commit),
      .cp_crd_free      (h_cp_crd_free),
      .cp_crd_avail     (h_cp_crd_avail),
      .cp_lsm_overflow  (h_cp_lsm_overflow),
      .lsm_cp_active    (h_lsm_cp_active),
      .lsm_cp_link_reset(h_lsm_cp_link_reset),
      .lsm_cp_closed    (1'b0)
  );

  qd_cport u_home (
      .clk              (clk),
      .rst_n            (m_rst_n),
      .role             (ROLE_HOME),
      .rq_req_valid     (2'b11),
      .rq_req_ready     (m_rq_req_ready),
      .rq_req           (junk_req),
      .rq_snp_valid     (m_rq_snp_valid),
      .rq_snp_ready     (1'b1),
      .rq_snp           (m_rq_snp),
      .rq_cmp_valid     (m_rq_cmp_valid),
      .rq_cmp_ready     (1'b1),
      .rq_cmp           (m_rq_cmp),
      .rq_srsp_valid    (2'b11),
      .rq_srsp_ready    (m_rq_srsp_ready),
      .rq_srsp          (junk_rsp),
      .rq_rdat_valid    (m_rq_rdat_valid),
      .rq_rdat_ready    (1'b1),
      .rq_rdat          (m_rq_rdat),
      .rq_sdat_valid    (2'b11),
      .rq_sdat_ready    (m_rq_sdat_ready),
      .rq_sdat          (junk_dat),
      .mc_req_valid     (m_mc_req_valid),
      .mc_req_ready     (m_mc_req_ready),
      .mc_req           (m_mc_req),
      .mc_snp_valid     (m_mc_snp_valid),
      .mc_snp_ready     (m_mc_snp_ready),
      .mc_snp           (m_mc_snp),
      .mc_cmp_valid     (m_mc_cmp_valid),
      .mc_cmp_ready     (m_mc_cmp_ready),
      .mc_cmp           (m_mc_cmp),
      .mc_srsp_valid    (m_mc_srsp_valid),
      .mc_srsp_ready    (m_mc_srsp_ready),
      .mc_srsp          (m_mc_srsp),
      .mc_rdat_valid    (m_mc_rdat_valid),
      .mc_rdat_ready    (m_mc_rdat_ready),
      .mc_rdat          (m_mc_rdat),
      .mc_rdat_pass     (m_mc_rdat_pass),
      .mc_rdat_zero     (m_mc_rdat_zero),
      .mc_rdat_status   (m_mc_rdat_status),
      .mc_rdat_atag     (m_mc_rdat_atag),
      .mc_sdat_valid    (m_mc_sdat_valid),
      .mc_sdat_ready    (m_mc_sdat_ready),
      .mc_sdat          (m_mc_sdat),
      .cp_pk_valid      (m_cp_pk_valid),
      .cp_pk_fit        (m_cp_pk_fit),
      .cp_pk_msg        (m_cp_pk_msg),
      .pk_cp_pop        (m_pk_cp_pop),
      .up_rx_valid      (m_up_rx_valid),
      .up_rx_ent        (m_up_rx_ent),
      .up_rx_commit     (m_up_rx_commit),
      .cp_crd_free      (m_cp_crd_free),
      .cp_crd_avail     (m_cp_crd_avail),
      .cp_lsm_overflow  (m_cp_lsm_overflow),
      .lsm_cp_active    (m_lsm_cp_active),
      .lsm_cp_link_reset(m_lsm_cp_link_reset),
      .lsm_cp_closed    (1'b0)
  );

  // Count any sign of life on the idle ports
  assign idle_fault = h_mc_snp_ready || h_mc_cmp_ready || h_mc_rdat_ready ||
      (h_mc_req_valid != '0) || (h_mc_srsp_valid != '0) || (h_mc_sdat_valid != '0) ||
      m_rq_req_ready || m_rq_srsp_ready || m_rq_sdat_ready || m_rq_snp_valid ||
      (m_rq_cmp_valid != '0) || (m_rq_rdat_valid != '0);

endmodule
