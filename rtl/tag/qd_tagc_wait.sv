// Tag cache waiting table

module qd_tagc_wait
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Lookups that leave t5 without a result
    input  qd_tc_end_t  [       1:0]               park,
    // Wake events
    input  logic                                   fill_done,
    input  logic        [MSHR_W-1:0]               fill_mshr,
    input  logic                                   fill_answer,
    input  logic                                   fill_register,
    input  logic                                   free_event,
    // Lookups answered from the answer registers
    output logic        [       1:0]               answer_valid,
    output logic        [       1:0][TICKET_W-1:0] answer_ticket,
    output logic        [       1:0][TCHUNK_W-1:0] answer_chunk,
    output logic        [       1:0]               answer_register,
    input  logic        [       1:0]               answer_taken,
    output logic        [       1:0]               answer_idle,
    // Lookups to run again
    output logic        [       1:0]               again_valid,
    output qd_tc_park_t [       1:0]               again_look,
    output logic        [       1:0][TICKET_W-1:0] again_ticket,
    output logic        [       1:0]               again_woken,
    output logic        [       1:0][  MSHR_W-1:0] again_mshr,
    input  logic        [       1:0]               again_taken
);

  localparam int unsigned RECENT = 6;

  typedef enum logic [1:0] {
    WT_FREE      = 2'd0,
    WT_WAIT_FILL = 2'd1,
    WT_WAIT_FREE = 2'd2,
    WT_READY     = 2'd3
  } qd_wt_state_e;

  // Lowest and highest set bit of a ticket vector as {found, index}, by trees of pairs, because a
  // search chain over 64 entries does not fit the cycle
  function automatic logic [TICKET_W:0] lowest(logic [TRK_ENTRIES-1:0] vector);
    logic [TRK_ENTRIES-1:0]               found;
    logic [TRK_ENTRIES-1:0][TICKET_W-1:0] index;
    found = vector;
    index = '0;
    for (int unsigned level = 0; (TRK_ENTRIES >> level) > 1; level++) begin
      for (int unsigned k = 0; k < (TRK_ENTRIES >> (level + 1)); k++) begin
        index[k] = found[2*k] ? index[2*k] : (index[2*k+1] | (TICKET_W'(1) << level));
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  function automatic logic [TICKET_W:0] highest(logic [TRK_ENTRIES-1:0] vector);
    logic [TRK_ENTRIES-1:0]               found;
    logic [TRK_ENTRIES-1:0][TICKET_W-1:0] index;
    found = vector;
    index = '0;
    for (int unsigned level = 0; (TRK_ENTRIES >> level) > 1; level++) begin
      for (int unsigned k = 0; k < (TRK_ENTRIES >> (level + 1)); k++) begin
        index[k] = found[2*k+1] ? (index[2*k+1] | (TICKET_W'(1) << level)) : index[2*k];
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  qd_wt_state_e [TRK_ENTRIES-1:0]             state_q;
  logic         [TRK_ENTRIES-1:0]             woken_q;
  logic         [TRK_ENTRIES-1:0][MSHR_W-1:0] mshr_q;
  qd_tc_park_t  [TRK_ENTRIES-1:0]             look_q;

  // Entries answered from the answer register are marked in flops of their own and leave the
  // state free, so the two pickers do not share one update path
  logic         [TRK_ENTRIES-1:0]             answer_q;
  logic         [TRK_ENTRIES-1:0]             register_q;

  // A miss buffer or write-back entry freed between the t1 of a lookup and its park in t6 counts for
  // it, so the lookup never waits for an event that has passed. The events arrive a cycle late.
  logic         [     RECENT-1:0]             recent_q;
  logic                                       recent_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[RECENT-2:0], free_event};
    end
  end

  assign recent_free = free_event || |recent_q;

  // Pick the lowest and the highest ready entry
  logic [TRK_ENTRIES-1:0] ready;
  logic                   low_found;
  logic [   TICKET_W-1:0] low_index;
  logic                   high_found;
  logic [   TICKET_W-1:0] high_index;

  for (genvar t = 0; t < TRK_ENTRIES; t++) begin : g_ready
    assign ready[t] = state_q[t] == WT_READY;
  end

  always_comb begin
    {low_found, low_index}   = lowest(ready);
    {high_found, high_index} = highest(ready);
    high_found               = high_found && high_index != low_index;
  end

  // Pick answered entries the same way
  logic                              answer_low_found;
  logic [TICKET_W-1:0]               answer_low_index;
  logic                              answer_high_found;
  logic [TICKET_W-1:0]               answer_high_index;
  logic [         1:0]               answer_load;
  logic [         1:0]               answer_open;
  logic [         1:0][TICKET_W-1:0] answer_index;

  always_comb begin
    {answer_low_found, answer_low_index} = lowest(answer_q);
    {answer_high_found, answer_high_index} = highest(answer_q);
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

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (answer_load[s]) begin
        answer_ticket[s] <= answer_index[s];
        answer_chunk[s] <= look_q[answer_index[s]].chunk;
        answer_register[s] <= register_q[answer_index[s]];
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_idle
    logic [TRK_ENTRIES-1:0] marked;
    assign marked = answer_q & (r == 0 ? ~register_q : register_q);
    assign answer_idle[r] = !(|marked) && !(answer_valid[0] && answer_register[0] == 1'(r)) &&
        !(answer_valid[1] && answer_register[1] == 1'(r));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q   <= '0;
      register_q <= '0;
    end else begin
      for (int t = 0; t < TRK_ENTRIES; t++) begin
        if (state_q[t] == WT_WAIT_FILL && fill_done && fill_answer && mshr_q[t] == fill_mshr) begin
          answer_q[t]   <= 1'b1;
          register_q[t] <= fill_register;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (answer_load[s]) begin
          answer_q[answer_index[s]] <= 1'b0;
        end
      end
    end
  end

  // Load the pick registers. A taken register is reloaded in the next cycle and hidden from the
  // dispatcher meanwhile, because the take arrives late from the dispatcher and feeds every entry.
  logic [1:0]               load;
  logic [1:0]               load_found;
  logic [1:0][TICKET_W-1:0] load_index;
  logic [1:0]               slot_open;
  logic [1:0]               slot_valid_q;
  logic [1:0]               taken_q;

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
      if (load[s]) begin
        again_look[s]   <= look_q[load_index[s]];
        again_ticket[s] <= load_index[s];
        again_woken[s]  <= woken_q[load_index[s]];
        again_mshr[s]   <= mshr_q[load_index[s]];
      end
    end
  end

  // Entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {TRK_ENTRIES{WT_FREE}};
      woken_q <= '0;
    end else begin
      for (int t = 0; t < TRK_ENTRIES; t++) begin
        if (state_q[t] == WT_WAIT_FILL && fill_done && mshr_q[t] == fill_mshr) begin
          state_q[t] <= fill_answer ? WT_FREE : WT_READY;
          woken_q[t] <= !fill_answer;
        end
        if (state_q[t] == WT_WAIT_FREE && free_event) begin
          state_q[t] <= WT_READY;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (load[s]) begin
          state_q[load_index[s]] <= WT_FREE;
        end
      end
      for (int p = 0; p < 2; p++) begin
        // A fill merged in the cycle of the park wakes it at once
        if (park[p].valid) begin
          woken_q[park[p].ticket] <= 1'b0;
          case (park[p].outcome)
            OUT_WAIT_FILL: begin
              if (fill_done && fill_mshr == park[p].mshr) begin
                state_q[park[p].ticket] <= WT_READY;
                woken_q[park[p].ticket] <= 1'b1;
              end else begin
                state_q[park[p].ticket] <= WT_WAIT_FILL;
              end
            end
            OUT_WAIT_FREE: state_q[park[p].ticket] <= recent_free ? WT_READY : WT_WAIT_FREE;
            default:       state_q[park[p].ticket] <= WT_READY;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (park[p].valid) begin
        mshr_q[park[p].ticket] <= park[p].mshr;
        look_q[park[p].ticket] <= park[p].park;
      end
    end
  end

endmodule
