// Memory-controller port

module qd_cport_home
  import qd_pkg::*;
  import qd_cport_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic lsm_cp_link_reset,
    input logic link_reset_late,

    // Memory-controller port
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
    input  logic     [1:0] mc_rdat_pass,
    output logic     [1:0] mc_sdat_valid,
    input  logic           mc_sdat_ready,
    output qd_cdat_t [1:0] mc_sdat,

    // Transmit queues
    output logic                                         home_txq_snp_valid,
    input  logic                                         txq_home_snp_ready,
    output logic        [SNP_HEAD_W-1:0]                 home_txq_snp_data,
    output logic        [           1:0]                 home_txq_rsp_valid,
    input  logic                                         txq_home_rsp_ready,
    output logic        [           1:0][RSP_HEAD_W-1:0] home_txq_rsp_data,
    output logic        [           1:0]                 home_txq_rsp_refuse,
    output logic        [           1:0]                 home_txq_dat_valid,
    input  logic                                         txq_home_dat_ready,
    output qd_cp_line_t [           1:0]                 home_txq_dat_data,
    output logic        [           1:0]                 home_txq_dat_late,
    output logic        [           1:0]                 home_txq_dat_refuse,

    // Receive queues
    input  logic         [      1:0]                 rxq_home_req_valid,
    input  qd_cp_rxreq_t [      1:0]                 rxq_home_req_data,
    output logic         [      1:0]                 home_rxq_req_pop,
    input  logic         [CRD_W-1:0]                 rxq_home_req_free,
    input  logic         [      1:0]                 rxq_home_wd_valid,
    input  qd_cp_line_t  [      1:0]                 rxq_home_wd_data,
    output logic         [      1:0]                 home_rxq_wd_pop,
    input  logic         [CRD_W-1:0]                 rxq_home_wd_free,
    input  logic         [      1:0]                 rxq_home_rsp_valid,
    input  logic         [      1:0][RSP_HEAD_W-1:0] rxq_home_rsp_data,
    output logic         [      1:0]                 home_rxq_rsp_pop,
    input  logic         [      1:0]                 rxq_home_dat_valid,
    input  qd_cp_line_t  [      1:0]                 rxq_home_dat_data,
    output logic         [      1:0]                 home_rxq_dat_pop,

    // Entries entering the receive queues
    input  logic [1:0]            up_home_req_push,
    input  logic [1:0]            up_home_wreq_push,
    input  logic [1:0]            up_home_wd_push,
    input  logic [1:0]            up_home_rsp_push,
    input  logic [1:0][SID_W-1:0] up_home_rsp_id,
    input  logic [1:0]            up_home_dat_push,
    input  logic [1:0][SID_W-1:0] up_home_dat_id,
    output logic                  home_lsm_idle
);

  function automatic logic [CRD_W-1:0] count(logic [1:0] lanes);
    count = CRD_W'(lane_count(lanes));
  endfunction

  logic                               window;

  // Requests
  logic        [      1:0]            req_write;
  logic        [      1:0][CID_W-1:0] req_id;
  logic        [      1:0]            req_stale;
  logic        [      1:0]            req_old;
  logic        [      1:0]            line_old;
  logic        [      1:0]            wd_old;
  logic        [      1:0]            req_show;
  logic        [      1:0]            req_issue;
  logic        [      1:0]            req_pop;
  logic                               req_drop;
  qd_cp_line_t                        lane1_line;
  logic                               lane1_line_valid;
  logic        [      1:0]            wd_issue_pop;
  logic        [      1:0]            wd_orphan_pop;
  logic                               wd_orphan;

  // Old entries
  logic        [CRD_W-1:0]            req_held;
  logic        [CRD_W-1:0]            wd_held;
  logic        [CRD_W-1:0]            old_req_avail;
  logic        [CRD_W-1:0]            old_wreq_avail;
  logic        [CRD_W-1:0]            old_wd_avail;
  logic        [CRD_W-1:0]            old_req_arrive;
  logic        [CRD_W-1:0]            old_wreq_arrive;
  logic        [CRD_W-1:0]            old_wd_arrive;
  logic        [CRD_W-1:0]            old_req_d;
  logic        [CRD_W-1:0]            old_wreq_d;
  logic        [CRD_W-1:0]            old_wd_d;
  logic        [      1:0]            old_req_pop;
  logic        [      1:0]            old_wreq_pop;
  logic        [      1:0]            old_wd_pop;

  // Completions from the memory controller
  logic        [      1:0]            cmp_take;
  logic        [      1:0]            rdat_take;
  logic        [      1:0]            cmp_stale;
  logic        [      1:0]            rdat_stale;
  logic        [      1:0][CID_W-1:0] cmp_id;
  logic        [      1:0][CID_W-1:0] rdat_id;
  logic        [C_IDS-1:0]            issue_new;
  logic        [C_IDS-1:0]            issue_old;
  logic        [C_IDS-1:0]            done;
  logic        [      1:0]            rdat_done;
  logic        [C_IDS-1:0]            mcout_next;
  logic        [C_IDS-1:0]            stale_next;

  // Snoops and their answers
  logic                               snp_take;
  qd_crsp_t    [      1:0]            srsp_queue;
  qd_crsp_t    [      1:0]            srsp_unknown;
  qd_cdat_t    [      1:0]            sdat_queue;
  logic        [      1:0][SID_W-1:0] srsp_sid;
  logic        [      1:0][SID_W-1:0] sdat_sid;
  logic        [      1:0]            srsp_pop;
  logic        [      1:0]            srsp_valid;
  logic        [      1:0]            sdat_pop;
  logic        [S_IDS-1:0]            open_set;
  logic        [S_IDS-1:0]            rcv_set;
  logic        [S_IDS-1:0]            rsp_rcv_set;
  logic        [S_IDS-1:0]            dat_rcv_set;
  logic        [S_IDS-1:0]            delivered;
  logic        [      1:0]            srsp_pop_q;
  logic        [      1:0][SID_W-1:0] srsp_pop_sid_q;
  logic        [      1:0]            sdat_pop_q;
  logic        [      1:0][SID_W-1:0] sdat_pop_sid_q;
  logic        [S_IDS-1:0]            unknown_clear;
  logic        [      1:0]            unknown_valid;
  logic        [      1:0][SID_W-1:0] unknown_id;
  logic                               unknown_take;

  // Tables
  logic        [C_IDS-1:0]            mcout_q;
  logic        [C_IDS-1:0]            stale_q;
  logic        [CRD_W-1:0]            wreq_held_q;
  logic        [CRD_W-1:0]            old_req_q;
  logic        [CRD_W-1:0]            old_wreq_q;
  logic        [CRD_W-1:0]            old_wd_q;
  logic        [      1:0]            req_old_q;
  logic                               wreq_old_q;
  logic        [      1:0]            wd_old_q;
  logic        [S_IDS-1:0]            snp_open_q;
  logic        [S_IDS-1:0]            snp_rcv_q;
  logic        [      1:0]            cmp_take_q;
  logic        [      1:0]            cmp_stale_q;
  logic        [      1:0]            rdat_stale_q;
  logic        [      1:0]            rdat_take_q;
  logic        [      1:0][CID_W-1:0] rdat_id_q;

  // Flag the old head lanes, given the old entries held and the lanes committed behind them
  function automatic logic [1:0] old_heads(logic [1:0] held, logic [1:0] commit);
    old_heads[0] = held[0] || commit[0];
    old_heads[1] = held[1] || (held[0] && commit[0]) || commit[1];
  endfunction

  // Link reset window covers the cycle after the pulse, when the unpacker can still commit
  assign window = lsm_cp_link_reset || link_reset_late;

  // The old entries counted at the end of the cycle with the link reset are those held in the
  // queues then. Requests issued in that cycle itself count as new, which is safe because their
  // identifiers turn stale with every other request at the memory controller.
  assign req_held = CRD_W'(REQ_DEPTH) - rxq_home_req_free;
  assign wd_held = CRD_W'(LINE_DEPTH) - rxq_home_wd_free;
  assign old_req_avail = lsm_cp_link_reset ? req_held : old_req_q;
  assign old_wreq_avail = lsm_cp_link_reset ? wreq_held_q : old_wreq_q;
  assign old_wd_avail = lsm_cp_link_reset ? wd_held : old_wd_q;
  // Entries committed in the cycle after the link reset show in that cycle and are old, so they join the flags
  assign req_old = link_reset_late ? old_heads(req_old_q, up_home_req_push) : req_old_q;
  assign wd_old = link_reset_late ? old_heads(wd_old_q, up_home_wd_push) : wd_old_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_req_lane
    assign req_write[lane] = req_has_line(rxq_home_req_data[lane]);
    assign req_id[lane] = req_id_of(rxq_home_req_data[lane]);
    assign req_stale[lane] = stale_q[req_id[lane]];
  end

  // An old write pairs only with an old line and a new write only with a new one
  assign line_old[0] = wd_old[0];
  assign line_old[1] = req_write[0] ? wd_old[1] : wd_old[0];
  assign lane1_line_valid = req_write[0] ? rxq_home_wd_valid[1] : rxq_home_wd_valid[0];
  assign lane1_line = req_write[0] ? rxq_home_wd_data[1] : rxq_home_wd_data[0];

  // Issue up to two requests; a request waits while its identifier is stale
  assign req_show[0] = rxq_home_req_valid[0] && !req_stale[0] &&
      (!req_write[0] || (rxq_home_wd_valid[0] && (req_old[0] == line_old[0])));
  assign req_show[1] = req_show[0] && rxq_home_req_valid[1] && !req_stale[1] &&
      (req_id[1] != req_id[0]) &&
      (!req_write[1] || (lane1_line_valid && (req_old[1] == line_old[1])));

  // The line of an old write that was still arriving at the link reset is lost, so the write
  // is dropped once the window has closed
  assign req_drop = rxq_home_req_valid[0] && req_write[0] && req_old[0] && !line_old[0] && !window;

  assign mc_req_valid = active ? req_show : 2'b00;
  assign mc_req[0] = req_decode(rxq_home_req_data[0], rxq_home_wd_data[0]);
  assign mc_req[1] = req_decode(rxq_home_req_data[1], lane1_line);

  assign req_issue = mc_req_valid & {2{mc_req_ready}};
  assign req_pop = req_issue | {1'b0, req_drop};
  assign wd_issue_pop[0] = (req_issue[0] && req_write[0]) || (req_issue[1] && req_write[1]);
  assign wd_issue_pop[1] = req_issue[0] && req_write[0] && req_issue[1] && req_write[1];

  // Old lines left over once every old write has gone lost their request, so they are dropped
  assign wd_orphan = !window && !wreq_old_q && wd_old_q[0];
  assign wd_orphan_pop[0] = wd_orphan && rxq_home_wd_valid[0];
  assign wd_orphan_pop[1] = wd_orphan && rxq_home_wd_valid[1] && wd_old_q[1];

  assign home_rxq_req_pop = req_pop;
  assign home_rxq_wd_pop = wd_issue_pop | wd_orphan_pop;

  // Count old entries down as they leave, and count what arrives in the window as old
  assign old_req_pop = lsm_cp_link_reset ? req_pop : req_pop & req_old;
  assign old_wreq_pop = old_req_pop & req_write;
  assign old_wd_pop = lsm_cp_link_reset ? home_rxq_wd_pop : home_rxq_wd_pop & wd_old;
  assign old_req_arrive = window ? count(up_home_req_push) : '0;
  assign old_wreq_arrive = window ? count(up_home_wreq_push) : '0;
  assign old_wd_arrive = window ? count(up_home_wd_push) : '0;

  assign old_req_d = old_req_avail - count(old_req_pop) + old_req_arrive;
  assign old_wreq_d = old_wreq_avail - count(old_wreq_pop) + old_wreq_arrive;
  assign old_wd_d = old_wd_avail - count(old_wd_pop) + old_wd_arrive;

  // Keep the counts and the flags the issue logic reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wreq_held_q <= '0;
      old_req_q   <= '0;
      old_wreq_q  <= '0;
      old_wd_q    <= '0;
      req_old_q   <= '0;
      wreq_old_q  <= 1'b0;
      wd_old_q    <= '0;
    end else begin
      wreq_held_q <= wreq_held_q + count(up_home_wreq_push) - count(req_pop & req_write);
      old_req_q   <= old_req_d;
      old_wreq_q  <= old_wreq_d;
      old_wd_q    <= old_wd_d;
      req_old_q   <= {old_req_d > CRD_W'(1), old_req_d != '0};
      wreq_old_q  <= (old_wreq_d != '0);
      wd_old_q    <= {old_wd_d > CRD_W'(1), old_wd_d != '0};
    end
  end

  // Track requests at the memory controller; completions of old ones are dropped
  assign mc_cmp_ready = active && txq_home_rsp_ready;
  assign mc_rdat_ready = active && txq_home_dat_ready;
  assign cmp_take = mc_cmp_valid & {2{mc_cmp_ready}};
  assign rdat_take = mc_rdat_valid & {2{mc_rdat_ready}};

  for (genvar lane = 0; lane < 2; lane++) begin : g_cmp_lane
    assign cmp_id[lane] = mc_cmp[lane].id;
    assign rdat_id[lane] = mc_rdat[lane].id;
    assign cmp_stale[lane] = stale_q[cmp_id[lane]];
    assign rdat_stale[lane] = stale_q[rdat_id[lane]];
  end

  // A read line is done only once the tag checker lets it pass, a cycle after it was taken. A refused
  // line comes again later and keeps its identifier stale or at the memory controller until then.
  assign rdat_done = rdat_take_q & mc_rdat_pass;
  assign issue_new = cid_set(req_issue & ~req_old, req_id);
  assign issue_old = cid_set(req_issue & req_old, req_id);
  assign done = cid_set(cmp_take, cmp_id) | cid_set(rdat_done, rdat_id_q);
  assign mcout_next = (mcout_q & ~done) | issue_new;
  assign stale_next = (stale_q & ~done) | issue_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcout_q <= '0;
      stale_q <= '0;
    end else if (lsm_cp_link_reset) begin
      mcout_q <= '0;
      stale_q <= stale_next | mcout_next;
    end else begin
      mcout_q <= mcout_next;
      stale_q <= stale_next;
    end
  end

  // Queue every completion and read line, and register the stale lookup beside the write. In the next cycle
  // the queue refuses a stale entry and a read line that the tag checker refused, and drops them at its head.
  assign home_txq_rsp_valid   = cmp_take;
  assign home_txq_rsp_data[0] = rsp_head(mc_cmp[0]);
  assign home_txq_rsp_data[1] = rsp_head(mc_cmp[1]);

  assign home_txq_dat_valid   = rdat_take;
  assign home_txq_dat_data[0] = dat_encode(mc_rdat[0]);
  assign home_txq_dat_data[1] = dat_encode(mc_rdat[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_take_q  <= '0;
      rdat_take_q <= '0;
    end else begin
      cmp_take_q  <= cmp_take;
      rdat_take_q <= rdat_take;
    end
  end

  always_ff @(posedge clk) begin
    cmp_stale_q  <= cmp_stale;
    rdat_stale_q <= rdat_stale;
    rdat_id_q    <= rdat_id;
  end

  assign home_txq_rsp_refuse = cmp_take_q & cmp_stale_q;
  assign home_txq_dat_late = rdat_take_q;
  assign home_txq_dat_refuse = rdat_take_q & rdat_stale_q;

  // Take snoops into the transmit queue
  assign mc_snp_ready = active && txq_home_snp_ready;
  assign snp_take = mc_snp_valid && mc_snp_ready;
  assign home_txq_snp_valid = active && mc_snp_valid;
  assign home_txq_snp_data = snp_encode(mc_snp);

  // Snoop answers from the receive queues, and the home's own answers after a link reset
  for (genvar lane = 0; lane < 2; lane++) begin : g_answer_lane
    assign srsp_queue[lane] = rsp_decode(rxq_home_rsp_data[lane]);
    assign sdat_queue[lane] = dat_decode(rxq_home_dat_data[lane]);
    assign srsp_sid[lane] = rsp_sid(rxq_home_rsp_data[lane]);
    assign sdat_sid[lane] = rsp_sid(rxq_home_dat_data[lane].head);

    assign srsp_unknown[lane].opcode = RSP_CMP;
    assign srsp_unknown[lane].id = CID_W'(unknown_id[lane]);
    assign srsp_unknown[lane].status = ST_UNKNOWN;
  end

  qd_cport_pick #(
      .ENTRIES(S_IDS)
  ) u_unknown_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (link_reset_late),
      .load_set  (snp_open_q & ~snp_rcv_q & ~rcv_set),
      .pick_clear(unknown_clear),
      .out_valid (unknown_valid),
      .out_id    (unknown_id),
      .out_take  (unknown_take)
  );

  qd_cport_merge #(
      .payload_t(qd_crsp_t)
  ) u_srsp_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(rxq_home_rsp_valid),
      .queue_data (srsp_queue),
      .queue_pop  (srsp_pop),
      .gen_valid  (unknown_valid),
      .gen_data   (srsp_unknown),
      .gen_take   (unknown_take),
      .port_valid (srsp_valid),
      .port_data  (mc_srsp),
      .port_ready (mc_srsp_ready && active)
  );

  assign mc_srsp_valid = active ? srsp_valid : 2'b00;
  assign home_rxq_rsp_pop = srsp_pop;

  assign mc_sdat_valid = active ? rxq_home_dat_valid : 2'b00;
  assign mc_sdat = sdat_queue;
  assign sdat_pop = mc_sdat_valid & {2{mc_sdat_ready}};
  assign home_rxq_dat_pop = sdat_pop;

  // Track snoops from the port until their answer is delivered
  assign open_set = S_IDS'(snp_take) << mc_snp.id;
  assign rsp_rcv_set = sid_set(up_home_rsp_push, up_home_rsp_id);
  assign dat_rcv_set = sid_set(up_home_dat_push, up_home_dat_id);
  assign rcv_set = rsp_rcv_set | dat_rcv_set;
  assign delivered = sid_set(srsp_pop_q, srsp_pop_sid_q) | sid_set(sdat_pop_q, sdat_pop_sid_q);

  // Close a delivered snoop a cycle after its pop, which keeps the pops short into the receive queues.
  // The memory controller does not reuse the identifier before the answer is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_pop_q <= '0;
      sdat_pop_q <= '0;
    end else begin
      srsp_pop_q <= srsp_pop;
      sdat_pop_q <= sdat_pop;
    end
  end

  always_ff @(posedge clk) begin
    srsp_pop_sid_q <= srsp_sid;
    sdat_pop_sid_q <= sdat_sid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_open_q <= '0;
      snp_rcv_q  <= '0;
    end else begin
      snp_open_q <= open_set | (snp_open_q & ~(delivered | unknown_clear));
      snp_rcv_q  <= rcv_set | (snp_rcv_q & ~delivered);
    end
  end

  assign home_lsm_idle = (snp_open_q == '0);

endmodule
