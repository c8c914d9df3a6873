// Corner case cover points

module qd_cov_points
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    // Replay
    input logic       [      SEQ_W-1:0]                  rp_used,
    input logic       [      SEQ_W-1:0]                  rp_next,
    input logic       [      SEQ_W-1:0]                  rp_ack_start,
    input logic                                          rp_nak_taken,
    input logic                                          rp_crc_err,
    // Link state and credits
    input qd_lstate_e                                    ls_state,
    input logic                                          ls_width_x8,
    input logic       [      POOLS-1:0][        CRD_W:0] crd_credit,
    input logic       [      POOLS-1:0][      CRD_W-1:0] crd_limit,
    // Tag cache
    input qd_tc_end_t [            1:0]                  tc_end,
    input logic       [   TC_MSHRS-1:0]                  tc_mshr_valid,
    input logic       [   TC_MSHRS-1:0][TLINE_NUM_W-1:0] tc_mshr_tline,
    input logic       [   TC_MSHRS-1:0]                  tc_wb_holds,
    // Tag checker
    input logic       [            1:0]                  tx_done_valid,
    input logic       [            1:0]                  tx_done_read,
    input logic       [            1:0][      RES_W-1:0] tx_done_res,
    input logic       [            1:0][TRK_ENTRIES-1:0] tx_done_write,
    input logic       [TRK_ENTRIES-1:0]                  tx_valid,
    input logic       [TRK_ENTRIES-1:0]                  tx_wait,
    input logic       [TRK_ENTRIES-1:0][TRK_ENTRY_W-1:0] tx_pred
);

  // Replay buffer full when a flit arrives corrupted
  logic rp_full;

  assign rp_full = rp_used == SEQ_W'(RPLY_FLITS);

  full_buffer_corrupt_c :
  cover property (@(posedge clk) disable iff (!rst_n) rp_full && rp_crc_err);

  // NAK whose replay range runs across the sequence wrap
  nak_across_wrap_c :
  cover property (@(posedge clk) disable iff (!rst_n) rp_nak_taken && (rp_ack_start > rp_next));

  // Retrain entered at x8 with credits outstanding
  logic credits_out;

  always_comb begin
    credits_out = 1'b0;
    for (int pool = 0; pool < POOLS; pool++) begin
      if (crd_credit[pool] < {1'b0, crd_limit[pool]}) credits_out = 1'b1;
    end
  end

  retrain_x8_credits_out_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      ls_state == LS_ACTIVE && ls_width_x8 && credits_out ##1 ls_state == LS_RETRAIN);

  // Partial tag store done on a line whose fill waits behind its victim write-back
  logic partial_store_fill_victim;

  always_comb begin
    partial_store_fill_victim = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int mshr = 0; mshr < TC_MSHRS; mshr++) begin
        if (tc_end[lane].valid && tc_end[lane].outcome == OUT_DONE && tc_end[lane].park.store &&
            !(&tc_end[lane].park.gmask) && tc_mshr_valid[mshr] && tc_wb_holds[mshr] &&
            tc_mshr_tline[mshr] == tc_end[lane].park.tline) begin
          partial_store_fill_victim = 1'b1;
        end
      end
    end
  end

  partial_store_fill_victim_c :
  cover property (@(posedge clk) disable iff (!rst_n) partial_store_fill_victim);

  // Sync-mode mismatching write answered while a same-line access waits on it
  logic mismatch_write_waited;

  always_comb begin
    mismatch_write_waited = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
        if (tx_done_valid[lane] && !tx_done_read[lane] && tx_done_res[lane] == RES_MISM &&
            tx_valid[entry] && tx_wait[entry] && tx_done_write[lane][tx_pred[entry]]) begin
          mismatch_write_waited = 1'b1;
        end
      end
    end
  end

  sync_mismatch_write_waited_c :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_write_waited);

endmodule

bind qd_top qd_cov_points u_qd_cov_points (
    .clk           (clk),
    .rst_n         (rst_n),
    .rp_used       (u_rply.used),
    .rp_next       (u_rply.next_q),
    .rp_ack_start  (u_rply.ack_start),
    .rp_nak_taken  (u_rply.nak_taken),
    .rp_crc_err    (u_rply.rx_crc_err_h0 || u_rply.rx_crc_err_h1),
    .ls_state      (u_lsm.state_q),
    .ls_width_x8   (u_lsm.fr_st_width_x8),
    .crd_credit    (u_crd.credit_q),
    .crd_limit     (u_crd.limit),
    .tc_end        (u_tagc.lane_t6),
    .tc_mshr_valid (u_tagc.u_mshr.valid_q),
    .tc_mshr_tline (u_tagc.mshr_tline),
    .tc_wb_holds   (u_tagc.wb_holds),
    .tx_done_valid (u_tagx.u_trk.u_res.result_valid_q),
    .tx_done_read  (u_tagx.u_trk.u_res.result_read_q),
    .tx_done_res   (u_tagx.u_trk.done_res),
    .tx_done_write (u_tagx.u_trk.result_write_q),
    .tx_valid      (u_tagx.u_trk.valid_q),
    .tx_wait       (u_tagx.u_trk.wait_q),
    .tx_pred       (u_tagx.u_trk.pred_q)
);
