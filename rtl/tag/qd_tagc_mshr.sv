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

  // Find the entry of each query, and grant one new entry to the lowest bank without one. The first
  // free entry is kept in flops, loaded from the next valid bits, because its search over the valid
  // flops stood before the answers of t5 and the writes of the granted entry.
  logic                granted;
  logic [TC_BANKS-1:0] granted_hot;
  logic                any_free_q;
  logic [  MSHR_W-1:0] free_index_q;
  logic [TC_MSHRS-1:0] free_hot_q;
  logic [TC_MSHRS-1:0] valid_d;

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
    ma          = '0;
    granted     = 1'b0;
    granted_hot = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      ma[b].found     = mq[b].need && mq[b].found;
      ma[b].mshr      = mq[b].mshr;
      ma[b].none_free = !any_free_q;
      if (mq[b].need && !mq[b].found && any_free_q && !granted) begin
        granted        = 1'b1;
        granted_hot[b] = 1'b1;
        ma[b].granted  = 1'b1;
        ma[b].mshr     = free_index_q;
      end
    end
  end

  // Pick the first free entry of the next cycle
  logic                any_free_d;
  logic [  MSHR_W-1:0] free_index_d;
  logic [TC_MSHRS-1:0] free_hot_d;

  always_comb begin
    logic below;
    valid_d = valid_q;
    for (int m = 0; m < TC_MSHRS; m++) begin
      if (fill_done && fill_done_mshr == MSHR_W'(m)) valid_d[m] = 1'b0;
      if (granted && free_hot_q[m]) valid_d[m] = 1'b1;
    end
    any_free_d   = 1'b0;
    free_index_d = '0;
    for (int m = TC_MSHRS - 1; m >= 0; m--) begin
      if (!valid_d[m]) begin
        any_free_d   = 1'b1;
        free_index_d = MSHR_W'(m);
      end
    end
    below = 1'b0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      free_hot_d[m] = !valid_d[m] && !below;
      below         = below || !valid_d[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_free_q   <= 1'b1;
      free_index_q <= '0;
      free_hot_q   <= TC_MSHRS'(1);
    end else begin
      any_free_q   <= any_free_d;
      free_index_q <= free_index_d;
      free_hot_q   <= free_hot_d;
    end
  end

  // Requests: a read when the write-back buffer does not hold the line, else a copy once complete
  logic [TC_MSHRS-1:0] copy_hot;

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
    below = 1'b0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      copy_hot[m] = entry_wait[m] && wb_holds[m] && wb_complete[m] && !below;
      below       = below || (entry_wait[m] && wb_holds[m] && wb_complete[m]);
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
      valid_q <= valid_d;
      // Update the entries through the one-hot picks, which the takes reach without a decoder
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (read_taken && read_hot[m]) state_q[m] <= MS_SENT;
        if (copy_taken && copy_hot[m]) state_q[m] <= MS_FILLING;
        if (rdata_fill && rdata_mshr == MSHR_W'(m)) state_q[m] <= MS_FILLING;
        if (granted && free_hot_q[m]) state_q[m] <= MS_WAIT;
      end
    end
  end

  // Write the granted entry through the one-hot picks of the entry and the bank
  logic [TLINE_NUM_W-1:0] granted_tline;
  logic [      WAY_W-1:0] granted_way;

  always_comb begin
    granted_tline = '0;
    granted_way   = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      granted_tline = granted_tline | (mq[b].tline & {TLINE_NUM_W{granted_hot[b]}});
      granted_way   = granted_way | (mq[b].way & {WAY_W{granted_hot[b]}});
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < TC_MSHRS; m++) begin
      if (granted && free_hot_q[m]) begin
        tline_q[m] <= granted_tline;
        way_q[m]   <= granted_way;
      end
    end
  end

endmodule
