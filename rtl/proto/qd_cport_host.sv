// Coherent requester port

module qd_cport_host
  import qd_pkg::*;
  import qd_cport_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic lsm_cp_link_reset,
    input logic link_reset_late,

    // Requester port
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

    // Transmit queues
    output logic        [1:0]                 host_txq_req_valid,
    input  logic                              txq_host_req_ready,
    output qd_cp_req_t  [1:0]                 host_txq_req_data,
    output logic        [1:0]                 host_txq_rsp_valid,
    input  logic                              txq_host_rsp_ready,
    output logic        [1:0][RSP_HEAD_W-1:0] host_txq_rsp_data,
    output logic        [1:0]                 host_txq_dat_valid,
    input  logic                              txq_host_dat_ready,
    output qd_cp_line_t [1:0]                 host_txq_dat_data,

    // Receive queues
    input  logic        [           1:0]                 rxq_host_rsp_valid,
    input  logic        [           1:0][RSP_HEAD_W-1:0] rxq_host_rsp_data,
    output logic        [           1:0]                 host_rxq_rsp_pop,
    input  logic        [           1:0]                 rxq_host_dat_valid,
    input  qd_cp_line_t [           1:0]                 rxq_host_dat_data,
    output logic        [           1:0]                 host_rxq_dat_pop,
    input  logic                                         rxq_host_snp_valid,
    input  logic        [SNP_HEAD_W-1:0]                 rxq_host_snp_data,
    output logic                                         host_rxq_snp_pop,
    output logic                                         host_rxq_snp_flush,

    // Completions entering the receive queues
    input  logic [1:0]            up_host_rsp_push,
    input  logic [1:0][CID_W-1:0] up_host_rsp_id,
    input  logic [1:0]            up_host_dat_push,
    input  logic [1:0][CID_W-1:0] up_host_dat_id,
    output logic                  host_lsm_idle
);

  localparam int unsigned DOP_W = 2;

  function automatic logic opcode_read(logic [3:0] opcode);
    opcode_read = (opcode == REQ_RD_SHARED) || (opcode == REQ_RD_UNIQUE) || (opcode == REQ_RD_CUR);
  endfunction

  logic                                 window;

  // Requests
  logic     [           1:0]            req_take;
  logic     [           1:0][CID_W-1:0] req_id;
  logic     [     C_IDS-1:0]            out_set;
  logic     [     C_IDS-1:0]            out_clear;
  logic     [     C_IDS-1:0]            rcv_set;
  logic     [     C_IDS-1:0]            rsp_rcv_set;
  logic     [     C_IDS-1:0]            dat_rcv_set;
  logic     [     C_IDS-1:0]            rcv_clear;
  logic     [           1:0]            cmp_pop_q;
  logic     [           1:0][CID_W-1:0] cmp_pop_id_q;
  logic     [           1:0]            rdat_pop_q;
  logic     [           1:0][CID_W-1:0] rdat_pop_id_q;
  logic     [     C_IDS-1:0]            error_set;

  // Completions
  qd_crsp_t [           1:0]            cmp_queue;
  qd_cdat_t [           1:0]            rdat_queue;
  qd_crsp_t [           1:0]            cmp_error;
  qd_cdat_t [           1:0]            rdat_error;
  logic     [           1:0][CID_W-1:0] cmp_queue_id;
  logic     [           1:0][CID_W-1:0] rdat_queue_id;
  logic     [           1:0]            cmp_pop;
  logic     [           1:0]            rdat_pop;
  logic     [           1:0]            cmp_valid;
  logic     [           1:0]            rdat_valid;
  logic     [     C_IDS-1:0]            cmp_pick_clear;
  logic     [     C_IDS-1:0]            rdat_pick_clear;
  logic     [           1:0]            cmp_error_valid;
  logic     [           1:0][CID_W-1:0] cmp_error_id;
  logic                                 cmp_error_take;
  logic     [           1:0]            rdat_error_valid;
  logic     [           1:0][CID_W-1:0] rdat_error_id;
  logic                                 rdat_error_take;

  // Snoops and their answers
  logic                                 snp_take;
  logic                                 snp_load;
  logic     [     SID_W-1:0]            snp_head_id;
  logic     [     SID_W-1:0]            snp_out_id;
  logic     [           1:0]            srsp_take;
  logic     [           1:0]            sdat_take;
  logic     [           1:0]            srsp_keep;
  logic     [           1:0]            sdat_keep;
  logic     [           1:0][SID_W-1:0] srsp_sid;
  logic     [           1:0][SID_W-1:0] sdat_sid;
  logic     [     S_IDS-1:0]            answered;
  logic     [     S_IDS-1:0]            delivered;
  logic     [     S_IDS-1:0]            open_next;
  logic     [     S_IDS-1:0]            stale_next;

  // Tables
  logic     [     C_IDS-1:0]            out_q;
  logic     [     C_IDS-1:0]            rcv_q;
  logic     [     C_IDS-1:0]            read_q;
  logic     [     C_IDS-1:0][DOP_W-1:0] dop_q;
  logic     [     S_IDS-1:0]            snp_open_q;
  logic     [     S_IDS-1:0]            snp_stale_q;
  logic                                 snp_valid_q;
  logic                                 snp_old_q;
  logic     [SNP_HEAD_W-1:0]            snp_head_q;

  // Link reset window covers the cycle after the pulse, when the unpacker can still commit
  assign window = lsm_cp_link_reset || link_reset_late;

  // Take requests into the transmit queue
  assign rq_req_ready = active && txq_host_req_ready;
  assign req_take = rq_req_valid & {2{rq_req_ready}};
  assign host_txq_req_valid = active ? rq_req_valid : 2'b00;

  for (genvar lane = 0; lane < 2; lane++) begin : g_req_lane
    assign req_id[lane] = rq_req[lane].id;
    assign host_txq_req_data[lane] = req_encode(rq_req[lane]);
  end

  // Decode completions from the receive queues, and build the error completions
  for (genvar lane = 0; lane < 2; lane++) begin : g_cmp_lane
    assign cmp_queue[lane] = rsp_decode(rxq_host_rsp_data[lane]);
    assign rdat_queue[lane] = dat_decode(rxq_host_dat_data[lane]);
    assign cmp_queue_id[lane] = cmp_queue[lane].id;
    assign rdat_queue_id[lane] = rdat_queue[lane].id;

    assign cmp_error[lane].opcode = RSP_CMP;
    assign cmp_error[lane].id = cmp_error_id[lane];
    assign cmp_error[lane].status = ST_ERR;

    // A read's data opcode follows its request opcode
    assign rdat_error[lane].opcode = 4'(dop_q[rdat_error_id[lane]]);
    assign rdat_error[lane].id = rdat_error_id[lane];
    assign rdat_error[lane].status = ST_ERR;
    assign rdat_error[lane].atag = '0;
    assign rdat_error[lane].data = '0;
  end

  // Track outstanding requests
  assign out_set = cid_set(req_take, req_id);
  assign rsp_rcv_set = cid_set(up_host_rsp_push, up_host_rsp_id);
  assign dat_rcv_set = cid_set(up_host_dat_push, up_host_dat_id);
  assign rcv_set = rsp_rcv_set | dat_rcv_set;
  assign rcv_clear = cid_set(cmp_pop_q, cmp_pop_id_q) | cid_set(rdat_pop_q, rdat_pop_id_q);
  assign out_clear = rcv_clear | cmp_pick_clear | rdat_pick_clear;

  // Clear a delivered request a cycle after its pop, which keeps the pops off the identifier decode and
  // short into the receive queues. The identifier is not reused before its completion is taken, so
  // the late clear never meets a new request with the same identifier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_pop_q  <= '0;
      rdat_pop_q <= '0;
    end else begin
      cmp_pop_q  <= cmp_pop;
      rdat_pop_q <= rdat_pop;
    end
  end

  always_ff @(posedge clk) begin
    cmp_pop_id_q  <= cmp_queue_id;
    rdat_pop_id_q <= rdat_queue_id;
  end

  // Requests with no completion received by the end of the window complete with an error
  assign error_set = out_q & ~rcv_q & ~rcv_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      rcv_q <= '0;
    end else begin
      out_q <= out_set | (out_q & ~out_clear);
      rcv_q <= rcv_set | (rcv_q & ~rcv_clear);
    end
  end

  assign host_lsm_idle = (out_q == '0);

  for (genvar id = 0; id < C_IDS; id++) begin : g_attr
    logic lane;

    assign lane = !(req_take[0] && (req_id[0] == CID_W'(id)));

    always_ff @(posedge clk) begin
      if (out_set[id]) begin
        read_q[id] <= opcode_read(rq_req[lane].opcode);
        dop_q[id]  <= rq_req[lane].opcode[DOP_W-1:0];
      end
    end
  end

  // Error completions
  qd_cport_pick #(
      .ENTRIES(C_IDS)
  ) u_cmp_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (link_reset_late),
      .load_set  (error_set & ~read_q),
      .pick_clear(cmp_pick_clear),
      .out_valid (cmp_error_valid),
      .out_id    (cmp_error_id),
      .out_take  (cmp_error_take)
  );

  qd_cport_pick #(
      .ENTRIES(C_IDS)
  ) u_rdat_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (link_reset_late),
      .load_set  (error_set & read_q),
      .pick_clear(rdat_pick_clear),
      .out_valid (rdat_error_valid),
      .out_id    (rdat_error_id),
      .out_take  (rdat_error_take)
  );

  // Completion ports
  qd_cport_merge #(
      .payload_t(qd_crsp_t)
  ) u_cmp_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(rxq_host_rsp_valid),
      .queue_data (cmp_queue),
      .queue_pop  (cmp_pop),
      .gen_valid  (cmp_error_valid),
      .gen_data   (cmp_error),
      .gen_take   (cmp_error_take),
      .port_valid (cmp_valid),
      .port_data  (rq_cmp),
      .port_ready (rq_cmp_ready && active)
  );

  qd_cport_merge #(
      .payload_t(qd_cdat_t)
  ) u_rdat_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(rxq_host_dat_valid),
      .queue_data (rdat_queue),
      .queue_pop  (rdat_pop),
      .gen_valid  (rdat_error_valid),
      .gen_data   (rdat_error),
      .gen_take   (rdat_error_take),
      .port_valid (rdat_valid),
      .port_data  (rq_rdat),
      .port_ready (rq_rdat_ready && active)
  );

  assign rq_cmp_valid = active ? cmp_valid : 2'b00;
  assign rq_rdat_valid = active ? rdat_valid : 2'b00;
  assign host_rxq_rsp_pop = cmp_pop;
  assign host_rxq_dat_pop = rdat_pop;

  // Snoop output register
  assign snp_head_id = snp_decode(rxq_host_snp_data).id;
  assign snp_out_id = snp_decode(snp_head_q).id;
  assign snp_take = snp_valid_q && rq_snp_ready;

  // Hold back a snoop whose identifier still owes a discarded answer. An old snoop leaves the
  // register empty in the cycle it is taken, so the next one sees its stale bit.
  assign snp_load = active && !window && rxq_host_snp_valid && !snp_stale_q[snp_head_id] &&
      (!snp_valid_q || (snp_take && !snp_old_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid_q <= 1'b0;
      snp_old_q   <= 1'b0;
    end else if (snp_load) begin
      snp_valid_q <= 1'b1;
      snp_old_q   <= 1'b0;
    end else if (snp_take) begin
      snp_valid_q <= 1'b0;
      snp_old_q   <= 1'b0;
    end else if (lsm_cp_link_reset) begin
      snp_old_q <= snp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_load) begin
      snp_head_q <= rxq_host_snp_data;
    end
  end

  assign rq_snp_valid = snp_valid_q;
  assign rq_snp = snp_decode(snp_head_q);
  assign host_rxq_snp_pop = snp_load;
  assign host_rxq_snp_flush = window;

  // Snoop answers; answers to snoops from before a link reset are taken and dropped
  assign rq_srsp_ready = active && txq_host_rsp_ready;
  assign rq_sdat_ready = active && txq_host_dat_ready;
  assign srsp_take = rq_srsp_valid & {2{rq_srsp_ready}};
  assign sdat_take = rq_sdat_valid & {2{rq_sdat_ready}};

  for (genvar lane = 0; lane < 2; lane++) begin : g_answer_lane
    assign srsp_sid[lane]  = rq_srsp[lane].id[SID_W-1:0];
    assign sdat_sid[lane]  = rq_sdat[lane].id[SID_W-1:0];
    assign srsp_keep[lane] = srsp_take[lane] && !snp_stale_q[srsp_sid[lane]];
    assign sdat_keep[lane] = sdat_take[lane] && !snp_stale_q[sdat_sid[lane]];
  end

  // Close the gap of a dropped lane 0
  assign host_txq_rsp_valid = {&srsp_keep, |srsp_keep};
  assign host_txq_rsp_data[0] = rsp_head(srsp_keep[0] ? rq_srsp[0] : rq_srsp[1]);
  assign host_txq_rsp_data[1] = rsp_head(rq_srsp[1]);

  assign host_txq_dat_valid = {&sdat_keep, |sdat_keep};
  assign host_txq_dat_data[0] = dat_encode(sdat_keep[0] ? rq_sdat[0] : rq_sdat[1]);
  assign host_txq_dat_data[1] = dat_encode(rq_sdat[1]);

  // Track delivered snoops
  assign answered = sid_set(srsp_take, srsp_sid) | sid_set(sdat_take, sdat_sid);
  assign delivered = S_IDS'(snp_take) << snp_out_id;
  assign open_next = (snp_open_q & ~answered) | (snp_old_q ? '0 : delivered);
  assign stale_next = (snp_stale_q & ~answered) | (snp_old_q ? delivered : '0);

  // A link reset turns every open snoop stale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_open_q  <= '0;
      snp_stale_q <= '0;
    end else if (lsm_cp_link_reset) begin
      snp_open_q  <= '0;
      snp_stale_q <= stale_next | open_next;
    end else begin
      snp_open_q  <= open_next;
      snp_stale_q <= stale_next;
    end
  end

endmodule
