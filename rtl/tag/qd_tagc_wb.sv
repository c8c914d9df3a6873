// Tag cache write-back buffer and tag-line port

module qd_tagc_wb
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [ RANGE_W-1:0]                  carve_base,
    // Lines from the banks, one a cycle
    input  qd_tc_copy_t                                 copy_in,
    input  logic                                        walk_start,
    input  logic                                        walk_marking,
    output logic        [      WB_W:0]                  free_entries,
    // Miss buffers
    input  logic        [TC_MSHRS-1:0][TLINE_NUM_W-1:0] mshr_tline,
    output logic        [TC_MSHRS-1:0]                  mshr_holds,
    output logic        [TC_MSHRS-1:0]                  mshr_complete,
    input  logic                                        mshr_read_valid,
    input  logic        [  MSHR_W-1:0]                  mshr_read_id,
    input  logic        [TC_MSHRS-1:0]                  mshr_read_hot,
    output logic                                        mshr_read_taken,
    input  logic                                        mshr_copy_valid,
    input  logic        [  MSHR_W-1:0]                  mshr_copy_id,
    output logic                                        mshr_copy_taken,
    // Fill register
    output logic                                        fill_valid,
    output logic        [  MSHR_W-1:0]                  fill_mshr,
    output logic        [ TLINE_W-1:0]                  fill_data,
    output logic                                        rdata_fill,
    output logic        [  MSHR_W-1:0]                  rdata_mshr,
    // Events
    output logic                                        free_event,
    output logic                                        walk_pending,
    output logic                                        tl_read_event,
    output logic                                        tl_write_event,
    // Tag-line port
    output logic                                        tl_req_valid,
    input  logic                                        tl_req_ready,
    output logic                                        tl_req_write,
    output logic        [  ADDR_W-1:0]                  tl_req_addr,
    output logic        [  LINE_W-1:0]                  tl_req_data,
    input  logic                                        tl_rdata_valid,
    output logic                                        tl_rdata_ready,
    input  logic        [  LINE_W-1:0]                  tl_rdata,
    input  logic                                        tl_wrsp_valid,
    output logic                                        tl_wrsp_ready
);

  localparam int unsigned NIBBLES = TLINE_NIBBLES;
  localparam int unsigned SRC_W = 1 + MSHR_W;
  localparam int unsigned READS = TC_MSHRS + WB_ENTRIES;

  // Round the read order FIFO up to a power-of-two ring behind its head register
  localparam int unsigned ORDER_DEPTH = (1 << $clog2(READS)) + 1;

  typedef enum logic [1:0] {
    WB_FILL  = 2'd0,
    WB_FSENT = 2'd1,
    WB_READY = 2'd2,
    WB_WSENT = 2'd3
  } qd_wb_state_e;

  // Merge a line into the valid nibbles of an entry
  function automatic logic [TLINE_W-1:0] merge(logic [TLINE_W-1:0] data, logic [NIBBLES-1:0] vmask,
                                               logic [TLINE_W-1:0] source);
    logic [TLINE_W-1:0] merged;
    for (int n = 0; n < NIBBLES; n++) begin
      merged[n*TAG_W+:TAG_W] = vmask[n] ? data[n*TAG_W+:TAG_W] : source[n*TAG_W+:TAG_W];
    end
    return merged;
  endfunction

  logic         [WB_ENTRIES-1:0]                  valid_q;
  qd_wb_state_e [WB_ENTRIES-1:0]                  state_q;
  logic         [WB_ENTRIES-1:0]                  walk_q;
  logic         [WB_ENTRIES-1:0][TLINE_NUM_W-1:0] tline_q;
  logic         [WB_ENTRIES-1:0][    NIBBLES-1:0] vmask_q;
  logic         [WB_ENTRIES-1:0][    TLINE_W-1:0] data_q;
  logic         [WB_ENTRIES-1:0]                  head_hot_q;
  logic         [      WB_W-1:0]                  write_q;
  logic         [WB_ENTRIES-1:0]                  write_hot_q;
  logic         [      WB_W-1:0]                  tail_q;
  logic         [        WB_W:0]                  count_q;

  assign free_entries   = (WB_W + 1)'(WB_ENTRIES) - count_q;
  assign tl_rdata_ready = rst_n;
  assign tl_wrsp_ready  = rst_n;

  // Order the entries by age from the one-hot head. The head is kept one-hot, because the
  // encoded head drove every entry's merge through its decoder and missed the clock.
  logic [WB_ENTRIES-1:0]                 from_head;
  logic [WB_ENTRIES-1:0][WB_ENTRIES-1:0] older;

  always_comb begin
    from_head = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      for (int k = 0; k <= e; k++) begin
        from_head[e] = from_head[e] || head_hot_q[k];
      end
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      for (int j = 0; j < WB_ENTRIES; j++) begin
        if (i < j) begin
          older[i][j] = from_head[i] || !from_head[j];
        end else if (i > j) begin
          older[i][j] = from_head[i] && !from_head[j];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // Youngest entry of each miss buffer's line
  logic [  TC_MSHRS-1:0][WB_ENTRIES-1:0] line_hit;
  logic [WB_ENTRIES-1:0]                 entry_ready;
  logic [  TC_MSHRS-1:0][WB_ENTRIES-1:0] youngest;
  logic [WB_ENTRIES-1:0]                 copy_hot;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      entry_ready[e] = state_q[e] == WB_READY || state_q[e] == WB_WSENT;
      for (int m = 0; m < TC_MSHRS; m++) begin
        line_hit[m][e] = valid_q[e] && tline_q[e] == mshr_tline[m];
      end
    end
  end

  always_comb begin
    for (int m = 0; m < TC_MSHRS; m++) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        youngest[m][e] = line_hit[m][e] && !(|(line_hit[m] & older[e]));
      end
      mshr_holds[m]    = |line_hit[m];
      mshr_complete[m] = |(youngest[m] & entry_ready);
    end
  end

  assign copy_hot = youngest[mshr_copy_id];

  // Keep which entries hold the same tag line in flops, updated as a line enters, so that the
  // choice of a merge compares no tag lines
  logic [WB_ENTRIES-1:0][WB_ENTRIES-1:0] same_line_q;

  always_ff @(posedge clk) begin
    if (copy_in.valid) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        same_line_q[tail_q][e] <= copy_in.tline == tline_q[e];
        same_line_q[e][tail_q] <= copy_in.tline == tline_q[e];
      end
    end
  end

  // Oldest entry to complete, and its youngest older entry of the same line, both one-hot
  logic [WB_ENTRIES-1:0] fill_wait;
  logic [WB_ENTRIES-1:0] complete_hot;
  logic                  complete_found;
  logic [      WB_W-1:0] complete_entry;
  logic [WB_ENTRIES-1:0] source_line;
  logic [WB_ENTRIES-1:0] source_hot;
  logic                  source_found;
  logic                  source_ready;
  logic [   TLINE_W-1:0] source_data;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      fill_wait[e] = valid_q[e] && state_q[e] == WB_FILL;
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      logic ahead;
      ahead = 1'b0;
      for (int k = 0; k < WB_ENTRIES; k++) begin
        ahead = ahead || (fill_wait[k] && older[k][e]);
      end
      complete_hot[e] = fill_wait[e] && !ahead;
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      source_line[e] = valid_q[e] && |(complete_hot & same_line_q[e] & older[e]);
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      source_hot[e] = source_line[e] && !(|(source_line & older[e]));
    end
    complete_found = |fill_wait;
    source_found   = |source_line;
    source_ready   = |(source_hot & entry_ready);
    complete_entry = '0;
    source_data    = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (complete_hot[e]) complete_entry = WB_W'(e);
      source_data = source_data | (data_q[e] & {TLINE_W{source_hot[e]}});
    end
  end

  // Read order
  logic             order_push;
  logic [SRC_W-1:0] order_push_data;
  logic             order_push_q;
  logic [SRC_W-1:0] order_push_data_q;
  // Every miss buffer and write-back entry has at most one read, so the order FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic             order_ready;
  logic             order_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SRC_W-1:0] order_head;
  logic             rdata_to_wb;

  qd_fifo #(
      .WIDTH(SRC_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (order_push_q),
      .in_ready (order_ready),
      .in_data  (order_push_data_q),
      .out_valid(order_valid),
      .out_ready(tl_rdata_valid),
      .out_data (order_head),
      // Every read has its entry, so the count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rdata_to_wb = tl_rdata_valid && order_head[SRC_W-1];
  assign rdata_fill  = tl_rdata_valid && !order_head[SRC_W-1];
  assign rdata_mshr  = order_head[MSHR_W-1:0];

  // Choose the next request: the write in order, then a completion read, then a miss buffer read.
  // No read is chosen while a copy for a miss buffer waits, because the copy gives way to read data
  // and would otherwise wait as long as reads keep coming.
  logic                   req_load;
  logic                   next_valid;
  logic                   next_write;
  logic [TLINE_NUM_W-1:0] next_tline;
  logic [TLINE_NUM_W-1:0] req_tline;
  logic [    RANGE_W-1:0] req_carve;
  logic [    TLINE_W-1:0] next_data;
  logic [TLINE_NUM_W-1:0] write_tline;
  logic [TLINE_NUM_W-1:0] complete_tline;
  logic [TLINE_NUM_W-1:0] read_tline;
  logic                   take_write;
  logic                   take_complete;
  logic                   write_ready;
  logic                   pick_valid_q;

  assign req_load    = !tl_req_valid || tl_req_ready;

  // Read the entry to write, the entry to complete and the miss buffer to read through their one-hot
  // selects
  always_comb begin
    write_ready    = 1'b0;
    next_data      = '0;
    write_tline    = '0;
    complete_tline = '0;
    read_tline     = '0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      read_tline = read_tline | (mshr_tline[m] & {TLINE_NUM_W{mshr_read_hot[m]}});
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      write_ready    = write_ready || (write_hot_q[e] && valid_q[e] && state_q[e] == WB_READY);
      next_data      = next_data | (data_q[e] & {TLINE_W{write_hot_q[e]}});
      write_tline    = write_tline | (tline_q[e] & {TLINE_NUM_W{write_hot_q[e]}});
      complete_tline = complete_tline | (tline_q[e] & {TLINE_NUM_W{complete_hot[e]}});
    end
  end

  always_comb begin
    take_write      = 1'b0;
    take_complete   = 1'b0;
    mshr_read_taken = 1'b0;
    next_valid      = 1'b0;
    next_write      = 1'b0;
    next_tline      = read_tline;
    if (req_load) begin
      if (write_ready) begin
        take_write = 1'b1;
        next_valid = 1'b1;
        next_write = 1'b1;
        next_tline = write_tline;
      end else if (complete_found && !source_found && !pick_valid_q) begin
        take_complete = 1'b1;
        next_valid    = 1'b1;
        next_tline    = complete_tline;
      end else if (mshr_read_valid && !pick_valid_q) begin
        mshr_read_taken = 1'b1;
        next_valid      = 1'b1;
      end
    end
  end

  assign order_push = take_complete || mshr_read_taken;
  assign order_push_data = take_complete ? {1'b1, MSHR_W'(complete_entry)} : {1'b0, mshr_read_id};

  // Push the read's source into the order FIFO a cycle after the choice, which is late. The
  // entry still reaches the head before the read data can, because the request leaves a cycle
  // after the choice and its data comes at least a cycle after it is accepted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_push_q <= 1'b0;
    end else begin
      order_push_q <= order_push;
    end
  end

  always_ff @(posedge clk) begin
    order_push_data_q <= order_push_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_req_valid <= 1'b0;
    end else if (req_load) begin
      tl_req_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load && next_valid) begin
      tl_req_write <= next_write;
      req_tline    <= next_tline;
      req_carve    <= carve_base;
      tl_req_data  <= next_write ? next_data : '0;
    end
  end

  // Add the carve-out base after the request register, where the port has most of the cycle
  assign tl_req_addr = {req_carve, {RANGE_LSB{1'b0}}} + ADDR_W'({req_tline, 6'b0});

  assign tl_read_event = tl_req_valid && tl_req_ready && !tl_req_write;
  assign tl_write_event = tl_req_valid && tl_req_ready && tl_req_write;

  // Complete from an older entry when tag-line data does not need the merge port
  logic merge_from_entry;

  assign merge_from_entry = complete_found && source_found && source_ready && !rdata_to_wb;

  // Copy a line for a miss buffer when no read data arrives for one
  // The entry is chosen a cycle ahead, and the copy is dropped when that entry was freed meanwhile
  logic                  pick_freed_q;
  logic [WB_ENTRIES-1:0] pick_head_q;
  logic                  pick_kept;
  logic [    MSHR_W-1:0] pick_mshr_q;
  logic [WB_ENTRIES-1:0] pick_entry_q;
  logic [   TLINE_W-1:0] pick_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= mshr_copy_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_freed_q <= tl_wrsp_valid;
    pick_head_q  <= head_hot_q;
    pick_mshr_q  <= mshr_copy_id;
    pick_entry_q <= copy_hot;
  end

  assign pick_kept = !(pick_freed_q && |(pick_head_q & pick_entry_q));

  always_comb begin
    pick_data = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      pick_data = pick_data | (data_q[e] & {TLINE_W{pick_entry_q[e]}});
    end
  end

  assign mshr_copy_taken = pick_valid_q && pick_kept && mshr_copy_valid &&
      mshr_copy_id == pick_mshr_q && !tl_rdata_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= rdata_fill || mshr_copy_taken;
    end
  end

  // Load the fill register every cycle, and let fill_valid mark it. The copy's take decides too
  // late to enable the whole line, so a copy also waits out any read data, and the line is chosen
  // by the port's valid alone.
  always_ff @(posedge clk) begin
    fill_mshr <= tl_rdata_valid ? rdata_mshr : pick_mshr_q;
    fill_data <= tl_rdata_valid ? tl_rdata : pick_data;
  end

  // Entries
  logic                  freed;
  logic [      WB_W-1:0] rdata_entry;
  logic [WB_ENTRIES-1:0] rdata_hot;
  logic [WB_ENTRIES-1:0] merge_hot;
  logic [   TLINE_W-1:0] merge_source;

  assign freed       = tl_wrsp_valid && rst_n;
  assign rdata_entry = order_head[WB_W-1:0];

  assign merge_source = rdata_to_wb ? tl_rdata : source_data;

  for (genvar e = 0; e < WB_ENTRIES; e++) begin : g_merge_hot
    assign rdata_hot[e] = rdata_to_wb && rdata_entry == WB_W'(e);
    assign merge_hot[e] = merge_from_entry && complete_hot[e];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      state_q <= {WB_ENTRIES{WB_FILL}};
      walk_q  <= '0;
      head_hot_q  <= WB_ENTRIES'(1);
      write_q     <= '0;
      write_hot_q <= WB_ENTRIES'(1);
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      // A range command also waits for the lines that were in the buffer when it started
      if (walk_start) begin
        walk_q <= walk_q | valid_q;
      end
      if (copy_in.valid) begin
        valid_q[tail_q] <= 1'b1;
        state_q[tail_q] <= (&copy_in.vmask) ? WB_READY : WB_FILL;
        walk_q[tail_q]  <= copy_in.walk || walk_start || walk_marking;
        tail_q          <= tail_q + 1'b1;
      end
      if (take_complete) begin
        state_q[complete_entry] <= WB_FSENT;
      end
      if (rdata_to_wb || merge_from_entry) begin
        state_q[rdata_to_wb?rdata_entry : complete_entry] <= WB_READY;
      end
      if (take_write) begin
        state_q[write_q] <= WB_WSENT;
        write_q          <= write_q + 1'b1;
        write_hot_q      <= {write_hot_q[WB_ENTRIES-2:0], write_hot_q[WB_ENTRIES-1]};
      end
      if (freed) begin
        for (int e = 0; e < WB_ENTRIES; e++) begin
          if (head_hot_q[e]) begin
            valid_q[e] <= 1'b0;
            walk_q[e]  <= 1'b0;
          end
        end
        head_hot_q <= {head_hot_q[WB_ENTRIES-2:0], head_hot_q[WB_ENTRIES-1]};
      end
      count_q <= count_q + (WB_W + 1)'(copy_in.valid) - (WB_W + 1)'(freed);
    end
  end

  always_ff @(posedge clk) begin
    if (copy_in.valid) begin
      tline_q[tail_q] <= copy_in.tline;
      vmask_q[tail_q] <= copy_in.vmask;
      data_q[tail_q]  <= copy_in.data;
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (rdata_hot[e] || merge_hot[e]) begin
        data_q[e]  <= merge(data_q[e], vmask_q[e], merge_source);
        vmask_q[e] <= '1;
      end
    end
  end

  assign free_event   = freed;
  assign walk_pending = |walk_q;

endmodule
