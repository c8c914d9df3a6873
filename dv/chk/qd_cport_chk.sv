// Checker for qd_cport

`define QD_CPORT_OUT2(NAME, VALID, READY, PAYLOAD) \
  NAME``_lanes_a : assert property (@(posedge clk) disable iff (!rst_n) VALID[1] |-> VALID[0]); \
  NAME``_hold_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[0] && !READY |=> VALID[0] && $stable(PAYLOAD[0])); \
  NAME``_hold1_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[1] && !READY |=> VALID[1] && $stable(PAYLOAD[1]));

`define QD_CPORT_IN2(NAME, VALID, READY, PAYLOAD) \
  NAME``_lanes_a : assert property (@(posedge clk) disable iff (!rst_n) VALID[1] |-> VALID[0]); \
  NAME``_hold_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[0] && !READY |=> VALID[0] && $stable(PAYLOAD[0])); \
  NAME``_hold1_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID[1] && !READY |=> VALID[1] && $stable(PAYLOAD[1]));

module qd_cport_chk
  import qd_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  role,
    input logic      [       1:0]                rq_req_valid,
    input logic                                  rq_req_ready,
    input qd_creq_t  [       1:0]                rq_req,
    input logic                                  rq_snp_valid,
    input logic                                  rq_snp_ready,
    input qd_csnp_t                              rq_snp,
    input logic      [       1:0]                rq_cmp_valid,
    input logic                                  rq_cmp_ready,
    input qd_crsp_t  [       1:0]                rq_cmp,
    input logic      [       1:0]                rq_srsp_valid,
    input logic                                  rq_srsp_ready,
    input qd_crsp_t  [       1:0]                rq_srsp,
    input logic      [       1:0]                rq_rdat_valid,
    input logic                                  rq_rdat_ready,
    input qd_cdat_t  [       1:0]                rq_rdat,
    input logic      [       1:0]                rq_sdat_valid,
    input logic                                  rq_sdat_ready,
    input qd_cdat_t  [       1:0]                rq_sdat,
    input logic      [       1:0]                mc_req_valid,
    input logic                                  mc_req_ready,
    input qd_creq_t  [       1:0]                mc_req,
    input logic                                  mc_snp_valid,
    input logic                                  mc_snp_ready,
    input qd_csnp_t                              mc_snp,
    input logic      [       1:0]                mc_cmp_valid,
    input logic                                  mc_cmp_ready,
    input qd_crsp_t  [       1:0]                mc_cmp,
    input logic      [       1:0]                mc_srsp_valid,
    input logic                                  mc_srsp_ready,
    input qd_crsp_t  [       1:0]                mc_srsp,
    input logic      [       1:0]                mc_rdat_valid,
    input logic                                  mc_rdat_ready,
    input qd_cdat_t  [       1:0]                mc_rdat,
    input logic      [       1:0]                mc_rdat_pass,
    input logic      [       1:0]                mc_sdat_valid,
    input logic                                  mc_sdat_ready,
    input qd_cdat_t  [       1:0]                mc_sdat,
    input logic      [C_SRCS-1:0][FIT_VIEWS-1:0] cp_pk_valid,
    input qd_txfit_t [C_SRCS-1:0][FIT_VIEWS-1:0] cp_pk_fit,
    input qd_txmsg_t [C_SRCS-1:0][          1:0] cp_pk_msg,
    input logic      [C_SRCS-1:0][          1:0] pk_cp_pop,
    input logic      [ POOLS-1:0][          1:0] up_rx_valid,
    input qd_rxent_t [ POOLS-1:0][          1:0] up_rx_ent,
    input logic      [ POOLS-1:0][          1:0] up_rx_commit,
    input logic      [ POOLS-1:0][          1:0] cp_crd_free,
    input logic      [ POOLS-1:0][    CRD_W-1:0] cp_crd_avail,
    input logic                                  cp_lsm_overflow,
    input logic                                  lsm_cp_link_reset,

    // Host tables
    input logic [C_IDS-1:0] host_out,
    input logic [C_IDS-1:0] host_rcv,
    input logic [C_IDS-1:0] host_read,
    input logic [C_IDS-1:0] host_cmp_pend,
    input logic [C_IDS-1:0] host_rdat_pend,
    input logic [S_IDS-1:0] host_snp_open,
    input logic [S_IDS-1:0] host_snp_stale,

    // Home tables
    input logic [                                C_IDS-1:0] home_mcout,
    input logic [                                C_IDS-1:0] home_stale,
    input logic [$clog2(qd_cport_pkg::TX_HEAD_DEPTH+1)-1:0] rsp_queue_count,
    input logic [                                      1:0] rsp_push,
    input logic [                                      1:0] rsp_late_refuse,
    input logic [$clog2(qd_cport_pkg::TX_LINE_DEPTH+1)-1:0] dat_queue_count,
    input logic [                                      1:0] dat_push,
    input logic [                                      1:0] dat_check,
    input logic [                                      1:0] dat_late_refuse,
    input logic [                                      1:0] dat_pass,
    input logic [                                      1:0] dat_late_patch,
    input logic [                                CRD_W-1:0] home_old_req,
    input logic [                                CRD_W-1:0] home_old_wd,
    input logic [                                CRD_W-1:0] home_old_wreq,
    input logic [                                CRD_W-1:0] home_wreq_held,
    input logic [                                      1:0] home_wd_issue_pop,
    input logic [                                      1:0] home_wd_orphan_pop,
    input logic [                                CRD_W-1:0] home_req_free,
    input logic [                                CRD_W-1:0] home_wd_free,
    input logic [                                S_IDS-1:0] home_snp_open,
    input logic [                                S_IDS-1:0] home_snp_rcv,
    input logic [                                S_IDS-1:0] home_unknown_pend,

    // Recovery events
    input logic host_snp_held,
    input logic host_snp_old_taken,
    input logic host_answer_dropped,
    input logic home_req_held,
    input logic home_req_dropped,
    input logic home_line_dropped,
    input logic home_old_issued,
    input logic home_cmp_dropped,
    input logic home_id_pair,
    input logic host_snp_reuse
);

  // A test that overflows a queue on purpose runs with +qd_cport_overflow_ok
  logic                          overflow_ok;
  logic                          armed;
  logic                          host;
  logic                          home;
  logic                          rsp_queue_held;
  logic                          dat_queue_held;
  logic                          link_reset_late;
  logic        [C_SRCS-1:0][1:0] pop_live;
  logic        [C_SRCS-1:0][1:0] head_valid;
  int unsigned                   rsp_popped;
  int unsigned                   dat_popped;
  logic                          rsp_refused_head;
  logic                          dat_refused_head;

  initial overflow_ok = $test$plusargs("qd_cport_overflow_ok");

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  assign host = (role == ROLE_HOST);
  assign home = (role == ROLE_HOME);

  // Nothing is taken or offered in reset
  reset_ready_a :
  assert property (@(posedge clk) armed && !rst_n |->
      !rq_req_ready && !rq_srsp_ready && !rq_sdat_ready && !mc_snp_ready && !mc_cmp_ready &&
      !mc_rdat_ready);

  reset_valid_a :
  assert property (@(posedge clk) armed && !rst_n |->
      !rq_snp_valid && rq_cmp_valid == '0 && rq_rdat_valid == '0 && mc_req_valid == '0 &&
      mc_srsp_valid == '0 && mc_sdat_valid == '0 && cp_pk_valid == '0);

  // Ports of the other role are idle
  host_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) home |->
      !rq_req_ready && !rq_srsp_ready && !rq_sdat_ready && !rq_snp_valid &&
      rq_cmp_valid == '0 && rq_rdat_valid == '0);

  home_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) host |->
      !mc_snp_ready && !mc_cmp_ready && !mc_rdat_ready && mc_req_valid == '0 &&
      mc_srsp_valid == '0 && mc_sdat_valid == '0);

  // Handshakes the adapter drives
  `QD_CPORT_OUT2(rq_cmp, rq_cmp_valid, rq_cmp_ready, rq_cmp)
  `QD_CPORT_OUT2(rq_rdat, rq_rdat_valid, rq_rdat_ready, rq_rdat)
  `QD_CPORT_OUT2(mc_req, mc_req_valid, mc_req_ready, mc_req)
  `QD_CPORT_OUT2(mc_srsp, mc_srsp_valid, mc_srsp_ready, mc_srsp)
  `QD_CPORT_OUT2(mc_sdat, mc_sdat_valid, mc_sdat_ready, mc_sdat)

  rq_snp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) rq_snp_valid && !rq_snp_ready |=> rq_snp_valid && $stable(
      rq_snp
  ));

  // Handshakes the agents drive
  `QD_CPORT_IN2(rq_req, rq_req_valid, rq_req_ready, rq_req)
  `QD_CPORT_IN2(rq_srsp, rq_srsp_valid, rq_srsp_ready, rq_srsp)
  `QD_CPORT_IN2(rq_sdat, rq_sdat_valid, rq_sdat_ready, rq_sdat)
  `QD_CPORT_IN2(mc_cmp, mc_cmp_valid, mc_cmp_ready, mc_cmp)
  // The tag checker withdraws a read line that it showed straight from mc_rdat and that was not taken, and shows
  // it again once its result is known, so read data keeps only the lane rule
  mc_rdat_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) mc_rdat_valid[1] |-> mc_rdat_valid[0]);

  mc_snp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) mc_snp_valid && !mc_snp_ready |=> mc_snp_valid && $stable(
      mc_snp
  ));

  // Follow the packer's heads: behind a pop of n lanes they are entries n and n + 1. A pop after a link reset
  // takes nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_late <= 1'b0;
    end else begin
      link_reset_late <= lsm_cp_link_reset;
    end
  end

  assign rsp_queue_held = rsp_queue_count != '0;
  assign dat_queue_held = dat_queue_count != '0;

  for (genvar src = 0; src < C_SRCS; src++) begin : g_src
    assign pop_live[src] = link_reset_late ? 2'b00 : pk_cp_pop[src];
    assign head_valid[src] = pop_live[src][1] ? cp_pk_valid[src][3:2] :
        pop_live[src][0] ? cp_pk_valid[src][2:1] : cp_pk_valid[src][1:0];

    pop_lanes_a :
    assert property (@(posedge clk) disable iff (!rst_n) pk_cp_pop[src][1] |-> pk_cp_pop[src][0]);

    // A pop takes heads shown in the cycle before, and a head not taken stays
    pop_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) !lsm_cp_link_reset ##1 1'b1 |-> (pk_cp_pop[src] & ~$past(
        head_valid[src]
    )) == '0);

    // The data queue writes the tag checker's outcome into a line pushed in the cycle before, so its payload
    // settles a cycle after it is first shown, before the packer reads it
    head_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cp_pk_valid[src][0] && pop_live[src] == '0 && !lsm_cp_link_reset &&
        (src != SRC_C_DAT || dat_late_patch == '0) |=>
        cp_pk_valid[src][0] && cp_pk_fit[src][0] == $past(
        cp_pk_fit[src][0]
    ) && cp_pk_msg[src][0] == $past(
        cp_pk_msg[src][0]
    ));

    // The fit fields agree with the payload of the same entry
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      pk_fit_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          cp_pk_valid[src][lane] |->
          cp_pk_fit[src][lane].line == cp_pk_msg[src][lane].line &&
          cp_pk_fit[src][lane].ext == cp_pk_msg[src][lane].ext);
    end
  end

  // Requests and snoops are never refused, so the shown entries are the oldest ones
  for (genvar view = 1; view < FIT_VIEWS; view++) begin : g_view
    req_views_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cp_pk_valid[SRC_C_REQ][view] |-> cp_pk_valid[SRC_C_REQ][view-1]);

    snp_views_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cp_pk_valid[SRC_C_SNP][view] |-> cp_pk_valid[SRC_C_SNP][view-1]);
  end

  // Find a refused entry at the place behind the pop, which the queue drops there
  assign rsp_popped = 32'(pop_live[SRC_C_RSP][0]) + 32'(pop_live[SRC_C_RSP][1]);
  assign dat_popped = 32'(pop_live[SRC_C_DAT][0]) + 32'(pop_live[SRC_C_DAT][1]);
  assign rsp_refused_head = 32'(rsp_queue_count) > rsp_popped && !cp_pk_valid[SRC_C_RSP][rsp_popped[1:0]];
  assign dat_refused_head = 32'(dat_queue_count) > dat_popped && !cp_pk_valid[SRC_C_DAT][dat_popped[1:0]];

  // A message taken into an empty transmit queue is at its head in the next cycle
  req_fast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_req_valid[0] && rq_req_ready && !cp_pk_valid[SRC_C_REQ][0] && !lsm_cp_link_reset |=>
      cp_pk_valid[SRC_C_REQ][0] && cp_pk_msg[SRC_C_REQ][0].head[15:8] == $past(
      rq_req[0].id
  ));

  snp_fast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_snp_valid && mc_snp_ready && !cp_pk_valid[SRC_C_SNP][0] && !lsm_cp_link_reset |=>
      cp_pk_valid[SRC_C_SNP][0]);

  // A completion or read line taken into an empty queue is shown in the next cycle unless it is stale
  cmp_fast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_cmp_valid[0] && mc_cmp_ready && !home_stale[mc_cmp[0].id] &&
      !rsp_queue_held && !lsm_cp_link_reset |=> cp_pk_valid[SRC_C_RSP][0]);

  // Stale completions and read lines that the tag checker refused are refused a cycle after their push, in the
  // cycle they would first be shown, and are never shown
  for (genvar lane = 0; lane < 2; lane++) begin : g_rsp_stale
    rsp_stale_hidden_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_late_refuse[lane] && $past(rsp_push[lane] && !lsm_cp_link_reset && rsp_queue_count == '0) |->
        !cp_pk_valid[SRC_C_RSP][lane]);

    dat_stale_hidden_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dat_late_refuse[lane] || (!dat_pass[lane] && $past(dat_check[lane]))) &&
        $past(dat_push[lane] && !lsm_cp_link_reset && dat_queue_count == '0) |->
        !cp_pk_valid[SRC_C_DAT][lane]);
  end

  rdat_fast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_rdat_valid[0] && mc_rdat_ready && !home_stale[mc_rdat[0].id] &&
      !dat_queue_held && !lsm_cp_link_reset |=> cp_pk_valid[SRC_C_DAT][0] || !mc_rdat_pass[0]);

  // Receive pushes and credits
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    push_lanes_a :
    assert property (@(posedge clk) disable iff (!rst_n) up_rx_valid[pool][1] |-> up_rx_valid[pool][0]);

    free_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) cp_crd_free[pool] != 2'd3);

    avail_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) cp_crd_avail[pool] <= pool_entries(qd_pool_e'(pool), role));
  end

  overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_lsm_overflow || overflow_ok);

  // Host: completions belong to outstanding requests and are counted once
  host_rcv_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) (host_rcv & ~host_out) == '0);

  host_pend_out_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((host_cmp_pend | host_rdat_pend) & (~host_out | host_rcv)) == '0);

  host_pend_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (host_cmp_pend & host_read) == '0 && (host_rdat_pend & ~host_read) == '0);

  // A completion is counted when its entry commits, a cycle after it was written
  for (genvar lane = 0; lane < 2; lane++) begin : g_host_lane
    logic [CID_W-1:0] rsp_id_q;
    logic [CID_W-1:0] dat_id_q;

    always_ff @(posedge clk) begin
      rsp_id_q <= up_rx_ent[POOL_C_RSP][lane].head[15:8];
      dat_id_q <= up_rx_ent[POOL_C_DAT][lane].head[15:8];
    end

    host_rsp_push_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        host && !overflow_ok && up_rx_commit[POOL_C_RSP][lane] |->
        host_out[rsp_id_q] && !host_rcv[rsp_id_q]);

    host_dat_push_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        host && !overflow_ok && up_rx_commit[POOL_C_DAT][lane] |->
        host_out[dat_id_q] && !host_rcv[dat_id_q]);

    host_req_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_req_valid[lane] && rq_req_ready |-> !host_out[rq_req[lane].id]);

    host_srsp_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_srsp_valid[lane] && rq_srsp_ready |->
        host_snp_open[rq_srsp[lane].id[SID_W-1:0]] || host_snp_stale[rq_srsp[lane].id[SID_W-1:0]]);

    host_sdat_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_sdat_valid[lane] && rq_sdat_ready |->
        host_snp_open[rq_sdat[lane].id[SID_W-1:0]] || host_snp_stale[rq_sdat[lane].id[SID_W-1:0]]);
  end

  host_snp_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) (host_snp_open & host_snp_stale) == '0);

  host_snp_fresh_a :
  assert property (@(posedge clk) disable iff (!rst_n) rq_snp_valid |-> !host_snp_stale[rq_snp.id]);

  host_snp_deliver_a :
  assert property (@(posedge clk) disable iff (!rst_n) rq_snp_valid |-> !host_snp_open[rq_snp.id]);

  // Home: one request per identifier at the memory controller
  home_mc_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) (home_mcout & home_stale) == '0);

  home_old_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_old_req <= CRD_W'(256) - home_req_free && home_old_wd <= CRD_W'(256) - home_wd_free &&
      home_old_wreq <= home_old_req && home_wreq_held <= CRD_W'(256) - home_req_free);

  home_orphan_a :
  assert property (@(posedge clk) disable iff (!rst_n) home_wd_issue_pop == '0 || home_wd_orphan_pop == '0);

  for (genvar lane = 0; lane < 2; lane++) begin : g_home_lane
    home_issue_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        mc_req_valid[lane] && mc_req_ready |->
        !home_mcout[mc_req[lane].id] && !home_stale[mc_req[lane].id]);

    home_cmp_known_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        mc_cmp_valid[lane] && mc_cmp_ready |->
        home_mcout[mc_cmp[lane].id] || home_stale[mc_cmp[lane].id]);

    home_rdat_known_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        mc_rdat_valid[lane] && mc_rdat_ready |->
        home_mcout[mc_rdat[lane].id] || home_stale[mc_rdat[lane].id]);
  end

  home_lane_ids_a :
  assert property (@(posedge clk) disable iff (!rst_n) mc_req_valid[1] |-> mc_req[1].id != mc_req[0].id);

  home_snp_rcv_a :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_ok || (home_snp_rcv & ~home_snp_open) == '0);

  home_unknown_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow_ok || (home_unknown_pend & (~home_snp_open | home_snp_rcv)) == '0);

  home_snp_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) mc_snp_valid && mc_snp_ready |-> !home_snp_open[mc_snp.id]);

  // Recovery paths the tests must reach
  host_cmp_error_c :
  cover property (@(posedge clk) disable iff (!rst_n) rq_cmp_valid[0] && rq_cmp_ready && rq_cmp[0].status == ST_ERR);

  host_rdat_error_pair_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      rq_rdat_valid == 2'b11 && rq_rdat_ready && rq_rdat[1].status == ST_ERR);

  host_snp_held_c :
  cover property (@(posedge clk) disable iff (!rst_n) host_snp_held);

  host_snp_old_c :
  cover property (@(posedge clk) disable iff (!rst_n) host_snp_old_taken);

  host_answer_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) host_answer_dropped);

  home_unknown_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      mc_srsp_valid[0] && mc_srsp_ready && mc_srsp[0].status == ST_UNKNOWN);

  home_req_held_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_req_held);

  home_req_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_req_dropped);

  home_line_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_line_dropped);

  home_old_issued_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_old_issued);

  // A stale completion or read line reaches the place behind a pop of one and of two lanes
  for (genvar popped = 1; popped < 3; popped++) begin : g_drop_behind
    rsp_stale_behind_pop_c :
    cover property (@(posedge clk) disable iff (!rst_n) rsp_refused_head && rsp_popped == popped);

    dat_stale_behind_pop_c :
    cover property (@(posedge clk) disable iff (!rst_n) dat_refused_head && dat_popped == popped);
  end

  home_id_pair_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_id_pair);

  host_snp_reuse_c :
  cover property (@(posedge clk) disable iff (!rst_n) host_snp_reuse);

  home_cmp_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) home_cmp_dropped);

endmodule

`undef QD_CPORT_OUT2
`undef QD_CPORT_IN2

bind qd_cport qd_cport_chk u_qd_cport_chk (
    .clk(clk),
    .rst_n(rst_n),
    .role(role),
    .rq_req_valid(rq_req_valid),
    .rq_req_ready(rq_req_ready),
    .rq_req(rq_req),
    .rq_snp_valid(rq_snp_valid),
    .rq_snp_ready(rq_snp_ready),
    .rq_snp(rq_snp),
    .rq_cmp_valid(rq_cmp_valid),
    .rq_cmp_ready(rq_cmp_ready),
    .rq_cmp(rq_cmp),
    .rq_srsp_valid(rq_srsp_valid),
    .rq_srsp_ready(rq_srsp_ready),
    .rq_srsp(rq_srsp),
    .rq_rdat_valid(rq_rdat_valid),
    .rq_rdat_ready(rq_rdat_ready),
    .rq_rdat(rq_rdat),
    .rq_sdat_valid(rq_sdat_valid),
    .rq_sdat_ready(rq_sdat_ready),
    .rq_sdat(rq_sdat),
    .mc_req_valid(mc_req_valid),
    .mc_req_ready(mc_req_ready),
    .mc_req(mc_req),
    .mc_snp_valid(mc_snp_valid),
    .mc_snp_ready(mc_snp_ready),
    .mc_snp(mc_snp),
    .mc_cmp_valid(mc_cmp_valid),
    .mc_cmp_ready(mc_cmp_ready),
    .mc_cmp(mc_cmp),
    .mc_srsp_valid(mc_srsp_valid),
    .mc_srsp_ready(mc_srsp_ready),
    .mc_srsp(mc_srsp),
    .mc_rdat_valid(mc_rdat_valid),
    .mc_rdat_ready(mc_rdat_ready),
    .mc_rdat(mc_rdat),
    .mc_rdat_pass(mc_rdat_pass),
    .mc_sdat_valid(mc_sdat_valid),
    .mc_sdat_ready(mc_sdat_ready),
    .mc_sdat(mc_sdat),
    .cp_pk_valid(cp_pk_valid),
    .cp_pk_fit(cp_pk_fit),
    .cp_pk_msg(cp_pk_msg),
    .pk_cp_pop(pk_cp_pop),
    .up_rx_valid(up_rx_valid),
    .up_rx_ent(up_rx_ent),
    .up_rx_commit(up_rx_commit),
    .cp_crd_free(cp_crd_free),
    .cp_crd_avail(cp_crd_avail),
    .cp_lsm_overflow(cp_lsm_overflow),
    .lsm_cp_link_reset(lsm_cp_link_reset),
    // Show the tables with the late clears of delivered messages applied
    .host_out(u_host.out_q & ~u_host.rcv_clear),
    .host_rcv(u_host.rcv_q & ~u_host.rcv_clear),
    .host_read(u_host.read_q),
    .host_cmp_pend(u_host.u_cmp_pick.pend_q),
    .host_rdat_pend(u_host.u_rdat_pick.pend_q),
    .host_snp_open(u_host.snp_open_q),
    .host_snp_stale(u_host.snp_stale_q),
    .home_mcout(u_home.mcout_q),
    .home_stale(u_home.stale_q),
    .rsp_queue_count(u_txq_rsp.count),
    .rsp_push(txq_rsp_in_valid & {2{txq_rsp_ready}}),
    .rsp_late_refuse(txq_rsp_late_refuse),
    .dat_queue_count(u_txq_dat.count),
    .dat_push(txq_dat_in_valid & {2{txq_dat_ready}}),
    .dat_check(txq_dat_in_check),
    .dat_late_refuse(txq_dat_late_refuse),
    .dat_pass(txq_dat_late_pass),
    .dat_late_patch(txq_dat_late_patch_valid),
    .home_old_req(u_home.old_req_q),
    .home_old_wd(u_home.old_wd_q),
    .home_old_wreq(u_home.old_wreq_q),
    .home_wreq_held(u_home.wreq_held_q),
    .home_wd_issue_pop(u_home.wd_issue_pop),
    .home_wd_orphan_pop(u_home.wd_orphan_pop),
    .home_req_free(home_req_free),
    .home_wd_free(home_wd_free),
    .home_snp_open(u_home.snp_open_q & ~u_home.delivered),
    .home_snp_rcv(u_home.snp_rcv_q & ~u_home.delivered),
    .home_unknown_pend(u_home.u_unknown_pick.pend_q),
    .host_snp_held(u_host.rxq_host_snp_valid && u_host.snp_stale_q[u_host.snp_head_id]),
    .host_snp_old_taken(u_host.snp_take && u_host.snp_old_q),
    .host_answer_dropped((u_host.srsp_take & ~u_host.srsp_keep) != '0 || (u_host.sdat_take & ~u_host.sdat_keep) != '0),
    .home_req_held(u_home.rxq_home_req_valid[0] && u_home.req_stale[0]),
    .home_req_dropped(u_home.req_drop),
    .home_line_dropped(u_home.wd_orphan_pop[0]),
    .home_old_issued(u_home.issue_old != '0),
    .home_cmp_dropped((u_home.cmp_take & u_home.cmp_stale) != '0 || (u_home.rdat_take & u_home.rdat_stale) != '0),
    .home_id_pair(u_home.rxq_home_req_valid == 2'b11 && u_home.req_id[0] == u_home.req_id[1]),
    .host_snp_reuse   (u_host.snp_take && u_host.snp_old_q && u_host.rxq_host_snp_valid &&
                       u_host.snp_head_id == u_host.snp_out_id)
);
