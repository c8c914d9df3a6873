// Home tag checker

module qd_tagx
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        role,
    input qd_tag_cfg_t flt_tag_cfg,

    // Coherent port, memory-controller side
    input  logic     [1:0] cp_tx_req_valid,
    output logic           tx_cp_req_ready,
    input  qd_creq_t [1:0] cp_tx_req,
    output logic     [1:0] tx_cp_cmp_valid,
    input  logic           cp_tx_cmp_ready,
    output qd_crsp_t [1:0] tx_cp_cmp,
    output logic     [1:0] tx_cp_rdat_valid,
    input  logic           cp_tx_rdat_ready,
    output qd_cdat_t [1:0] tx_cp_rdat,

    // Outcome of the read lines taken in the previous cycle
    output logic       [1:0]             tx_cp_rdat_pass,
    output logic       [1:0]             tx_cp_rdat_zero,
    output qd_status_e [1:0]             tx_cp_rdat_status,
    output logic       [1:0][ATAG_W-1:0] tx_cp_rdat_atag,

    // Memory-controller port
    output logic     [1:0] mc_req_valid,
    input  logic           mc_req_ready,
    output qd_creq_t [1:0] mc_req,
    input  logic     [1:0] mc_cmp_valid,
    output logic           mc_cmp_ready,
    input  qd_crsp_t [1:0] mc_cmp,
    input  logic     [1:0] mc_rdat_valid,
    output logic           mc_rdat_ready,
    input  qd_cdat_t [1:0] mc_rdat,

    // Tag cache
    output logic      [1:0] tx_tc_look_valid,
    input  logic            tc_tx_look_ready,
    output qd_tlook_t [1:0] tx_tc_look,
    input  logic      [1:0] tc_tx_done_valid,
    input  qd_tdone_t [1:0] tc_tx_done,
    input  logic      [1:0] tc_tx_acc_valid,
    input  logic      [1:0][TICKET_W-1:0] tc_tx_acc,

    // Faults and events
    output logic       [1:0] tx_flt_fault_valid,
    output qd_fault_t  [1:0] tx_flt_fault,
    output qd_tx_evt_t       tx_flt_evt
);

  localparam int unsigned CMP_W = $bits(qd_crsp_t);

  logic                       active;

  logic     [1:0]             trk_cmp_valid;
  logic                       trk_cmp_ready;
  qd_crsp_t [1:0]             trk_cmp;
  logic     [1:0][ CMP_W-1:0] trk_cmp_raw;
  logic     [1:0]             cmpq_valid;
  logic     [1:0][ CMP_W-1:0] cmpq_raw;
  qd_crsp_t [1:0]             cmpq_data;
  logic     [1:0]             cmpq_pop;
  logic                       cmpq_take;
  logic     [1:0]             mc_cmp_shown;
  logic     [1:0]             mc_cmp_pop;

  logic     [1:0]             trk_rd_alloc_valid;
  logic     [1:0][ CID_W-1:0] trk_rd_alloc_id;
  logic     [1:0]             trk_rd_alloc_known;
  logic     [1:0]             trk_rd_done_valid;
  logic     [1:0][ CID_W-1:0] trk_rd_done_id;
  logic     [1:0][ RES_W-1:0] trk_rd_done_res;
  logic     [1:0][ATAG_W-1:0] trk_rd_done_atag;
  logic     [1:0]             trk_rd_reserve;
  logic                       rd_trk_room;

  // Only the home checks tags, and nothing passes in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= (role == ROLE_HOME);
    end
  end

  qd_tagx_trk u_trk (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .cfg               (flt_tag_cfg),
      .cp_tx_req_valid   (cp_tx_req_valid),
      .tx_cp_req_ready   (tx_cp_req_ready),
      .cp_tx_req         (cp_tx_req),
      .mc_req_valid      (mc_req_valid),
      .mc_req_ready      (mc_req_ready),
      .mc_req            (mc_req),
      .tx_tc_look_valid  (tx_tc_look_valid),
      .tc_tx_look_ready  (tc_tx_look_ready),
      .tx_tc_look        (tx_tc_look),
      .tc_tx_done_valid  (tc_tx_done_valid),
      .tc_tx_done        (tc_tx_done),
      .tc_tx_acc_valid   (tc_tx_acc_valid),
      .tc_tx_acc         (tc_tx_acc),
      .trk_rd_reserve    (trk_rd_reserve),
      .rd_trk_room       (rd_trk_room),
      .trk_cmp_valid     (trk_cmp_valid),
      .trk_cmp_ready     (trk_cmp_ready),
      .trk_cmp           (trk_cmp),
      .trk_rd_alloc_valid(trk_rd_alloc_valid),
      .trk_rd_alloc_id   (trk_rd_alloc_id),
      .trk_rd_alloc_known(trk_rd_alloc_known),
      .trk_rd_done_valid (trk_rd_done_valid),
      .trk_rd_done_id    (trk_rd_done_id),
      .trk_rd_done_res   (trk_rd_done_res),
      .trk_rd_done_atag  (trk_rd_done_atag),
      .tx_flt_fault_valid(tx_flt_fault_valid),
      .tx_flt_fault      (tx_flt_fault),
      .tx_flt_evt        (tx_flt_evt)
  );

  qd_tagx_rdat u_rdat (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .trk_rd_alloc_valid(trk_rd_alloc_valid),
      .trk_rd_alloc_id   (trk_rd_alloc_id),
      .trk_rd_alloc_known(trk_rd_alloc_known),
      .trk_rd_done_valid (trk_rd_done_valid),
      .trk_rd_done_id    (trk_rd_done_id),
      .trk_rd_done_res   (trk_rd_done_res),
      .trk_rd_done_atag  (trk_rd_done_atag),
      .trk_rd_reserve    (trk_rd_reserve),
      .rd_trk_room       (rd_trk_room),
      .mc_rdat_valid     (mc_rdat_valid),
      .mc_rdat_ready     (mc_rdat_ready),
      .mc_rdat           (mc_rdat),
      .tx_cp_rdat_valid  (tx_cp_rdat_valid),
      .cp_tx_rdat_ready  (cp_tx_rdat_ready),
      .tx_cp_rdat        (tx_cp_rdat),
      .tx_cp_rdat_pass   (tx_cp_rdat_pass),
      .tx_cp_rdat_zero   (tx_cp_rdat_zero),
      .tx_cp_rdat_status (tx_cp_rdat_status),
      .tx_cp_rdat_atag   (tx_cp_rdat_atag)
  );

  // Queue the completions made here
  for (genvar lane = 0; lane < 2; lane++) begin : g_cmp_raw
    assign trk_cmp_raw[lane] = trk_cmp[lane];
    assign cmpq_data[lane]   = qd_crsp_t'(cmpq_raw[lane]);
  end

  qd_fifo_2w #(
      .WIDTH(CMP_W),
      .DEPTH(CMP_DEPTH)
  ) u_cmpq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (trk_cmp_valid),
      .in_ready (trk_cmp_ready),
      .in_data  (trk_cmp_raw),
      .out_valid(cmpq_valid),
      .out_data (cmpq_raw),
      .out_pop  (cmpq_pop),
      // The queue occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Merge them with the memory controller's completions
  assign mc_cmp_shown = active ? mc_cmp_valid : 2'b00;

  qd_cport_merge #(
      .payload_t(qd_crsp_t)
  ) u_cmp_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(mc_cmp_shown),
      .queue_data (mc_cmp),
      .queue_pop  (mc_cmp_pop),
      .gen_valid  (cmpq_valid),
      .gen_data   (cmpq_data),
      .gen_take   (cmpq_take),
      .port_valid (tx_cp_cmp_valid),
      .port_data  (tx_cp_cmp),
      .port_ready (cp_tx_cmp_ready)
  );

  assign mc_cmp_ready = mc_cmp_pop[0];
  assign cmpq_pop = cmpq_take ? cmpq_valid : 2'b00;

  // Lane 1 is taken with lane 0
  logic unused_pop;
  assign unused_pop = mc_cmp_pop[1];

endmodule
