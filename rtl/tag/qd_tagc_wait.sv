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
    input  logic                                   free_event,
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

  qd_wt_state_e [TRK_ENTRIES-1:0]             state_q;
  logic         [TRK_ENTRIES-1:0]             woken_q;
  logic         [TRK_ENTRIES-1:0][MSHR_W-1:0] mshr_q;
  qd_tc_park_t  [TRK_ENTRIES-1:0]             look_q;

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
    low_found  = 1'b0;
    low_index  = '0;
    high_found = 1'b0;
    high_index = '0;
    for (int t = TRK_ENTRIES - 1; t >= 0; t--) begin
      if (ready[t]) begin
        low_found = 1'b1;
        low_index = TICKET_W'(t);
      end
    end
    for (int t = 0; t < TRK_ENTRIES; t++) begin
      if (ready[t]) begin
        high_found = 1'b1;
        high_index = TICKET_W'(t);
      end
    end
    high_found = high_found && high_index != low_index;
  end

  // Load the pick registers
  logic [1:0]               load;
  logic [1:0]               load_found;
  logic [1:0][TICKET_W-1:0] load_index;
  logic [1:0]               slot_open;

  assign slot_open = ~again_valid | again_taken;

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
      again_valid <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_open[s]) again_valid[s] <= load[s];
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
          state_q[t] <= WT_READY;
          woken_q[t] <= 1'b1;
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
