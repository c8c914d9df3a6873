// Tag cache miss buffers

module qd_tagc_mshr
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Held ways of the set in each bank's t2
    input  logic      [TC_BANKS-1:0][      SET_W-1:0] held_set,
    output logic      [TC_BANKS-1:0][    TC_WAYS-1:0] held_ways,
    // Miss buffer of each bank's t4 line, and the queries of t5
    input  logic      [TC_BANKS-1:0][      SET_W-1:0] find_set,
    input  logic      [TC_BANKS-1:0][      WAY_W-1:0] find_way,
    output logic      [TC_BANKS-1:0]                  find_hit,
    output logic      [TC_BANKS-1:0][     MSHR_W-1:0] find_mshr,
    input  qd_tc_mq_t [TC_BANKS-1:0]                  mq,
    output qd_tc_ma_t [TC_BANKS-1:0]                  ma,
    // Fill merged in t5
    input  logic                                      fill_done,
    input  logic      [  MSHR_W-1:0]                  fill_done_mshr,
    // Entries for the write-back buffer and the fill register
    output logic      [TC_MSHRS-1:0][TLINE_NUM_W-1:0] entry_tline,
    output logic      [TC_MSHRS-1:0][      WAY_W-1:0] entry_way,
    input  logic      [TC_MSHRS-1:0]                  wb_holds,
    input  logic      [TC_MSHRS-1:0]                  wb_complete,
    // Tag-line read
    output logic                                      read_valid,
    output logic      [  MSHR_W-1:0]                  read_mshr,
    output logic      [TC_MSHRS-1:0]                  read_hot,
    input  logic                                      read_taken,
    // Copy from the write-back buffer
    output logic                                      copy_valid,
    output logic      [  MSHR_W-1:0]                  copy_mshr,
    input  logic                                      copy_taken,
    // Read data arrived
    input  logic                                      rdata_fill,
    input  logic      [  MSHR_W-1:0]                  rdata_mshr,
    output logic                                      free_event
);

  typedef enum logic [1:0] {
    MS_WAIT    = 2'd0,
    MS_SENT    = 2'd1,
    MS_FILLING = 2'd2
  } qd_ms_state_e;

  logic         [TC_MSHRS-1:0]                  valid_q;
  qd_ms_state_e [TC_MSHRS-1:0]                  state_q;
  logic         [TC_MSHRS-1:0][TLINE_NUM_W-1:0] tline_q;
  logic         [TC_MSHRS-1:0][      WAY_W-1:0] way_q;

  assign entry_tline = tline_q;
  assign entry_way   = way_q;

  logic [TC_MSHRS-1:0] entry_wait;

  for (genvar m = 0; m < TC_MSHRS; m++) begin : g_wait
    assign entry_wait[m] = valid_q[m] && state_q[m] == MS_WAIT;
  end

  // Held ways of a set
  always_comb begin
    held_ways = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (valid_q[m] && tline_q[m][SET_W-1:0] == held_set[b]) begin
          held_ways[b][way_q[m]] = 1'b1;
        end
      end
    end
  end

  // Find the entry of each query, and grant one new entry to the lowest bank without one
  logic              any_free;
  logic [MSHR_W-1:0] free_index;
  logic              granted;
  logic [BANK_W-1:0] granted_bank;

  always_comb begin
    any_free   = 1'b0;
    free_index = '0;
    for (int m = TC_MSHRS - 1; m >= 0; m--) begin
      if (!valid_q[m]) begin
        any_free   = 1'b1;
        free_index = MSHR_W'(m);
      end
    end
  end

  always_comb begin
    find_hit  = '0;
    find_mshr = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (valid_q[m] && tline_q[m][SET_W-1:0] == find_set[b] && way_q[m] == find_way[b]) begin
          find_hit[b]  = 1'b1;
          find_mshr[b] = MSHR_W'(m);
        end
      end
    end
  end

  always_comb begin
    ma           = '0;
    granted      = 1'b0;
    granted_bank = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      ma[b].found     = mq[b].need && mq[b].found;
      ma[b].mshr      = mq[b].mshr;
      ma[b].none_free = !any_free;
      if (mq[b].need && !mq[b].found && any_free && !granted) begin
        granted       = 1'b1;
        granted_bank  = BANK_W'(b);
        ma[b].granted = 1'b1;
        ma[b].mshr    = free_index;
      end
    end
  end

  // Requests: a read when the write-back buffer does not hold the line, else a copy once complete
  always_comb begin
    logic below;
    read_valid = 1'b0;
    read_mshr  = '0;
    copy_valid = 1'b0;
    copy_mshr  = '0;
    for (int m = TC_MSHRS - 1; m >= 0; m--) begin
      if (entry_wait[m] && !wb_holds[m]) begin
        read_valid = 1'b1;
        read_mshr  = MSHR_W'(m);
      end
      if (entry_wait[m] && wb_holds[m] && wb_complete[m]) begin
        copy_valid = 1'b1;
        copy_mshr  = MSHR_W'(m);
      end
    end

    // Give the read one-hot as well, which selects its tag line without a decoder
    below = 1'b0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      read_hot[m] = entry_wait[m] && !wb_holds[m] && !below;
      below       = below || (entry_wait[m] && !wb_holds[m]);
    end
  end

  // Free a miss buffer when its fill has merged. Its waiting lookups took their answers in the
  // same cycle, and none of them runs the pipeline again.
  assign free_event = fill_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      state_q <= {TC_MSHRS{MS_WAIT}};
    end else begin
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (read_taken && read_mshr == MSHR_W'(m)) state_q[m] <= MS_SENT;
        if (copy_taken && copy_mshr == MSHR_W'(m)) state_q[m] <= MS_FILLING;
        if (rdata_fill && rdata_mshr == MSHR_W'(m)) state_q[m] <= MS_FILLING;
        if (fill_done && fill_done_mshr == MSHR_W'(m)) valid_q[m] <= 1'b0;
      end
      if (granted) begin
        valid_q[free_index] <= 1'b1;
        state_q[free_index] <= MS_WAIT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (granted) begin
      tline_q[free_index] <= mq[granted_bank].tline;
      way_q[free_index]   <= mq[granted_bank].way;
    end
  end

endmodule
