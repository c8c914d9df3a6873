// Tag cache waiting table

module qd_tagc_wait
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Lookups that leave t6 without a result
    input  qd_tc_end_t  [        1:0]               park,
    input  qd_tc_end_t  [        1:0]               park_next,
    // Fill merged in t5, given a cycle ahead, with the tag line as it was read
    input  logic                                    fill_done_next,
    input  logic        [ MSHR_W-1:0]               fill_mshr_next,
    input  logic        [TLINE_W-1:0]               fill_raw,
    input  logic        [        1:0][  ATAG_W-1:0] park_raw_next,
    input  logic                                    free_event,
    // Answers of accepted lookups
    output logic        [        1:0]               answer_valid,
    output logic        [        1:0][TICKET_W-1:0] answer_ticket,
    output logic        [        1:0][  ATAG_W-1:0] answer_atag,
    output logic        [        1:0][GRANULES-1:0] answer_uncorr,
    input  logic        [        1:0]               answer_taken,
    output logic                                    answer_gap,
    // Lookups to run again
    output logic        [        1:0]               again_valid,
    output qd_tc_park_t [        1:0]               again_look,
    output logic        [        1:0][TICKET_W-1:0] again_ticket,
    output logic        [        1:0][  BANK_W-1:0] again_bank,
    input  logic        [        1:0]               again_taken
);

  localparam int unsigned RECENT = 6;
  localparam int unsigned PARK_W = $bits(qd_tc_park_t);
  localparam int unsigned PATIENCE = 8;
  localparam int unsigned PATIENCE_W = $clog2(PATIENCE + 1);
  localparam int unsigned TICKET_LOW_W = (TICKET_W + 1) / 2;
  localparam int unsigned TICKET_HIGH_W = TICKET_W - TICKET_LOW_W;

  typedef enum logic [1:0] {
    WT_FREE      = 2'd0,
    WT_WAIT_FILL = 2'd1,
    WT_WAIT_FREE = 2'd2,
    WT_READY     = 2'd3
  } qd_wt_state_e;

  // Tags of a chunk: the recorded nibble where it was valid, else the raw fill
  function automatic logic [ATAG_W-1:0] answer_of(
      logic [ATAG_W-1:0] recorded, logic [GRANULES-1:0] known, logic [GRANULES-1:0] uncorr,
      logic [ATAG_W-1:0] raw);
    logic [ATAG_W-1:0] tags;
    for (int g = 0; g < GRANULES; g++) begin
      tags[g*TAG_W+:TAG_W] = known[g] ? recorded[g*TAG_W+:TAG_W] : raw[g*TAG_W+:TAG_W];
      if (uncorr[g]) tags[g*TAG_W+:TAG_W] = '0;
    end
    return tags;
  endfunction

  qd_wt_state_e [TAG_TICKETS-1:0]               state_q;
  logic         [TAG_TICKETS-1:0][  MSHR_W-1:0] mshr_q;
  logic         [TAG_TICKETS-1:0][TCHUNK_W-1:0] chunk_q;
  logic         [TAG_TICKETS-1:0][GRANULES-1:0] known_q;
  logic         [TAG_TICKETS-1:0][  ATAG_W-1:0] tags_q;
  logic         [TAG_TICKETS-1:0][GRANULES-1:0] uncorr_q;

  // Answered entries are marked in flops of their own, so the two pickers share no update path
  logic         [TAG_TICKETS-1:0]               answer_q;
  logic         [TAG_TICKETS-1:0]               batch_q;

  // A miss buffer or write-back entry freed between the t1 of a lookup and its park in t6 counts for
  // it, so the lookup never waits for an event that has passed. The events arrive a cycle late.
  logic         [     RECENT-1:0]               recent_q;
  logic                                         recent_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[RECENT-2:0], free_event};
    end
  end

  assign recent_free = free_event || |recent_q;

  // Lowest and highest set bit, one-hot, by prefix trees of ORs
  function automatic logic [TAG_TICKETS-1:0] lowest_hot(logic [TAG_TICKETS-1:0] vector);
    logic [TAG_TICKETS-1:0] below;
    below = vector << 1;
    for (int unsigned span = 1; span < TAG_TICKETS; span = span * 2) begin
      below = below | (below << span);
    end
    return vector & ~below;
  endfunction

  function automatic logic [TAG_TICKETS-1:0] highest_hot(logic [TAG_TICKETS-1:0] vector);
    logic [TAG_TICKETS-1:0] above;
    above = vector >> 1;
    for (int unsigned span = 1; span < TAG_TICKETS; span = span * 2) begin
      above = above | (above >> span);
    end
    return vector & ~above;
  endfunction

  // Pick the lowest and the highest ready entry
  logic [TAG_TICKETS-1:0] ready;
  logic                   low_found;
  logic [   TICKET_W-1:0] low_index;
  logic                   high_found;
  logic [   TICKET_W-1:0] high_index;

  for (genvar t = 0; t < TAG_TICKETS; t++) begin : g_ready
    assign ready[t] = state_q[t] == WT_READY;
  end

  always_comb begin
    {low_found, low_index}   = ticket_lowest(ready);
    {high_found, high_index} = ticket_highest(ready);
    high_found               = high_found && high_index != low_index;
  end

  // Pick answered entries the same way, batch by batch, so that later answers with lower or higher
  // tickets cannot keep an answer waiting
  logic [TAG_TICKETS-1:0]               serve;
  logic                                 answer_low_found;
  logic [   TICKET_W-1:0]               answer_low_index;
  logic                                 answer_high_found;
  logic [   TICKET_W-1:0]               answer_high_index;
  logic [            1:0]               answer_load;
  logic [            1:0]               answer_open;
  logic [            1:0][TICKET_W-1:0] answer_index;

  assign serve = answer_q & batch_q;

  always_comb begin
    {answer_low_found, answer_low_index} = ticket_lowest(serve);
    {answer_high_found, answer_high_index} = ticket_highest(serve);
    answer_high_found = answer_high_found && answer_high_index != answer_low_index;
  end

  assign answer_open = ~answer_valid | answer_taken;

  always_comb begin
    answer_load  = '0;
    answer_index = {answer_high_index, answer_low_index};
    if (answer_open[0] && answer_open[1]) begin
      answer_load = {answer_high_found, answer_low_found};
    end else if (answer_open[0]) begin
      answer_load[0] = answer_low_found;
    end else if (answer_open[1]) begin
      answer_load[1]  = answer_low_found;
      answer_index[1] = answer_low_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (answer_open[s]) answer_valid[s] <= answer_load[s];
      end
    end
  end

  // Read the answers through one-hot picks. Through the picked index, the select of 128 entries
  // waited for the encoder and its decode.
  logic [1:0][TAG_TICKETS-1:0] answer_hot;
  logic [1:0][     ATAG_W-1:0] answer_atag_next;
  logic [1:0][   GRANULES-1:0] answer_uncorr_next;

  assign answer_hot[0] = lowest_hot(serve);
  assign answer_hot[1] = answer_open[0] ? highest_hot(serve) : answer_hot[0];

  always_comb begin
    answer_atag_next   = '0;
    answer_uncorr_next = '0;
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < TAG_TICKETS; t++) begin
        answer_atag_next[s] = answer_atag_next[s] | (tags_q[t] & {ATAG_W{answer_hot[s][t]}});
        answer_uncorr_next[s] = answer_uncorr_next[s] | (uncorr_q[t] & {GRANULES{answer_hot[s][t]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (answer_load[s]) begin
        answer_ticket[s] <= answer_index[s];
        answer_atag[s]   <= answer_atag_next[s];
        answer_uncorr[s] <= answer_uncorr_next[s];
      end
    end
  end

  // Count the cycles each answer register waits for a lane. One that has waited PATIENCE cycles asks
  // the dispatcher for a cycle without lookups, which frees both lanes six cycles later.
  logic [1:0][PATIENCE_W-1:0] patience_q;
  logic [1:0]                 impatient;

  for (genvar s = 0; s < 2; s++) begin : g_patience
    assign impatient[s] = answer_valid[s] && !answer_taken[s] &&
        patience_q[s] == PATIENCE_W'(PATIENCE - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patience_q <= '0;
      answer_gap <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (!answer_valid[s] || answer_taken[s]) begin
          patience_q[s] <= '0;
        end else if (patience_q[s] != PATIENCE_W'(PATIENCE)) begin
          patience_q[s] <= patience_q[s] + 1'b1;
        end
      end
      answer_gap <= |impatient;
    end
  end

  // Decode the park tickets in halves a cycle ahead, so that each entry finds its parks with one
  // gate. Decoding the registered tickets into every entry was the worst path of the table.
  logic [1:0][(1 << TICKET_HIGH_W)-1:0] park_high_q;
  logic [1:0][ (1 << TICKET_LOW_W)-1:0] park_low_q;
  logic [1:0][         TAG_TICKETS-1:0] park_hot;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      park_high_q[p] <= (1 << TICKET_HIGH_W)'(1) << park_next[p].ticket[TICKET_W-1:TICKET_LOW_W];
      park_low_q[p]  <= (1 << TICKET_LOW_W)'(1) << park_next[p].ticket[TICKET_LOW_W-1:0];
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_park_hot
    for (genvar t = 0; t < TAG_TICKETS; t++) begin : g_entry
      assign park_hot[p][t] = park_high_q[p][t>>TICKET_LOW_W] && park_low_q[p][t%(1<<TICKET_LOW_W)];
    end
  end

  // Register the fill in the table, so that its compare with every entry starts at flops. Taken from
  // the banks' results of t5, the compare and its capture missed the clock.
  logic              fill_done;
  logic [MSHR_W-1:0] fill_mshr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done <= 1'b0;
    end else begin
      fill_done <= fill_done_next;
    end
  end

  always_ff @(posedge clk) begin
    fill_mshr <= fill_mshr_next;
  end

  // Take answers into the entries: those waiting on the merged miss buffer, and those parking on it
  // in the same cycle
  logic [TAG_TICKETS-1:0] capture;

  for (genvar t = 0; t < TAG_TICKETS; t++) begin : g_capture
    assign capture[t] = fill_done && state_q[t] == WT_WAIT_FILL && mshr_q[t] == fill_mshr;
  end

  // Decide a cycle ahead which parks the fill of their cycle answers, and build their tags, so that
  // the writes into every entry start at flops. Decided from the parks of t6, they were the worst
  // path into the table.
  logic [1:0]               park_fill_next;
  logic [1:0]               park_answered_next;
  logic [1:0]               park_fill;
  logic [1:0]               park_answered;
  logic [1:0][  ATAG_W-1:0] park_tags;
  logic [1:0][GRANULES-1:0] park_known;

  for (genvar p = 0; p < 2; p++) begin : g_park_fill
    assign park_fill_next[p] = park_next[p].valid && park_next[p].outcome == OUT_WAIT_FILL;
    assign park_answered_next[p] = park_fill_next[p] && fill_done_next &&
        park_next[p].mshr == fill_mshr_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_fill     <= '0;
      park_answered <= '0;
    end else begin
      park_fill     <= park_fill_next;
      park_answered <= park_answered_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      park_tags[p] <= park_answered_next[p] ? answer_of(
          park_next[p].atag, park_next[p].known, park_next[p].uncorr, park_raw_next[p]
      ) : park_next[p].atag;
      park_known[p] <= park_answered_next[p] ? '1 : park_next[p].known;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= '0;
      batch_q  <= '0;
    end else begin
      answer_q <= answer_q | capture;
      for (int p = 0; p < 2; p++) begin
        for (int t = 0; t < TAG_TICKETS; t++) begin
          if (park_answered[p] && park_hot[p][t]) answer_q[t] <= 1'b1;
        end
      end
      for (int s = 0; s < 2; s++) begin
        for (int t = 0; t < TAG_TICKETS; t++) begin
          if (answer_load[s] && answer_hot[s][t]) begin
            answer_q[t] <= 1'b0;
            batch_q[t]  <= 1'b0;
          end
        end
      end
      if (!(|serve)) batch_q <= answer_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAG_TICKETS; t++) begin
      if (capture[t]) begin
        tags_q[t] <= answer_of(
            tags_q[t], known_q[t], uncorr_q[t], fill_raw[chunk_q[t]*ATAG_W+:ATAG_W]
        );
        known_q[t] <= '1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < TAG_TICKETS; t++) begin
        if (park_fill[p] && park_hot[p][t]) begin
          mshr_q[t] <= park[p].mshr;
          chunk_q[t] <= park[p].park.chunk;
          uncorr_q[t] <= park[p].uncorr;
          tags_q[t] <= park_tags[p];
          known_q[t] <= park_known[p];
        end
      end
    end
  end

  // Keep the park fields of lookups that run again in RAMs, one for each park lane and pick
  // register, because the table is too large for flops. The pick registers are the read data.
  logic [            1:0]                           load;
  logic [            1:0]                           load_found;
  logic [            1:0][TICKET_W-1:0]             load_index;
  logic [            1:0]                           slot_open;
  logic [            1:0]                           slot_valid_q;
  logic [            1:0]                           taken_q;
  logic [TAG_TICKETS-1:0]                           lane_q;
  logic [            1:0]                           lane_pick_q;
  logic [     BANK_W-1:0][ TAG_TICKETS-1:0]         bank_q;
  logic [            1:0][      BANK_W-1:0]         bank_pick_q;
  logic [            1:0][         1:0][PARK_W-1:0] park_rdata;

  for (genvar p = 0; p < 2; p++) begin : g_park_lane
    for (genvar s = 0; s < 2; s++) begin : g_pick
      qd_ram_1r1w #(
          .DEPTH(TAG_TICKETS),
          .WIDTH(PARK_W)
      ) u_park (
          .clk  (clk),
          .wen  (park[p].valid),
          .waddr(park[p].ticket),
          .wdata(park[p].park),
          .ren  (load[s]),
          .raddr(load_index[s]),
          .rdata(park_rdata[p][s])
      );
    end
  end

  // Pick the lane flags through the one-hot picks, which the index reaches only after its encoder
  logic [            1:0][TAG_TICKETS-1:0] pick_hot;
  logic [TAG_TICKETS-1:0]                  low_hot;
  logic [TAG_TICKETS-1:0]                  high_hot;

  assign low_hot     = lowest_hot(ready);
  assign high_hot    = highest_hot(ready);
  assign pick_hot[0] = low_hot;
  assign pick_hot[1] = slot_open[0] ? high_hot : low_hot;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < TAG_TICKETS; t++) begin
        if (park[p].valid && park_hot[p][t]) lane_q[t] <= 1'(p);
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (load[s]) lane_pick_q[s] <= |(lane_q & pick_hot[s]);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_again_look
    assign again_look[s] = park_rdata[lane_pick_q[s]][s];
  end

  // Keep the bank of every entry in flops as well, and pick it like the lane flag. The dispatcher
  // decides on these copies, because the bank bits of the RAM read data came too late for the bank
  // pipeline's t1 registers.
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < TAG_TICKETS; t++) begin
        for (int b = 0; b < BANK_W; b++) begin
          if (park[p].valid && park_hot[p][t]) bank_q[b][t] <= park[p].park.tline[b];
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (load[s]) begin
        for (int b = 0; b < BANK_W; b++) begin
          bank_pick_q[s][b] <= |(bank_q[b] & pick_hot[s]);
        end
      end
    end
  end

  assign again_bank = bank_pick_q;

  // Load the pick registers. A taken register is reloaded in the next cycle and hidden from the
  // dispatcher meanwhile, because the take arrives late from the dispatcher and feeds every entry.
  assign slot_open   = ~slot_valid_q | taken_q;
  assign again_valid = slot_valid_q & ~taken_q;

  always_comb begin
    load       = '0;
    load_found = {high_found, low_found};
    load_index = {high_index, low_index};
    if (slot_open[0] && slot_open[1]) begin
      load = load_found;
    end else if (slot_open[0]) begin
      load[0] = low_found;
    end else if (slot_open[1]) begin
      load[1]       = low_found;
      load_index[1] = low_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      taken_q      <= '0;
    end else begin
      taken_q <= again_taken;
      for (int s = 0; s < 2; s++) begin
        if (slot_open[s]) slot_valid_q[s] <= load[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (load[s]) again_ticket[s] <= load_index[s];
    end
  end

  // Free the loaded entries through one-hot picks. Decoding the picked index into every entry was
  // the worst path of the table.
  logic                   load_low;
  logic                   load_high;
  logic [TAG_TICKETS-1:0] loaded;

  assign load_low  = |ready && (slot_open[0] || slot_open[1]);
  assign load_high = |(ready & ~low_hot) && slot_open[0] && slot_open[1];
  assign loaded    = (low_hot & {TAG_TICKETS{load_low}}) | (high_hot & {TAG_TICKETS{load_high}});

  // Entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {TAG_TICKETS{WT_FREE}};
    end else begin
      for (int t = 0; t < TAG_TICKETS; t++) begin
        if (capture[t]) state_q[t] <= WT_FREE;
        if (state_q[t] == WT_WAIT_FREE && free_event) state_q[t] <= WT_READY;
        if (loaded[t]) state_q[t] <= WT_FREE;
      end
      for (int p = 0; p < 2; p++) begin
        for (int t = 0; t < TAG_TICKETS; t++) begin
          if (park[p].valid && park_hot[p][t]) begin
            case (park[p].outcome)
              OUT_WAIT_FILL: state_q[t] <= park_answered[p] ? WT_FREE : WT_WAIT_FILL;
              OUT_WAIT_FREE: state_q[t] <= recent_free ? WT_READY : WT_WAIT_FREE;
              default:       state_q[t] <= WT_READY;
            endcase
          end
        end
      end
    end
  end

endmodule
