// Checker for qd_tagc

module qd_tagc_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [            1:0]                  tx_tc_look_valid,
    input logic                                          tc_tx_look_ready,
    input qd_tlook_t  [            1:0]                  tx_tc_look,
    input logic       [            1:0]                  tc_tx_acc_valid,
    input logic       [            1:0][   TICKET_W-1:0] tc_tx_acc,
    input logic       [            1:0]                  tc_tx_done_valid,
    input qd_tdone_t  [            1:0]                  tc_tx_done,
    input logic                                          flt_tc_rop_valid,
    input logic                                          tc_flt_rop_busy,
    input qd_tc_evt_t                                    tc_flt_evt,
    input logic                                          tl_req_valid,
    input logic                                          tl_req_ready,
    input logic                                          tl_req_write,
    input logic       [     ADDR_W-1:0]                  tl_req_addr,
    input logic       [     LINE_W-1:0]                  tl_req_data,
    input logic                                          tl_rdata_ready,
    input logic                                          tl_wrsp_valid,
    input logic                                          tl_wrsp_ready,
    input logic       [   TC_MSHRS-1:0]                  mshr_valid,
    input logic       [   TC_MSHRS-1:0][TLINE_NUM_W-1:0] mshr_tline,
    input logic       [   TC_MSHRS-1:0][      WAY_W-1:0] mshr_way,
    input logic                                          mshr_any_free,
    input logic       [     MSHR_W-1:0]                  mshr_free_index,
    input logic       [   TC_MSHRS-1:0]                  mshr_free_hot,
    input logic       [            1:0]                  head_valid,
    input qd_tlook_t  [            1:0]                  head_look,
    input logic                                          head_same,
    input logic                                          copy_valid,
    input logic       [TLINE_NUM_W-1:0]                  copy_tline,
    input logic       [            1:0]                  answer_valid,
    input logic       [            1:0]                  answer_taken,
    input logic       [            1:0]                  again_valid,
    input qd_tc_park_t [           1:0]                  again_look,
    input logic       [            1:0][     BANK_W-1:0] again_bank
);

  localparam int unsigned WRITES = 8;

  // Miss buffers that hold a tag line
  function automatic logic [TC_MSHRS-1:0] held_line(logic [TLINE_NUM_W-1:0] tline);
    for (int m = 0; m < TC_MSHRS; m++) held_line[m] = mshr_tline[m] == tline;
  endfunction
  localparam int unsigned WRITE_PTR_W = $clog2(WRITES);

  logic armed;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  localparam int unsigned ANSWER_BOUND = 14;

  // Follow the outstanding tickets, stores and accepted lookups
  logic [TAG_TICKETS-1:0] open_q;
  logic [TAG_TICKETS-1:0] store_q;
  logic [TAG_TICKETS-1:0] accepted_q;
  logic [            1:0] look_taken;

  assign look_taken = tc_tx_look_ready ? tx_tc_look_valid : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      store_q    <= '0;
      accepted_q <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (tc_tx_acc_valid[l]) accepted_q[tc_tx_acc[l]] <= 1'b1;
      end
      for (int l = 0; l < 2; l++) begin
        if (tc_tx_done_valid[l]) begin
          open_q[tc_tx_done[l].ticket]     <= 1'b0;
          accepted_q[tc_tx_done[l].ticket] <= 1'b0;
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (look_taken[l]) begin
          open_q[tx_tc_look[l].ticket]  <= 1'b1;
          store_q[tx_tc_look[l].ticket] <= tx_tc_look[l].store;
        end
      end
    end
  end

  // Follow the writes that wait for their response
  logic [     WRITES-1:0][ADDR_W-1:0] write_addr_q;
  logic [WRITE_PTR_W-1:0]             write_head_q;
  logic [WRITE_PTR_W-1:0]             write_tail_q;
  logic [  WRITE_PTR_W:0]             write_count_q;
  logic                               write_taken;
  logic                               read_taken;
  logic                               read_hazard;

  assign write_taken = tl_req_valid && tl_req_ready && tl_req_write;
  assign read_taken  = tl_req_valid && tl_req_ready && !tl_req_write;

  always_comb begin
    read_hazard = 1'b0;
    for (int w = 0; w < WRITES; w++) begin
      logic [WRITE_PTR_W-1:0] offset;
      offset = WRITE_PTR_W'(w) - write_head_q;
      if ({1'b0, offset} < write_count_q && write_addr_q[w] == tl_req_addr) read_hazard = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
    end else begin
      if (write_taken) begin
        write_addr_q[write_tail_q] <= tl_req_addr;
        write_tail_q               <= write_tail_q + 1'b1;
      end
      if (tl_wrsp_valid) write_head_q <= write_head_q + 1'b1;
      write_count_q <= write_count_q + (WRITE_PTR_W + 1)'(write_taken) -
          (WRITE_PTR_W + 1)'(tl_wrsp_valid);
    end
  end

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |-> !tc_tx_look_ready && !tl_req_valid &&
      tc_tx_done_valid == '0);

  // Lookups
  a_look_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tc_look_valid[1] |-> tx_tc_look_valid[0]);

  a_ticket_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_taken[0] |-> !open_q[tx_tc_look[0].ticket] &&
      !(look_taken[1] && (open_q[tx_tc_look[1].ticket] ||
      tx_tc_look[1].ticket == tx_tc_look[0].ticket)));

  // Results
  a_result_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) tc_tx_done_valid[1] |-> tc_tx_done_valid[0]);

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_tx_done_valid[0] |-> open_q[tc_tx_done[0].ticket] && !(tc_tx_done_valid[1] &&
      (!open_q[tc_tx_done[1].ticket] || tc_tx_done[1].ticket == tc_tx_done[0].ticket)));

  // Acceptance: once for an open check or fetch, never in the cycle of its result
  a_accept_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) tc_tx_acc_valid[1] |-> tc_tx_acc_valid[0]);

  for (genvar l = 0; l < 2; l++) begin : g_accept
    a_accept_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        tc_tx_acc_valid[l] |-> open_q[tc_tx_acc[l]] && !store_q[tc_tx_acc[l]] &&
        !accepted_q[tc_tx_acc[l]]);

    a_accept_before_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        tc_tx_acc_valid[l] |-> !(tc_tx_done_valid[0] && tc_tx_done[0].ticket == tc_tx_acc[l]) &&
        !(tc_tx_done_valid[1] && tc_tx_done[1].ticket == tc_tx_acc[l]));

    // An answer register takes a result lane within the bound of the design
    a_answer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) answer_valid[l] && !$past(
        answer_valid[l] && !answer_taken[l]
    ) |-> ##[0:ANSWER_BOUND] answer_taken[l]);
  end

  // The bank copies of the pick registers agree with their park fields
  for (genvar s = 0; s < 2; s++) begin : g_again
    a_again_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        again_valid[s] |-> again_bank[s] == again_look[s].tline[BANK_W-1:0]);
  end

  a_accept_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_tx_acc_valid[1] |-> tc_tx_acc[1] != tc_tx_acc[0]);

  // A line with a fill outstanding is never evicted, flushed or written back
  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> !(|(mshr_valid & held_line(
      copy_tline
  ))));

  a_store_result_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_tx_done_valid[0] && store_q[tc_tx_done[0].ticket] |-> tc_tx_done[0].atag == '0);

  // Tag-line port
  a_tl_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tl_rdata_ready && tl_wrsp_ready);

  a_tl_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_req_valid && !tl_req_ready |=> tl_req_valid && $stable(
      tl_req_write
  ) && $stable(
      tl_req_addr
  ) && $stable(
      tl_req_data
  ));

  a_tl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tl_req_valid |-> tl_req_addr[5:0] == '0);

  a_tl_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_req_valid && !tl_req_write |-> tl_req_data == '0);

  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !read_hazard);

  a_write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tl_wrsp_valid |-> write_count_q != '0);

  // Miss buffers hold distinct lines and distinct ways
  for (genvar m = 0; m < TC_MSHRS; m++) begin : g_mshr
    for (genvar n = m + 1; n < TC_MSHRS; n++) begin : g_other
      a_mshr_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          mshr_valid[m] && mshr_valid[n] |-> mshr_tline[m] != mshr_tline[n] &&
          !(mshr_tline[m][SET_W-1:0] == mshr_tline[n][SET_W-1:0] && mshr_way[m] == mshr_way[n]));
    end
  end

  // The first free miss buffer, kept in flops, is the lowest without a line
  a_mshr_free_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_free_hot == (~mshr_valid & (mshr_valid + TC_MSHRS'(1))) &&
      mshr_any_free == (mshr_valid != '1) &&
      (!mshr_any_free || mshr_free_hot == (TC_MSHRS'(1) << mshr_free_index)));

  // The queued mark of the second head tells whether both heads name one tag line
  a_head_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[1] |-> head_same == (head_look[1].tline == head_look[0].tline));

  // Range operations
  a_rop_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flt_tc_rop_valid |-> !tc_flt_rop_busy);

  a_range_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tc_flt_evt.range_done |-> $past(
      tc_flt_rop_busy
  ));

endmodule

// The checks see the cache's own side of the role gates, which hold the tag-line port idle on the host
bind qd_tagc qd_tagc_chk u_qd_tagc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tx_tc_look_valid(tx_tc_look_valid),
    .tc_tx_look_ready(tc_tx_look_ready),
    .tx_tc_look      (tx_tc_look),
    .tc_tx_acc_valid (tc_tx_acc_valid),
    .tc_tx_acc       (tc_tx_acc),
    .tc_tx_done_valid(tc_tx_done_valid),
    .tc_tx_done      (tc_tx_done),
    .flt_tc_rop_valid(rop_valid),
    .tc_flt_rop_busy (tc_flt_rop_busy),
    .tc_flt_evt      (tc_flt_evt),
    .tl_req_valid    (wb_req_valid),
    .tl_req_ready    (tl_req_ready && home),
    .tl_req_write    (tl_req_write),
    .tl_req_addr     (tl_req_addr),
    .tl_req_data     (tl_req_data),
    .tl_rdata_ready  (wb_rdata_ready),
    .tl_wrsp_valid   (tl_wrsp_valid && home),
    .tl_wrsp_ready   (wb_wrsp_ready),
    .mshr_valid      (u_mshr.valid_q),
    .mshr_tline      (u_mshr.tline_q),
    .mshr_way        (u_mshr.way_q),
    .mshr_any_free   (u_mshr.any_free_q),
    .mshr_free_index (u_mshr.free_index_q),
    .mshr_free_hot   (u_mshr.free_hot_q),
    .head_valid      (in_valid),
    .head_look       (in_look),
    .head_same       (in_same),
    .copy_valid      (copy.valid),
    .copy_tline      (copy.tline),
    .answer_valid    (answer_valid),
    .answer_taken    (answer_taken),
    .again_valid     (again_valid),
    .again_look      (again_look),
    .again_bank      (again_bank)
);
