// Tag checker read data

module qd_tagx_rdat
  import qd_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    // Read results by identifier
    input logic [1:0]             trk_rd_alloc_valid,
    input logic [1:0][ CID_W-1:0] trk_rd_alloc_id,
    input logic [1:0]             trk_rd_alloc_known,
    input logic [1:0]             trk_rd_done_valid,
    input logic [1:0][ CID_W-1:0] trk_rd_done_id,
    input logic [1:0][ RES_W-1:0] trk_rd_done_res,
    input logic [1:0][ATAG_W-1:0] trk_rd_done_atag,

    // Lines reserved by reads loaded for the memory controller
    input  logic [1:0] trk_rd_reserve,
    output logic       rd_trk_room,

    // Read data from the memory controller
    input  logic     [1:0] mc_rdat_valid,
    output logic           mc_rdat_ready,
    input  qd_cdat_t [1:0] mc_rdat,

    // Read data to the coherent port, and the outcome of the lines it took in the previous cycle
    output logic       [1:0]             tx_cp_rdat_valid,
    input  logic                         cp_tx_rdat_ready,
    output qd_cdat_t   [1:0]             tx_cp_rdat,
    output logic       [1:0]             tx_cp_rdat_pass,
    output logic       [1:0]             tx_cp_rdat_zero,
    output qd_status_e [1:0]             tx_cp_rdat_status,
    output logic       [1:0][ATAG_W-1:0] tx_cp_rdat_atag
);

  localparam int unsigned DAT_W = $bits(qd_cdat_t);
  localparam int unsigned HEAD = 4;
  localparam int unsigned HEAD_W = $clog2(HEAD + 1);
  localparam int unsigned HEAD_IDX_W = $clog2(HEAD);
  localparam int unsigned COUNT_W = $clog2(RDAT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ROOM_LIMIT = COUNT_W'(RDAT_DEPTH - 6);

  logic       [        1:0]             take;
  logic                                 direct;
  logic       [        1:0]             direct_sent;
  logic       [        1:0]             head_valid;
  logic       [        1:0]             sent_skid;
  logic       [        1:0]             sent_queue;
  logic       [        1:0]             push;
  logic       [        1:0][ DAT_W-1:0] push_data;
  logic       [        1:0]             pop;
  logic                                 empty;
  logic       [        1:0]             queue_valid;
  logic       [        1:0][ DAT_W-1:0] queue_raw;
  qd_cdat_t   [        1:0]             queue_data;
  logic       [        1:0]             sent;
  logic       [        1:0][ RES_W-1:0] res_queue;
  logic       [        1:0][ RES_W-1:0] res_skid;
  logic       [        1:0][ RES_W-1:0] res_mc;
  logic       [        1:0][ATAG_W-1:0] atag_queue;
  logic       [        1:0][ATAG_W-1:0] atag_skid;
  logic       [        1:0][ATAG_W-1:0] atag_mc;
  logic       [        1:0][ RES_W-1:0] res_sent;
  logic       [        1:0][ATAG_W-1:0] atag_sent;
  logic       [        1:0]             gone;
  logic       [        1:0]             held;
  logic       [        1:0]             held_valid;
  logic       [        1:0]             held_known;
  qd_cdat_t   [        1:0]             held_line;
  logic       [        1:0]             skid_show;
  logic       [        1:0]             arrive_known;
  logic       [        1:0]             pass_d;
  logic       [COUNT_W-1:0]             count_d;

  logic       [  C_IDS-1:0]             known_q;
  logic       [  C_IDS-1:0][ RES_W-1:0] res_q;
  logic       [  C_IDS-1:0][ATAG_W-1:0] atag_q;
  logic       [COUNT_W-1:0]             count_q;
  logic       [   HEAD-1:0]             head_valid_q;
  logic       [   HEAD-1:0]             head_known_q;
  qd_cdat_t   [   HEAD-1:0]             head_q;
  logic       [   HEAD-1:0]             head_valid_d;
  logic       [   HEAD-1:0]             head_known_d;
  qd_cdat_t   [   HEAD-1:0]             head_d;
  logic       [   HEAD-1:0]             stay_known;
  logic       [ HEAD_W-1:0]             head_kept;
  logic       [        1:0]             pop_known;
  logic       [        1:0]             skid_stay_known;
  logic       [        1:0]             into_head;
  logic       [COUNT_W-1:0]             reserved_q;
  logic       [        1:0]             reserve_count_q;
  logic       [        1:0]             sent_count_q;
  logic                                 room_q;
  logic                                 queue_sel_q;
  logic                                 ready_q;
  logic       [        1:0]             skid_valid_q;
  logic       [        1:0]             skid_sent_q;
  logic       [        1:0]             skid_known_q;
  qd_cdat_t   [        1:0]             skid_q;
  logic       [        1:0]             pass_q;
  logic       [        1:0]             zero_q;
  qd_status_e [        1:0]             status_q;
  logic       [        1:0][ATAG_W-1:0] atag_out_q;

  function automatic logic [1:0] lane_count(logic [1:0] lanes);
    lane_count = {1'b0, lanes[0]} + {1'b0, lanes[1]};
  endfunction

  // Keep the tag result of every identifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (trk_rd_alloc_valid[lane]) begin
          known_q[trk_rd_alloc_id[lane]] <= trk_rd_alloc_known[lane];
        end
        if (trk_rd_done_valid[lane]) begin
          known_q[trk_rd_done_id[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (trk_rd_alloc_valid[lane]) begin
        res_q[trk_rd_alloc_id[lane]]  <= RES_OK;
        atag_q[trk_rd_alloc_id[lane]] <= '0;
      end
      if (trk_rd_done_valid[lane]) begin
        res_q[trk_rd_done_id[lane]]  <= trk_rd_done_res[lane];
        atag_q[trk_rd_done_id[lane]] <= trk_rd_done_atag[lane];
      end
    end
  end

  // Find the lines of the skid register that are still held. Every arrival waits there for a cycle,
  // and one that went straight to the coherent port leaves once its registered pass flag allows it.
  // The lines that leave are always the older ones, so the held lines are moved down to lane 0.
  assign gone = skid_sent_q & pass_q;
  assign held = skid_valid_q & ~gone;

  always_comb begin
    held_valid = held;
    held_known = skid_known_q;
    held_line  = skid_q;
    if (gone[0]) begin
      held_valid    = {1'b0, held[1]};
      held_known[0] = skid_known_q[1];
      held_line[0]  = skid_q[1];
    end
  end

  // Read data leaves in arrival order: first the queue, then the held skid lines, then new
  // arrivals. An arrival goes straight to the coherent port when nothing older waits, and whether
  // its result allows it is looked up beside that write and registered. The queue's two oldest
  // lines wait in a head register with their known flags, so no table lookup reaches the pops.
  assign empty = !queue_sel_q;
  assign take = mc_rdat_valid & {2{ready_q}};
  assign direct = empty && !held_valid[0];

  assign skid_show[0] = held_valid[0] && held_known[0];
  assign skid_show[1] = skid_show[0] && held_valid[1] && held_known[1];

  assign head_valid[0] = head_valid_q[0] && head_known_q[0];
  assign head_valid[1] = head_valid[0] && head_valid_q[1] && head_known_q[1];

  // Choose the source by flops, so an arrival passes a select and no lookup on its way out
  always_comb begin
    if (queue_sel_q) begin
      tx_cp_rdat_valid = head_valid;
      tx_cp_rdat = head_q[1:0];
    end else if (held_valid[0]) begin
      tx_cp_rdat_valid = skid_show;
      tx_cp_rdat = held_line;
    end else begin
      tx_cp_rdat_valid = take;
      tx_cp_rdat = mc_rdat;
    end
  end

  // Take each source's sends from its own valid, so the queue counters never see mc_rdat
  assign sent        = tx_cp_rdat_valid & {2{cp_tx_rdat_ready}};
  assign direct_sent = direct ? sent : 2'b00;
  assign sent_skid   = (empty && held_valid[0]) ? sent : 2'b00;
  assign sent_queue  = empty ? 2'b00 : sent;

  // Find whether each arrival's result is known in the next cycle, with this cycle's updates
  // applied, so the skid register carries it and does not index the table
  always_comb begin
    for (int unsigned arrival = 0; arrival < 2; arrival++) begin
      arrive_known[arrival] = known_q[mc_rdat[arrival].id];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (trk_rd_alloc_valid[lane] && trk_rd_alloc_id[lane] == mc_rdat[arrival].id) begin
          arrive_known[arrival] = trk_rd_alloc_known[lane];
        end
        if (trk_rd_done_valid[lane] && trk_rd_done_id[lane] == mc_rdat[arrival].id) begin
          arrive_known[arrival] = 1'b1;
        end
      end
    end
  end

  // Pass an arrival only behind a passing lane 0, so a refused line is never overtaken
  assign pass_d[0] = !direct_sent[0] || arrive_known[0];
  assign pass_d[1] = !direct_sent[1] || (arrive_known[0] && arrive_known[1]);

  // Look up the result of every source, with an update of this cycle passed on to an arrival
  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    always_comb begin
      res_mc[lane]  = res_q[mc_rdat[lane].id];
      atag_mc[lane] = atag_q[mc_rdat[lane].id];
      for (int unsigned update = 0; update < 2; update++) begin
        if (trk_rd_done_valid[update] && trk_rd_done_id[update] == mc_rdat[lane].id) begin
          res_mc[lane]  = trk_rd_done_res[update];
          atag_mc[lane] = trk_rd_done_atag[update];
        end
      end
    end

    assign res_queue[lane]  = res_q[head_q[lane].id];
    assign res_skid[lane]   = res_q[held_line[lane].id];
    assign atag_queue[lane] = atag_q[head_q[lane].id];
    assign atag_skid[lane]  = atag_q[held_line[lane].id];
    assign res_sent[lane]   = queue_sel_q ? res_queue[lane] : held_valid[0] ? res_skid[lane] : res_mc[lane];
    assign atag_sent[lane]  = queue_sel_q ? atag_queue[lane] : held_valid[0] ? atag_skid[lane] : atag_mc[lane];
    assign queue_data[lane] = qd_cdat_t'(queue_raw[lane]);
  end

  // Register the outcome of every line sent: whether it may go, and its status, tags and zero data.
  // A failed check or damaged tags give zero data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '1;
    end else begin
      pass_q <= pass_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (sent[lane]) begin
        zero_q[lane]     <= (res_sent[lane] != RES_OK);
        status_q[lane]   <= (res_sent[lane] != RES_OK) ? res_status(res_sent[lane]) : tx_cp_rdat[lane].status;
        atag_out_q[lane] <= atag_sent[lane];
      end
    end
  end

  assign tx_cp_rdat_pass   = pass_q;
  assign tx_cp_rdat_zero   = zero_q;
  assign tx_cp_rdat_status = status_q;
  assign tx_cp_rdat_atag   = atag_out_q;

  // Queue the held skid lines behind older lines. With nothing older, the held lines that were not
  // sent move into the head register, so they stay shown once known.
  assign push = empty ? 2'b00 : held_valid;
  assign push_data = held_line;

  always_comb begin
    into_head = '0;
    if (empty) begin
      if (!sent_skid[0]) begin
        into_head = held_valid;
      end else if (!sent_skid[1]) begin
        into_head = {1'b0, held_valid[1]};
      end
    end
  end

  // Find whether the head lines, the queue's oldest lines and the held lines are known next cycle
  always_comb begin
    for (int unsigned slot = 0; slot < HEAD; slot++) begin
      stay_known[slot] = head_known_q[slot];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (trk_rd_done_valid[lane] && trk_rd_done_id[lane] == head_q[slot].id) begin
          stay_known[slot] = 1'b1;
        end
      end
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      pop_known[slot] = known_q[queue_data[slot].id];
      skid_stay_known[slot] = held_known[slot];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (trk_rd_done_valid[lane] && trk_rd_done_id[lane] == held_line[slot].id) begin
          skid_stay_known[slot] = 1'b1;
        end
        if (trk_rd_done_valid[lane] && trk_rd_done_id[lane] == queue_data[slot].id) begin
          pop_known[slot] = 1'b1;
        end
      end
    end
  end

  // Pop the queue into the head slots that were free at the start of the cycle. The head has
  // four slots, so it refills two a cycle without waiting for this cycle's sends, which keeps
  // the port's ready off the queue's pops.
  assign pop[0] = !empty && queue_valid[0] && !head_valid_q[HEAD-1];
  assign pop[1] = pop[0] && queue_valid[1] && !head_valid_q[HEAD-2];

  // Keep the head lines that were not sent, in order, and add the popped lines behind them
  always_comb begin
    int unsigned sent_count;
    sent_count = int'(lane_count(sent_queue));
    head_valid_d = '0;
    head_known_d = stay_known;
    head_d = head_q;
    head_kept = '0;
    for (int unsigned slot = 0; slot < HEAD; slot++) begin
      // Take each shift by a constant index, since a signal offset lets the select pass the end of the head
      for (int unsigned shift = 0; shift <= 2; shift++) begin
        if (sent_count == shift && slot + shift < HEAD) begin
          head_valid_d[slot] = head_valid_q[slot+shift];
          head_known_d[slot] = stay_known[slot+shift];
          head_d[slot] = head_q[slot+shift];
        end
      end
      head_kept = head_kept + HEAD_W'(head_valid_d[slot]);
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [HEAD_IDX_W-1:0] at;
      at = HEAD_IDX_W'(head_kept + HEAD_W'(lane));
      if (pop[lane]) begin
        head_valid_d[at] = 1'b1;
        head_known_d[at] = pop_known[lane];
        head_d[at] = queue_data[lane];
      end
    end
    if (empty) begin
      head_valid_d = {{(HEAD - 2) {1'b0}}, into_head};
      head_known_d[1:0] = skid_stay_known;
      head_d[1:0] = held_line;
      if (sent_skid[0]) begin
        head_known_d[0] = skid_stay_known[1];
        head_d[0] = held_line[1];
      end
    end
  end

  assign count_d = count_q + COUNT_W'(lane_count(push)) + COUNT_W'(lane_count(into_head)) -
      COUNT_W'(lane_count(sent_queue));

  // Count the lines reserved from the slot load of a read to the departure of its data. The
  // loads arrive a cycle after they happen and are counted a cycle later still, and departures
  // are counted a cycle late too, to keep the late picks and readies off the sum. A line sent
  // straight on departs only when its pass flag is seen. The flag leaves room for the loads of the
  // three cycles that the sum has not seen, so the queue never fills and mc_rdat never waits.
  qd_rqueue #(
      .WIDTH(DAT_W),
      .DEPTH(RDAT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_data  (push_data),
      .in_commit(1'b1),
      .out_valid(queue_valid),
      .out_data (queue_raw),
      .out_pop  (pop),
      // The count here already tells the room, and the ready keeps the queue from overflowing
      /* verilator lint_off PINCONNECTEMPTY */
      .free     (),
      .overflow ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q         <= '0;
      head_valid_q    <= '0;
      reserved_q      <= '0;
      reserve_count_q <= '0;
      sent_count_q    <= '0;
      room_q          <= 1'b0;
      queue_sel_q     <= 1'b0;
      ready_q         <= 1'b0;
      skid_valid_q    <= '0;
      skid_sent_q     <= '0;
    end else begin
      count_q         <= count_d;
      head_valid_q    <= head_valid_d;
      reserve_count_q <= lane_count(trk_rd_reserve);
      sent_count_q    <= lane_count(sent & ~direct_sent);
      reserved_q      <= reserved_q + COUNT_W'(reserve_count_q) - COUNT_W'(sent_count_q) -
          COUNT_W'(lane_count(gone));
      room_q          <= active && (reserved_q + COUNT_W'(reserve_count_q) <= ROOM_LIMIT);
      queue_sel_q     <= (count_d != '0);
      ready_q         <= active;
      skid_valid_q    <= take;
      skid_sent_q     <= direct_sent;
    end
  end

  always_ff @(posedge clk) begin
    skid_q       <= mc_rdat;
    head_q       <= head_d;
    head_known_q <= head_known_d;
    skid_known_q <= arrive_known;
  end

  assign mc_rdat_ready = ready_q;
  assign rd_trk_room   = room_q;

endmodule
