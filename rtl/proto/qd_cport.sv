// Coherent ports and their queues

module qd_cport
  import qd_pkg::*;
  import qd_cport_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic role,

    // Host requester port
    input  logic     [1:0] rq_req_valid,
    output logic           rq_req_ready,
    input  qd_creq_t [1:0] rq_req,
    output logic           rq_snp_valid,
    input  logic           rq_snp_ready,
    output qd_csnp_t       rq_snp,
    output logic     [1:0] rq_cmp_valid,
    input  logic           rq_cmp_ready,
    output qd_crsp_t [1:0] rq_cmp,
    input  logic     [1:0] rq_srsp_valid,
    output logic           rq_srsp_ready,
    input  qd_crsp_t [1:0] rq_srsp,
    output logic     [1:0] rq_rdat_valid,
    input  logic           rq_rdat_ready,
    output qd_cdat_t [1:0] rq_rdat,
    input  logic     [1:0] rq_sdat_valid,
    output logic           rq_sdat_ready,
    input  qd_cdat_t [1:0] rq_sdat,

    // Home memory-controller port
    output logic     [1:0] mc_req_valid,
    input  logic           mc_req_ready,
    output qd_creq_t [1:0] mc_req,
    input  logic           mc_snp_valid,
    output logic           mc_snp_ready,
    input  qd_csnp_t       mc_snp,
    input  logic     [1:0] mc_cmp_valid,
    output logic           mc_cmp_ready,
    input  qd_crsp_t [1:0] mc_cmp,
    output logic     [1:0] mc_srsp_valid,
    input  logic           mc_srsp_ready,
    output qd_crsp_t [1:0] mc_srsp,
    input  logic     [1:0] mc_rdat_valid,
    output logic           mc_rdat_ready,
    input  qd_cdat_t [1:0] mc_rdat,

    // Tag checker's outcome of the read lines taken in the previous cycle
    input  logic       [1:0]             mc_rdat_pass,
    input  logic       [1:0]             mc_rdat_zero,
    input  qd_status_e [1:0]             mc_rdat_status,
    input  logic       [1:0][ATAG_W-1:0] mc_rdat_atag,
    output logic       [1:0]             mc_sdat_valid,
    input  logic                         mc_sdat_ready,
    output qd_cdat_t   [1:0]             mc_sdat,

    // Packer
    output logic      [C_SRCS-1:0][FIT_VIEWS-1:0] cp_pk_valid,
    output qd_txfit_t [C_SRCS-1:0][FIT_VIEWS-1:0] cp_pk_fit,
    output qd_txmsg_t [C_SRCS-1:0][          1:0] cp_pk_msg,
    input  logic      [C_SRCS-1:0][          1:0] pk_cp_pop,

    // Unpacker
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the coherent pools have queues here, and each keeps the fields its class uses
    input logic      [POOLS-1:0][1:0] up_rx_valid,
    input qd_rxent_t [POOLS-1:0][1:0] up_rx_ent,
    input logic      [POOLS-1:0][1:0] up_rx_commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Credits
    output logic [POOLS-1:0][      1:0] cp_crd_free,
    output logic [POOLS-1:0][CRD_W-1:0] cp_crd_avail,

    // Link state
    output logic cp_lsm_overflow,
    output logic cp_lsm_idle,
    input  logic lsm_cp_link_reset,
    input  logic lsm_cp_closed,
    // Requests are taken whether or not the link is up, so the link state is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *)
    input  logic lsm_cp_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SNP_FREE_W = $clog2(SNP_DEPTH + 1);
  localparam int unsigned HDAT_FREE_W = $clog2(HOME_DAT_DEPTH + 1);
  localparam int unsigned REQ_ENTRY_W = $bits(qd_cp_req_t);
  localparam int unsigned LINE_ENTRY_W = $bits(qd_cp_line_t);
  localparam int unsigned TXDAT_ENTRY_W = $bits(qd_cp_txdat_t);
  localparam int unsigned FIT_W = $bits(qd_txfit_t);
  localparam qd_txfit_t HEAD_FIT = '{line: 1'b0, ext: 1'b0};
  localparam qd_txfit_t LINE_FIT = '{line: 1'b1, ext: 1'b0};
  localparam int unsigned RXREQ_ENTRY_W = $bits(qd_cp_rxreq_t);
  localparam logic [CRD_W-1:0] HOME_RSP_HIDDEN = CRD_W'(RSP_DEPTH - HOME_RSP_ENTRIES);
  localparam int unsigned TX_LINE_COUNT_W = $clog2(TX_LINE_DEPTH + 1);
  localparam int unsigned TX_HEAD_COUNT_W = $clog2(TX_HEAD_DEPTH + 1);

  logic                                              host;
  logic                                              home;
  logic                                              link_reset_late_q;
  logic                                              host_idle;
  logic                                              home_idle;

  // Request ports as the roles see them, shut while the link drains or sleeps
  logic         [            1:0]                    open_req_valid;
  logic                                              open_req_ready;
  logic                                              open_snp_valid;
  logic                                              open_snp_ready;

  // Transmit queues
  logic         [            1:0]                    txq_req_in_valid;
  qd_cp_req_t   [            1:0]                    txq_req_in_data;
  qd_txfit_t    [            1:0]                    txq_req_in_fit;
  logic                                              txq_req_ready;
  qd_cp_req_t   [            1:0]                    txq_req_out_data;
  logic         [            1:0]                    txq_snp_in_valid;
  logic         [            1:0][   SNP_HEAD_W-1:0] txq_snp_in_data;
  logic                                              txq_snp_ready;
  logic         [            1:0][   SNP_HEAD_W-1:0] txq_snp_out_data;
  logic         [            1:0]                    txq_rsp_in_valid;
  logic         [            1:0][   RSP_HEAD_W-1:0] txq_rsp_in_data;
  logic         [            1:0]                    txq_rsp_late_refuse;
  logic                                              txq_rsp_ready;
  logic         [            1:0][   RSP_HEAD_W-1:0] txq_rsp_out_data;
  logic         [            1:0]                    txq_dat_in_valid;
  qd_cp_txdat_t [            1:0]                    txq_dat_in_data;
  logic         [            1:0]                    txq_dat_in_check;
  logic         [            1:0]                    txq_dat_late_refuse;
  logic         [            1:0]                    txq_dat_late_pass;
  logic         [            1:0]                    txq_dat_late_patch_valid;
  qd_cp_patch_t [            1:0]                    txq_dat_late_patch;
  logic                                              txq_dat_ready;
  qd_cp_txdat_t [            1:0]                    txq_dat_out_data;
  logic         [            1:0][  REQ_ENTRY_W-1:0] txq_req_in_raw;
  logic         [            1:0][  REQ_ENTRY_W-1:0] txq_req_out_raw;
  logic         [            1:0][TXDAT_ENTRY_W-1:0] txq_dat_in_raw;
  logic         [            1:0][TXDAT_ENTRY_W-1:0] txq_dat_out_raw;

  // Host ports to the queues
  logic         [            1:0]                    host_txq_req_valid;
  qd_cp_req_t   [            1:0]                    host_txq_req_data;
  logic         [            1:0]                    host_txq_rsp_valid;
  logic         [            1:0][   RSP_HEAD_W-1:0] host_txq_rsp_data;
  logic         [            1:0]                    host_txq_dat_valid;
  qd_cp_line_t  [            1:0]                    host_txq_dat_data;
  logic         [            1:0]                    host_rxq_rsp_pop;
  logic         [            1:0]                    host_rxq_dat_pop;
  logic                                              host_rxq_snp_pop;
  logic                                              host_rxq_snp_flush;

  // Home ports to the queues
  logic                                              home_txq_snp_valid;
  logic         [ SNP_HEAD_W-1:0]                    home_txq_snp_data;
  logic         [            1:0]                    home_txq_rsp_valid;
  logic         [            1:0][   RSP_HEAD_W-1:0] home_txq_rsp_data;
  logic         [            1:0]                    home_txq_rsp_refuse;
  logic         [            1:0]                    home_txq_dat_valid;
  qd_cp_line_t  [            1:0]                    home_txq_dat_data;
  logic         [            1:0]                    home_txq_dat_late;
  logic         [            1:0]                    home_txq_dat_refuse;
  logic         [            1:0]                    home_rxq_req_pop;
  logic         [            1:0]                    home_rxq_wd_pop;
  logic         [            1:0]                    home_rxq_rsp_pop;
  logic         [            1:0]                    home_rxq_dat_pop;

  // Receive queues
  logic         [            1:0]                    rxq_req_in_valid;
  qd_cp_rxreq_t [            1:0]                    rxq_req_in_data;
  logic         [            1:0]                    rxq_req_out_valid;
  qd_cp_rxreq_t [            1:0]                    rxq_req_out_data;
  logic         [            1:0]                    rxq_req_pop;
  logic         [      CRD_W-1:0]                    rxq_req_free;
  logic                                              rxq_req_overflow;
  logic         [            1:0]                    rxq_line_in_valid;
  qd_cp_line_t  [            1:0]                    rxq_line_in_data;
  logic         [            1:0]                    rxq_line_out_valid;
  qd_cp_line_t  [            1:0]                    rxq_line_out_data;
  logic         [            1:0]                    rxq_line_pop;
  logic         [      CRD_W-1:0]                    rxq_line_free;
  logic                                              rxq_line_overflow;
  logic         [            1:0]                    rxq_snp_in_valid;
  logic         [            1:0][   SNP_HEAD_W-1:0] rxq_snp_in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The snoop port takes one a cycle, so lane 1 of the queue head is not used
  logic         [            1:0]                    rxq_snp_out_valid;
  logic         [            1:0][   SNP_HEAD_W-1:0] rxq_snp_out_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [            1:0]                    rxq_snp_pop;
  logic         [ SNP_FREE_W-1:0]                    rxq_snp_free;
  logic                                              rxq_snp_overflow;
  logic         [            1:0]                    rxq_rsp_in_valid;
  logic         [            1:0][   RSP_HEAD_W-1:0] rxq_rsp_in_data;
  logic         [            1:0]                    rxq_rsp_out_valid;
  logic         [            1:0][   RSP_HEAD_W-1:0] rxq_rsp_out_data;
  logic         [            1:0]                    rxq_rsp_pop;
  logic         [      CRD_W-1:0]                    rxq_rsp_free;
  logic                                              rxq_rsp_overflow;
  logic         [            1:0]                    rxq_hdat_in_valid;
  qd_cp_line_t  [            1:0]                    rxq_hdat_in_data;
  logic         [            1:0]                    rxq_hdat_out_valid;
  qd_cp_line_t  [            1:0]                    rxq_hdat_out_data;
  logic         [            1:0]                    rxq_hdat_pop;
  logic         [            1:0][RXREQ_ENTRY_W-1:0] rxq_req_in_raw;
  logic         [            1:0][RXREQ_ENTRY_W-1:0] rxq_req_out_raw;
  logic         [            1:0][ LINE_ENTRY_W-1:0] rxq_line_in_raw;
  logic         [            1:0][ LINE_ENTRY_W-1:0] rxq_hdat_in_raw;
  logic         [            1:0][ LINE_ENTRY_W-1:0] rxq_line_out_raw;
  logic         [            1:0][ LINE_ENTRY_W-1:0] rxq_hdat_out_raw;
  logic         [HDAT_FREE_W-1:0]                    rxq_hdat_free;
  logic                                              rxq_hdat_overflow;

  // Commits seen by the trackers
  logic         [            1:0]                    rxq_req_commit;
  logic         [            1:0]                    rxq_line_commit;
  logic                                              rxq_snp_commit;
  logic         [            1:0]                    rxq_rsp_commit;
  logic         [            1:0]                    rxq_hdat_commit;
  logic         [            1:0]                    rxq_wreq_commit;
  logic         [            1:0]                    wreq_written_q;
  logic         [      CRD_W-1:0]                    home_req_free;
  logic         [      CRD_W-1:0]                    home_wd_free;
  logic         [            1:0][        CID_W-1:0] rsp_write_id;
  logic         [            1:0][        CID_W-1:0] dat_write_id;
  logic         [            1:0][        SID_W-1:0] rsp_write_sid;
  logic         [            1:0][        SID_W-1:0] dat_write_sid;
  logic         [            1:0][        CID_W-1:0] rsp_commit_id_q;
  logic         [            1:0][        CID_W-1:0] dat_commit_id_q;
  logic         [            1:0][        SID_W-1:0] rsp_commit_sid_q;
  logic         [            1:0][        SID_W-1:0] dat_commit_sid_q;

  // Overflow
  logic         [      POOLS-1:0]                    pool_taken;
  logic                                              stray_push;
  logic                                              home_rsp_over;
  logic                                              overflow_q;
  logic                                              overflow_flag_q;

  // Credit sums and the idle flag, registered for the credit unit and the link state machine
  logic         [      POOLS-1:0][              1:0] crd_free_d;
  logic         [      POOLS-1:0][        CRD_W-1:0] crd_avail_d;
  logic         [      POOLS-1:0][              1:0] crd_free_q;
  logic         [      POOLS-1:0][        CRD_W-1:0] crd_avail_q;
  logic                                              pools_full;
  logic                                              txq_empty;
  logic                                              outputs_idle;
  logic                                              idle_q;

  assign host = (role == ROLE_HOST);
  assign home = (role == ROLE_HOME);

  // Delay the link reset by one cycle for the trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_late_q <= 1'b0;
    end else begin
      link_reset_late_q <= lsm_cp_link_reset;
    end
  end

  // Close the request ports in low power by gating valid and ready. A request offered at a closed port
  // abandons the drain or wakes the link, which the link state machine sees at the pins.
  assign open_req_valid = lsm_cp_closed ? 2'b00 : rq_req_valid;
  assign rq_req_ready   = open_req_ready && !lsm_cp_closed;
  assign open_snp_valid = mc_snp_valid && !lsm_cp_closed;
  assign mc_snp_ready   = open_snp_ready && !lsm_cp_closed;

  // Requester and memory-controller ports
  qd_cport_host u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (host),
      .lsm_cp_link_reset (lsm_cp_link_reset),
      .link_reset_late   (link_reset_late_q),
      .rq_req_valid      (open_req_valid),
      .rq_req_ready      (open_req_ready),
      .rq_req            (rq_req),
      .rq_snp_valid      (rq_snp_valid),
      .rq_snp_ready      (rq_snp_ready),
      .rq_snp            (rq_snp),
      .rq_cmp_valid      (rq_cmp_valid),
      .rq_cmp_ready      (rq_cmp_ready),
      .rq_cmp            (rq_cmp),
      .rq_srsp_valid     (rq_srsp_valid),
      .rq_srsp_ready     (rq_srsp_ready),
      .rq_srsp           (rq_srsp),
      .rq_rdat_valid     (rq_rdat_valid),
      .rq_rdat_ready     (rq_rdat_ready),
      .rq_rdat           (rq_rdat),
      .rq_sdat_valid     (rq_sdat_valid),
      .rq_sdat_ready     (rq_sdat_ready),
      .rq_sdat           (rq_sdat),
      .host_txq_req_valid(host_txq_req_valid),
      .txq_host_req_ready(txq_req_ready),
      .host_txq_req_data (host_txq_req_data),
      .host_txq_rsp_valid(host_txq_rsp_valid),
      .txq_host_rsp_ready(txq_rsp_ready),
      .host_txq_rsp_data (host_txq_rsp_data),
      .host_txq_dat_valid(host_txq_dat_valid),
      .txq_host_dat_ready(txq_dat_ready),
      .host_txq_dat_data (host_txq_dat_data),
      .rxq_host_rsp_valid(rxq_rsp_out_valid),
      .rxq_host_rsp_data (rxq_rsp_out_data),
      .host_rxq_rsp_pop  (host_rxq_rsp_pop),
      .rxq_host_dat_valid(rxq_line_out_valid),
      .rxq_host_dat_data (rxq_line_out_data),
      .host_rxq_dat_pop  (host_rxq_dat_pop),
      .rxq_host_snp_valid(rxq_snp_out_valid[0]),
      .rxq_host_snp_data (rxq_snp_out_data[0]),
      .host_rxq_snp_pop  (host_rxq_snp_pop),
      .host_rxq_snp_flush(host_rxq_snp_flush),
      .up_host_rsp_push  (host ? rxq_rsp_commit : 2'b00),
      .up_host_rsp_id    (rsp_commit_id_q),
      .up_host_dat_push  (host ? rxq_line_commit : 2'b00),
      .up_host_dat_id    (dat_commit_id_q),
      .host_lsm_idle     (host_idle)
  );

  qd_cport_home u_home (
      .clk                (clk),
      .rst_n              (rst_n),
      .active             (home),
      .lsm_cp_link_reset  (lsm_cp_link_reset),
      .link_reset_late    (link_reset_late_q),
      .mc_req_valid       (mc_req_valid),
      .mc_req_ready       (mc_req_ready),
      .mc_req             (mc_req),
      .mc_snp_valid       (open_snp_valid),
      .mc_snp_ready       (open_snp_ready),
      .mc_snp             (mc_snp),
      .mc_cmp_valid       (mc_cmp_valid),
      .mc_cmp_ready       (mc_cmp_ready),
      .mc_cmp             (mc_cmp),
      .mc_srsp_valid      (mc_srsp_valid),
      .mc_srsp_ready      (mc_srsp_ready),
      .mc_srsp            (mc_srsp),
      .mc_rdat_valid      (mc_rdat_valid),
      .mc_rdat_ready      (mc_rdat_ready),
      .mc_rdat            (mc_rdat),
      .mc_rdat_pass       (mc_rdat_pass),
      .mc_sdat_valid      (mc_sdat_valid),
      .mc_sdat_ready      (mc_sdat_ready),
      .mc_sdat            (mc_sdat),
      .home_txq_snp_valid (home_txq_snp_valid),
      .txq_home_snp_ready (txq_snp_ready),
      .home_txq_snp_data  (home_txq_snp_data),
      .home_txq_rsp_valid (home_txq_rsp_valid),
      .txq_home_rsp_ready (txq_rsp_ready),
      .home_txq_rsp_data  (home_txq_rsp_data),
      .home_txq_rsp_refuse(home_txq_rsp_refuse),
      .home_txq_dat_valid (home_txq_dat_valid),
      .txq_home_dat_ready (txq_dat_ready),
      .home_txq_dat_data  (home_txq_dat_data),
      .home_txq_dat_late  (home_txq_dat_late),
      .home_txq_dat_refuse(home_txq_dat_refuse),
      .rxq_home_req_valid (rxq_req_out_valid),
      .rxq_home_req_data  (rxq_req_out_data),
      .home_rxq_req_pop   (home_rxq_req_pop),
      .rxq_home_req_free  (home_req_free),
      .rxq_home_wd_valid  (rxq_line_out_valid),
      .rxq_home_wd_data   (rxq_line_out_data),
      .home_rxq_wd_pop    (home_rxq_wd_pop),
      .rxq_home_wd_free   (home_wd_free),
      .rxq_home_rsp_valid (rxq_rsp_out_valid),
      .rxq_home_rsp_data  (rxq_rsp_out_data),
      .home_rxq_rsp_pop   (home_rxq_rsp_pop),
      .rxq_home_dat_valid (rxq_hdat_out_valid),
      .rxq_home_dat_data  (rxq_hdat_out_data),
      .home_rxq_dat_pop   (home_rxq_dat_pop),
      .up_home_req_push   (rxq_req_commit),
      .up_home_wreq_push  (rxq_wreq_commit),
      .up_home_wd_push    (home ? rxq_line_commit : 2'b00),
      .up_home_rsp_push   (home ? rxq_rsp_commit : 2'b00),
      .up_home_rsp_id     (rsp_commit_sid_q),
      .up_home_dat_push   (rxq_hdat_commit),
      .up_home_dat_id     (dat_commit_sid_q),
      .home_lsm_idle      (home_idle)
  );

  // Report the die's coherent side idle, registered below
  assign cp_lsm_idle = idle_q;

  // Transmit queues, shared by the roles where both send the class. A cycle after the push the home refuses a
  // stale completion or read line and a read line that the tag checker refused, and patches each read line with
  // the checker's outcome. The queue drops a refused entry at its head without showing it.
  assign txq_req_in_valid = host_txq_req_valid;
  assign txq_req_in_data = host_txq_req_data;
  assign txq_snp_in_valid = {1'b0, home_txq_snp_valid};
  assign txq_snp_in_data = {home_txq_snp_data, home_txq_snp_data};
  assign txq_rsp_in_valid = home ? home_txq_rsp_valid : host_txq_rsp_valid;
  // The home's late flags leave its take flops, which stay clear at the host, so no role select delays the gate
  // on the packer's valid bits. Every line that the home pushes is a read line and waits for its pass flag, which
  // goes straight from the pins to the last gate of the data queue's valid bits.
  assign txq_rsp_late_refuse = home_txq_rsp_refuse;
  assign txq_dat_in_valid = home ? home_txq_dat_valid : host_txq_dat_valid;
  assign txq_dat_in_check = {2{home}};
  assign txq_dat_late_refuse = home_txq_dat_refuse;
  assign txq_dat_late_pass = mc_rdat_pass;
  assign txq_dat_late_patch_valid = home_txq_dat_late;
  for (genvar lane = 0; lane < 2; lane++) begin : g_txq_in
    assign txq_req_in_fit[lane] = '{line: host_txq_req_data[lane].line, ext: host_txq_req_data[lane].ext};
    assign txq_rsp_in_data[lane] = home ? home_txq_rsp_data[lane] : host_txq_rsp_data[lane];
    assign txq_dat_in_data[lane] = txdat_of(home ? home_txq_dat_data[lane] : host_txq_dat_data[lane]);
    assign txq_dat_late_patch[lane].status = mc_rdat_status[lane];
    assign txq_dat_late_patch[lane].atag = mc_rdat_atag[lane];
    assign txq_dat_late_patch[lane].zero = mc_rdat_zero[lane];
  end

  // The queues show the packer their entries before the registered pop, from flops
  logic [TX_LINE_COUNT_W-1:0] txq_req_count;
  logic [TX_HEAD_COUNT_W-1:0] txq_snp_count;
  logic [TX_HEAD_COUNT_W-1:0] txq_rsp_count;
  logic [TX_LINE_COUNT_W-1:0] txq_dat_count;

  qd_txq #(
      .WIDTH(REQ_ENTRY_W),
      .FIT_W(FIT_W),
      .DEPTH(TX_LINE_DEPTH)
  ) u_txq_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_cp_link_reset),
      .in_valid        (txq_req_in_valid),
      .in_ready        (txq_req_ready),
      .in_data         (txq_req_in_raw),
      .in_fit          (txq_req_in_fit),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (cp_pk_valid[SRC_C_REQ]),
      .out_fit         (cp_pk_fit[SRC_C_REQ]),
      .out_data        (txq_req_out_raw),
      .out_pop         (pk_cp_pop[SRC_C_REQ]),
      .count           (txq_req_count)
  );

  qd_txq #(
      .WIDTH   (SNP_HEAD_W),
      .FIT_W   (FIT_W),
      .DEPTH   (TX_HEAD_DEPTH),
      .IN_LANES(1)
  ) u_txq_snp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_cp_link_reset),
      .in_valid        (txq_snp_in_valid),
      .in_ready        (txq_snp_ready),
      .in_data         (txq_snp_in_data),
      .in_fit          ({HEAD_FIT, HEAD_FIT}),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (cp_pk_valid[SRC_C_SNP]),
      .out_fit         (cp_pk_fit[SRC_C_SNP]),
      .out_data        (txq_snp_out_data),
      .out_pop         (pk_cp_pop[SRC_C_SNP]),
      .count           (txq_snp_count)
  );

  qd_txq #(
      .WIDTH(RSP_HEAD_W),
      .FIT_W(FIT_W),
      .DEPTH(TX_HEAD_DEPTH)
  ) u_txq_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_cp_link_reset),
      .in_valid        (txq_rsp_in_valid),
      .in_ready        (txq_rsp_ready),
      .in_data         (txq_rsp_in_data),
      .in_fit          ({HEAD_FIT, HEAD_FIT}),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (txq_rsp_late_refuse),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (cp_pk_valid[SRC_C_RSP]),
      .out_fit         (cp_pk_fit[SRC_C_RSP]),
      .out_data        (txq_rsp_out_data),
      .out_pop         (pk_cp_pop[SRC_C_RSP]),
      .count           (txq_rsp_count)
  );

  qd_txq #(
      .WIDTH  (TXDAT_ENTRY_W),
      .FIT_W  (FIT_W),
      .DEPTH  (TX_LINE_DEPTH),
      .PATCH_W   (DAT_PATCH_W),
      .CLEAR_W   (LINE_W),
      .LATE_CHECK(1'b1)
  ) u_txq_dat (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_cp_link_reset),
      .in_valid        (txq_dat_in_valid),
      .in_ready        (txq_dat_ready),
      .in_data         (txq_dat_in_raw),
      .in_fit          ({LINE_FIT, LINE_FIT}),
      .in_refuse       (2'b00),
      .in_check        (txq_dat_in_check),
      .late_refuse     (txq_dat_late_refuse),
      .late_pass       (txq_dat_late_pass),
      .late_patch_valid(txq_dat_late_patch_valid),
      .late_patch      (txq_dat_late_patch),
      .out_valid       (cp_pk_valid[SRC_C_DAT]),
      .out_fit         (cp_pk_fit[SRC_C_DAT]),
      .out_data        (txq_dat_out_raw),
      .out_pop         (pk_cp_pop[SRC_C_DAT]),
      .count           (txq_dat_count)
  );

  // Turn the head payload into packer messages
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      cp_pk_msg[SRC_C_REQ][lane] = req_txmsg(txq_req_out_data[lane]);
      cp_pk_msg[SRC_C_SNP][lane] = snp_txmsg(txq_snp_out_data[lane]);
      cp_pk_msg[SRC_C_RSP][lane] = rsp_txmsg(txq_rsp_out_data[lane]);
      cp_pk_msg[SRC_C_DAT][lane] = dat_txmsg(txq_dat_out_data[lane]);
    end
  end

  // Route the unpacker's writes and commits; the line queue holds C_WD at the home and C_DAT at the host
  assign rxq_req_in_valid = home ? up_rx_valid[POOL_C_REQ] : 2'b00;
  assign rxq_line_in_valid = home ? up_rx_valid[POOL_C_WD] : up_rx_valid[POOL_C_DAT];
  assign rxq_snp_in_valid = host ? up_rx_valid[POOL_C_SNP] : 2'b00;
  assign rxq_rsp_in_valid = up_rx_valid[POOL_C_RSP];
  assign rxq_hdat_in_valid = home ? up_rx_valid[POOL_C_DAT] : 2'b00;

  assign rxq_req_commit = home ? up_rx_commit[POOL_C_REQ] : 2'b00;
  assign rxq_line_commit = home ? up_rx_commit[POOL_C_WD] : up_rx_commit[POOL_C_DAT];
  assign rxq_snp_commit = host && up_rx_commit[POOL_C_SNP][0];
  assign rxq_rsp_commit = up_rx_commit[POOL_C_RSP];
  assign rxq_hdat_commit = home ? up_rx_commit[POOL_C_DAT] : 2'b00;

  for (genvar lane = 0; lane < 2; lane++) begin : g_push
    /* verilator lint_off UNUSEDSIGNAL */
    // A line entry has no byte mask
    qd_rxent_t line_ent;
    /* verilator lint_on UNUSEDSIGNAL */

    assign line_ent = home ? up_rx_ent[POOL_C_WD][lane] : up_rx_ent[POOL_C_DAT][lane];

    assign rxq_req_in_data[lane].head = up_rx_ent[POOL_C_REQ][lane].head[REQ_HEAD_W-1:0];
    assign rxq_req_in_data[lane].mask = up_rx_ent[POOL_C_REQ][lane].mask;
    assign rxq_line_in_data[lane].head = line_ent.head[RSP_HEAD_W-1:0];
    assign rxq_line_in_data[lane].atag = line_ent.atag;
    assign rxq_line_in_data[lane].data = line_ent.data;
    assign rxq_snp_in_data[lane] = up_rx_ent[POOL_C_SNP][lane].head[SNP_HEAD_W-1:0];
    assign rxq_rsp_in_data[lane] = up_rx_ent[POOL_C_RSP][lane].head[RSP_HEAD_W-1:0];
    assign rxq_hdat_in_data[lane].head = up_rx_ent[POOL_C_DAT][lane].head[RSP_HEAD_W-1:0];
    assign rxq_hdat_in_data[lane].atag = up_rx_ent[POOL_C_DAT][lane].atag;
    assign rxq_hdat_in_data[lane].data = up_rx_ent[POOL_C_DAT][lane].data;

    assign rsp_write_id[lane] = rsp_decode(rxq_rsp_in_data[lane]).id;
    assign dat_write_id[lane] = rsp_decode(rxq_line_in_data[lane].head).id;
    assign rsp_write_sid[lane] = rsp_sid(rxq_rsp_in_data[lane]);
    assign dat_write_sid[lane] = rsp_sid(rxq_hdat_in_data[lane].head);
  end

  // Keep the fields that the trackers read from each written pair until its commit in the next cycle
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      wreq_written_q[lane]   <= req_has_line(rxq_req_in_data[lane]);
      rsp_commit_id_q[lane]  <= rsp_write_id[lane];
      dat_commit_id_q[lane]  <= dat_write_id[lane];
      rsp_commit_sid_q[lane] <= rsp_write_sid[lane];
      dat_commit_sid_q[lane] <= dat_write_sid[lane];
    end
  end

  assign rxq_wreq_commit = rxq_req_commit & wreq_written_q;

  // Receive queues
  qd_rqueue #(
      .WIDTH(RXREQ_ENTRY_W),
      .DEPTH(REQ_DEPTH)
  ) u_rxq_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rxq_req_in_valid),
      .in_data  (rxq_req_in_raw),
      .in_commit(rxq_req_commit[0]),
      .out_valid(rxq_req_out_valid),
      .out_data (rxq_req_out_raw),
      .out_pop  (rxq_req_pop),
      .free     (rxq_req_free),
      .overflow (rxq_req_overflow)
  );

  qd_rqueue #(
      .WIDTH(LINE_ENTRY_W),
      .DEPTH(LINE_DEPTH)
  ) u_rxq_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rxq_line_in_valid),
      .in_data  (rxq_line_in_raw),
      .in_commit(rxq_line_commit[0]),
      .out_valid(rxq_line_out_valid),
      .out_data (rxq_line_out_raw),
      .out_pop  (rxq_line_pop),
      .free     (rxq_line_free),
      .overflow (rxq_line_overflow)
  );

  qd_rqueue #(
      .WIDTH(SNP_HEAD_W),
      .DEPTH(SNP_DEPTH)
  ) u_rxq_snp (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (host_rxq_snp_flush),
      .in_valid (rxq_snp_in_valid),
      .in_data  (rxq_snp_in_data),
      .in_commit(rxq_snp_commit),
      .out_valid(rxq_snp_out_valid),
      .out_data (rxq_snp_out_data),
      .out_pop  (rxq_snp_pop),
      .free     (rxq_snp_free),
      .overflow (rxq_snp_overflow)
  );

  qd_rqueue #(
      .WIDTH(RSP_HEAD_W),
      .DEPTH(RSP_DEPTH)
  ) u_rxq_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rxq_rsp_in_valid),
      .in_data  (rxq_rsp_in_data),
      .in_commit(rxq_rsp_commit[0]),
      .out_valid(rxq_rsp_out_valid),
      .out_data (rxq_rsp_out_data),
      .out_pop  (rxq_rsp_pop),
      .free     (rxq_rsp_free),
      .overflow (rxq_rsp_overflow)
  );

  qd_rqueue #(
      .WIDTH(LINE_ENTRY_W),
      .DEPTH(HOME_DAT_DEPTH)
  ) u_rxq_hdat (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rxq_hdat_in_valid),
      .in_data  (rxq_hdat_in_raw),
      .in_commit(rxq_hdat_commit[0]),
      .out_valid(rxq_hdat_out_valid),
      .out_data (rxq_hdat_out_raw),
      .out_pop  (rxq_hdat_pop),
      .free     (rxq_hdat_free),
      .overflow (rxq_hdat_overflow)
  );

  // Queue entries as flat words
  for (genvar lane = 0; lane < 2; lane++) begin : g_entry
    assign txq_req_in_raw[lane] = txq_req_in_data[lane];
    assign txq_dat_in_raw[lane] = txq_dat_in_data[lane];
    assign rxq_req_in_raw[lane] = rxq_req_in_data[lane];
    assign rxq_line_in_raw[lane] = rxq_line_in_data[lane];
    assign rxq_hdat_in_raw[lane] = rxq_hdat_in_data[lane];
    assign txq_req_out_data[lane] = qd_cp_req_t'(txq_req_out_raw[lane]);
    assign txq_dat_out_data[lane] = qd_cp_txdat_t'(txq_dat_out_raw[lane]);
    assign rxq_req_out_data[lane] = qd_cp_rxreq_t'(rxq_req_out_raw[lane]);
    assign rxq_line_out_data[lane] = qd_cp_line_t'(rxq_line_out_raw[lane]);
    assign rxq_hdat_out_data[lane] = qd_cp_line_t'(rxq_hdat_out_raw[lane]);
  end

  // The home trackers count the request and write-line queues only in the home role
  // The queues' free counts take off the entries committed in this cycle, which the home trackers count as
  // arrivals instead, so the home sees the counts from before the commit
  assign home_req_free = rxq_req_free + CRD_W'(lane_count(rxq_req_commit));
  assign home_wd_free = home ? rxq_line_free + CRD_W'(lane_count(
      rxq_line_commit
  )) : CRD_W'(LINE_DEPTH);

  assign rxq_req_pop = home_rxq_req_pop;
  assign rxq_line_pop = home ? home_rxq_wd_pop : host_rxq_dat_pop;
  assign rxq_snp_pop = {1'b0, host_rxq_snp_pop};
  assign rxq_rsp_pop = home ? home_rxq_rsp_pop : host_rxq_rsp_pop;
  assign rxq_hdat_pop = home_rxq_dat_pop;

  // Entries freed and advertised per pool
  always_comb begin
    crd_free_d  = '0;
    crd_avail_d = '0;
    if (home) begin
      crd_free_d[POOL_C_REQ] = lane_count(rxq_req_pop);
      crd_free_d[POOL_C_WD] = lane_count(rxq_line_pop);
      crd_free_d[POOL_C_RSP] = lane_count(rxq_rsp_pop);
      crd_free_d[POOL_C_DAT] = lane_count(rxq_hdat_pop);
      crd_avail_d[POOL_C_REQ] = rxq_req_free;
      crd_avail_d[POOL_C_WD] = rxq_line_free;
      crd_avail_d[POOL_C_RSP] =
          (rxq_rsp_free > HOME_RSP_HIDDEN) ? rxq_rsp_free - HOME_RSP_HIDDEN : '0;
      crd_avail_d[POOL_C_DAT] = CRD_W'(rxq_hdat_free);
    end else begin
      crd_free_d[POOL_C_SNP]  = lane_count(rxq_snp_pop);
      crd_free_d[POOL_C_RSP]  = lane_count(rxq_rsp_pop);
      crd_free_d[POOL_C_DAT]  = lane_count(rxq_line_pop);
      crd_avail_d[POOL_C_SNP] = CRD_W'(rxq_snp_free);
      crd_avail_d[POOL_C_RSP] = rxq_rsp_free;
      crd_avail_d[POOL_C_DAT] = rxq_line_free;
    end
  end

  // Note every receive pool of the role at its full size, with nothing left to consume
  always_comb begin
    pools_full = 1'b1;
    for (int unsigned pool = 0; pool <= POOL_C_DAT; pool++) begin
      if (crd_avail_d[pool] != pool_entries(qd_pool_e'(pool), role)) begin
        pools_full = 1'b0;
      end
    end
  end

  assign txq_empty = (txq_req_count == '0) && (txq_snp_count == '0) && (txq_rsp_count == '0) &&
      (txq_dat_count == '0);
  assign outputs_idle = !rq_snp_valid && (rq_cmp_valid == 2'b00) && (rq_rdat_valid == 2'b00) &&
      (mc_srsp_valid == 2'b00) && (mc_sdat_valid == 2'b00);

  // Register the credit sums and the idle flag. The freed and the free entries take the same cycle of delay,
  // so the CRD_INIT snapshot still counts every entry once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q  <= '0;
      crd_avail_q <= '0;
      idle_q      <= 1'b0;
    end else begin
      crd_free_q  <= crd_free_d;
      crd_avail_q <= crd_avail_d;
      idle_q      <= (home ? home_idle : host_idle) && txq_empty && pools_full && outputs_idle;
    end
  end

  assign cp_crd_free  = crd_free_q;
  assign cp_crd_avail = crd_avail_q;

  // A push into a pool this role does not take, or past an advertised count, is an overflow
  always_comb begin
    pool_taken = '0;
    if (home) begin
      pool_taken[POOL_C_REQ] = 1'b1;
      pool_taken[POOL_C_WD]  = 1'b1;
    end else begin
      pool_taken[POOL_C_SNP] = 1'b1;
    end
    pool_taken[POOL_C_RSP] = 1'b1;
    pool_taken[POOL_C_DAT] = 1'b1;

    stray_push = 1'b0;
    for (int unsigned pool = 0; pool <= POOL_C_DAT; pool++) begin
      if (!pool_taken[pool] && (up_rx_commit[pool] != '0)) begin
        stray_push = 1'b1;
      end
    end
  end

  // The home advertises only part of the response queue, so a commit into the hidden rows overflows it
  assign home_rsp_over = home && (rxq_rsp_commit != '0) && (rxq_rsp_free < HOME_RSP_HIDDEN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= stray_push || home_rsp_over;
    end
  end

  // Join the overflow flags in a register of their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_flag_q <= 1'b0;
    end else begin
      overflow_flag_q <= overflow_q || rxq_req_overflow || rxq_line_overflow || rxq_snp_overflow ||
          rxq_rsp_overflow || rxq_hdat_overflow;
    end
  end

  assign cp_lsm_overflow = overflow_flag_q;

endmodule
