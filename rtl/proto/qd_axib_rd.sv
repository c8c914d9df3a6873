// AXI read bridge, subordinate side

module qd_axib_rd
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Subordinate AR and R
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [     LEN_W-1:0] s_axi_arlen,
    input  logic [    SIZE_W-1:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [           3:0] s_axi_arregion,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [    RESP_W-1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // Line requests toward the link
    output logic                       rd_txq_valid,
    output logic        [AXI_ID_W-1:0] rd_txq_id,
    output logic        [ LADDR_W-1:0] rd_txq_laddr,
    output qd_ax_geom_t                rd_txq_geom,
    output qd_axattr_t                 rd_txq_attr,
    input  logic                       txq_rd_ready,

    // Read data from the link
    input  logic       rxq_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The beat count of a message follows from its run, and only the checker compares the pair flag
    input  qd_ax_dat_t rxq_rd_dat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       rxq_rd_empty,
    output logic       rd_rxq_pop,

    // Link reset
    input  logic lsm_ax_link_reset,
    input  logic ax_closed,
    output logic rd_idle
);

  // AR intake
  qd_ax_t                                     ar_cmd;
  logic                                       ar_take;
  logic                                       ar_bad;
  qd_walk_t                                   ar_walk;
  /* verilator lint_off UNUSEDSIGNAL */
  // The splitter needs only the end and the next state of a run
  qd_run_t                                    ar_run;
  qd_run_t                                    split_run;
  /* verilator lint_on UNUSEDSIGNAL */

  // Splitter
  logic                                       split_busy_q;
  logic                                       split_skip_q;
  qd_walk_t                                   split_walk_q;
  logic       [       HI_W-1:0]               split_hi_q;
  logic       [   AXI_ID_W-1:0]               split_id_q;
  qd_axattr_t                                 split_attr_q;
  qd_axattr_t                                 ar_attr;
  logic                                       split_send;

  // Burst table
  logic                                       tab_full;
  logic                                       tab_fill;
  logic       [BURST_IDX_W-1:0]               tab_fill_idx;
  logic                                       tab_close;
  logic                                       free_late;
  logic       [     BURSTS-1:0][AXI_ID_W-1:0] ent_id;
  logic       [     BURSTS-1:0]               ent_bad;
  logic       [    AXI_IDS-1:0]               id_head;
  qd_walk_t   [     BURSTS-1:0]               ent_walk_q;
  logic       [     BURSTS-1:0][         6:0] ent_pend_q;
  logic       [     BURSTS-1:0]               ent_pend_last_q;
  logic       [     BURSTS-1:0][         6:0] ent_avail;
  logic       [     BURSTS-1:0][         6:0] ent_next_beats_q;
  logic       [     BURSTS-1:0]               ent_next_last_q;
  logic       [     BURSTS-1:0]               ent_fresh_q;
  logic       [     BURSTS-1:0]               ent_stale;
  logic                                       line_stale;
  logic       [     BURSTS-1:0]               ent_avail_last;
  logic       [     BURSTS-1:0]               ent_msg_last;
  logic       [     BURSTS-1:0]               ent_two;
  qd_walk_t                                   alloc_walk_q;

  // Run selection
  logic       [     BURSTS-1:0]               ent_head;
  logic       [     BURSTS-1:0]               bad_head;
  logic       [     BURSTS-1:0]               line_head;
  logic       [     BURSTS-1:0]               bad_pick_q;
  logic       [     BURSTS-1:0]               drain_pick_q;
  logic       [     BURSTS-1:0]               bad_sel;
  logic       [     BURSTS-1:0]               drain_sel;
  logic                                       bad_any;
  logic                                       line_found;
  logic                                       drain_any;
  logic                                       sel_valid;
  logic                                       sel_err;
  logic       [     BURSTS-1:0]               sel_hot;
  logic       [   AXI_ID_W-1:0]               sel_id;
  qd_run_t    [     BURSTS-1:0]               ent_run;
  logic                                       sel_msg_last;
  logic                                       sel_two;
  logic       [    BEATS_W-1:0]               sel_beats;
  logic       [    BEATS_W-1:0]               sel_left;
  logic                                       run_load;
  logic                                       run_free;

  // Run register
  logic                                       run_valid_q;
  logic       [   AXI_ID_W-1:0]               run_id_q;
  logic       [     RESP_W-1:0]               run_resp_q;
  logic       [     RESP_W-1:0]               run_resp_second_q;
  logic                                       run_second_q;
  logic                                       run_last_q;
  logic                                       run_first_q;
  logic       [    BEATS_W-1:0]               run_count_q;
  logic       [     LINE_W-1:0]               run_data_q;
  logic                                       beat_take;
  logic                                       run_done;

  // Take AR while the splitter is free and the table has room
  assign ar_cmd.id = s_axi_arid;
  assign ar_cmd.addr = s_axi_araddr;
  assign ar_cmd.len = s_axi_arlen;
  assign ar_cmd.size = s_axi_arsize;
  assign ar_cmd.burst = s_axi_arburst;
  assign ar_cmd.attr.lock = s_axi_arlock;
  assign ar_cmd.attr.cache = s_axi_arcache;
  assign ar_cmd.attr.prot = s_axi_arprot;
  assign ar_cmd.attr.qos = s_axi_arqos;
  assign ar_cmd.attr.region = s_axi_arregion;

  assign s_axi_arready = txq_rd_ready && !split_busy_q && !ax_closed && !tab_full;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign ar_bad = ax_bad(ar_cmd);
  assign ar_walk = walk_start(ar_cmd);
  assign ar_run = walk_run(ar_walk);

  // Pass AxLOCK only with an exclusive read of one line request. A longer one is read as a normal access.
  always_comb begin
    ar_attr = ar_cmd.attr;
    ar_attr.lock = s_axi_arlock && ar_run.last;
  end

  // Send the first line in the handshake cycle and the rest one a cycle. The splitter keeps the start state
  // and steps past the first line in the next cycle without sending, because the step from the port misses
  // the clock.
  assign split_run  = walk_run(split_walk_q);
  assign split_send = split_busy_q && !split_skip_q && txq_rd_ready;

  always_comb begin
    rd_txq_valid = 1'b0;
    rd_txq_id    = split_id_q;
    rd_txq_laddr = {split_hi_q, split_walk_q.addr[PAGE_W-1:6]};
    rd_txq_geom.offset = split_walk_q.addr[5:0];
    rd_txq_geom.size = split_walk_q.size;
    rd_txq_geom.shape = split_run.shape;
    rd_txq_geom.stop = split_run.stop;
    rd_txq_attr = split_attr_q;
    if (split_send) begin
      rd_txq_valid = 1'b1;
    end else if (ar_take && !ar_bad) begin
      rd_txq_valid = 1'b1;
      rd_txq_id    = s_axi_arid;
      rd_txq_laddr = s_axi_araddr[ADDR_W-1:6];
      rd_txq_geom.offset = s_axi_araddr[5:0];
      rd_txq_geom.size = s_axi_arsize;
      rd_txq_geom.shape = ar_run.shape;
      rd_txq_geom.stop = ar_run.stop;
      rd_txq_attr = ar_attr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_busy_q <= 1'b0;
    end else if (lsm_ax_link_reset) begin
      split_busy_q <= 1'b0;
    end else if (split_send) begin
      split_busy_q <= !split_run.last;
    end else if (ar_take && !ar_bad) begin
      split_busy_q <= !ar_run.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_skip_q <= 1'b0;
    end else begin
      split_skip_q <= ar_take && !ar_bad && !ar_run.last && !lsm_ax_link_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (split_send || split_skip_q) begin
      split_walk_q <= split_run.next;
    end else if (ar_take) begin
      split_walk_q <= ar_walk;
      split_hi_q   <= s_axi_araddr[ADDR_W-1:PAGE_W];
      split_id_q   <= s_axi_arid;
      split_attr_q <= ar_attr;
    end
  end

  // Keep the start state for the entry, which the table fills in the next cycle
  always_ff @(posedge clk) begin
    if (ar_take) begin
      alloc_walk_q <= ar_walk;
    end
  end

  // A burst stays open until the first beat of its last run is taken
  qd_axib_tab u_tab (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (ar_take),
      .take_id  (s_axi_arid),
      .take_bad (ar_bad),
      // The read side fills its own fields from the fill index
      /* verilator lint_off PINCONNECTEMPTY */
      .take_idx (),
      /* verilator lint_on PINCONNECTEMPTY */
      .full     (tab_full),
      .fill     (tab_fill),
      .fill_idx (tab_fill_idx),
      .free     (run_free),
      .free_hot (sel_hot),
      .free_id  (sel_id),
      .close    (tab_close),
      .idle     (rd_idle),
      .ent_head (ent_head),
      .ent_id   (ent_id),
      .ent_bad  (ent_bad),
      .id_head  (id_head),
      .free_late(free_late)
  );

  // Pick the next run: unsupported bursts first, then received lines, then error runs after a link reset
  always_comb begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      bad_head[e]  = ent_head[e] && ent_bad[e];
      line_head[e] = ent_head[e] && !ent_bad[e] && (ent_id[e] == rxq_rd_dat.id);
    end
  end

  // Register the pick among unsupported and drained heads, since the search is slow, and keep it while the
  // entry still qualifies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_pick_q   <= '0;
      drain_pick_q <= '0;
    end else begin
      bad_pick_q   <= lowest_set(bad_head);
      drain_pick_q <= lowest_set(ent_head);
    end
  end

  assign bad_sel    = bad_pick_q & bad_head;
  assign drain_sel  = drain_pick_q & ent_head;
  assign bad_any    = |bad_sel;
  assign line_found = id_head[rxq_rd_dat.id];
  assign line_stale = |(line_head & ent_stale);
  assign drain_any  = ax_closed && rxq_rd_empty && (|drain_sel);

  always_comb begin
    sel_valid = 1'b0;
    sel_err   = 1'b0;
    sel_hot   = '0;
    if (bad_any) begin
      sel_valid = 1'b1;
      sel_err   = 1'b1;
      sel_hot   = bad_sel;
    end else if (rxq_rd_valid) begin
      sel_valid = line_found && !line_stale;
      sel_hot   = line_head;
    end else if (drain_any) begin
      sel_valid = 1'b1;
      sel_err   = 1'b1;
      sel_hot   = drain_sel;
    end
  end

  // Work out every entry's next message ahead of the selection, which is the late signal. A message takes two beats
  // of the run in progress, or starts the next run when none is left. The next run's length comes from a register
  // a cycle behind the walk state, because the walk arithmetic before the free of the table misses the clock. An
  // entry whose walk state moved in the last cycle waits a cycle.
  always_comb begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      ent_run[e] = walk_run(ent_walk_q[e]);
      ent_avail[e] = ent_next_beats_q[e];
      ent_avail_last[e] = ent_next_last_q[e];
      ent_stale[e] = !ent_fresh_q[e];
      if (ent_pend_q[e] != '0) begin
        ent_stale[e] = 1'b0;
        ent_avail[e] = ent_pend_q[e];
        ent_avail_last[e] = ent_pend_last_q[e];
      end
      ent_two[e] = (ent_avail[e] >= 7'd2);
      ent_msg_last[e] = ent_avail_last[e] && (ent_avail[e] <= 7'd2);
    end
  end

  // Select the entry with AND-OR gates, since at most one bit is set
  always_comb begin
    sel_id = '0;
    sel_msg_last = 1'b0;
    sel_two = 1'b0;
    sel_left = '0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (sel_hot[e]) begin
        sel_id = sel_id | ent_id[e];
        sel_msg_last = sel_msg_last | ent_msg_last[e];
        sel_two = sel_two | ent_two[e];
        sel_left = sel_left | (ent_walk_q[e].left + BEATS_W'(ent_pend_q[e]));
      end
    end
    sel_beats = sel_two ? BEATS_W'(2) : BEATS_W'(1);
    if (sel_err) begin
      sel_beats = sel_left;
      sel_msg_last = 1'b1;
    end
  end

  // Load the run register as the last beat of the current run leaves
  assign beat_take = run_valid_q && s_axi_rready;
  assign run_done = beat_take && (run_count_q == BEATS_W'(1));
  assign run_load = sel_valid && (!run_valid_q || run_done);
  assign run_free = run_load && sel_msg_last;

  // Pop a used line, and drop a line that no open burst waits for once a late free has settled
  assign rd_rxq_pop = rxq_rd_valid && !bad_any && (line_found ? run_load : !free_late && !(|bad_head));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
    end else if (run_load) begin
      run_valid_q <= 1'b1;
    end else if (run_done) begin
      run_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_first_q <= 1'b0;
    end else if (run_load) begin
      run_first_q <= 1'b1;
    end else if (beat_take) begin
      run_first_q <= 1'b0;
    end
  end

  assign tab_close = beat_take && run_first_q && run_last_q;

  always_ff @(posedge clk) begin
    if (run_load) begin
      run_id_q          <= sel_id;
      run_resp_q        <= sel_err ? RESP_SLVERR : rxq_rd_dat.resp;
      run_resp_second_q <= sel_err ? RESP_SLVERR : rxq_rd_dat.resp_second;
      run_second_q      <= 1'b0;
      run_last_q        <= sel_msg_last;
      run_count_q       <= sel_beats;
      run_data_q        <= sel_err ? '0 : rxq_rd_dat.data;
    end else if (beat_take) begin
      run_count_q  <= run_count_q - BEATS_W'(1);
      run_second_q <= 1'b1;
    end
  end

  // R beats from the run register
  assign s_axi_rvalid = run_valid_q;
  assign s_axi_rid = run_id_q;
  assign s_axi_rdata = run_second_q ? run_data_q[LINE_W-1:AXI_DATA_W] : run_data_q[AXI_DATA_W-1:0];
  assign s_axi_rresp = run_second_q ? run_resp_second_q : run_resp_q;
  assign s_axi_rlast = run_last_q && (run_count_q == BEATS_W'(1));

  // Step the selected entry to its own next run, so the selection does not fan the next state out to every
  // entry
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      ent_next_beats_q[e] <= 7'(ent_run[e].beats);
      ent_next_last_q[e]  <= ent_run[e].last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_fresh_q <= '0;
    end else begin
      for (int unsigned e = 0; e < BURSTS; e++) begin
        ent_fresh_q[e] <= !(tab_fill && (tab_fill_idx == BURST_IDX_W'(e))) &&
            !(run_load && !sel_err && sel_hot[e] && ent_pend_q[e] == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (tab_fill && (tab_fill_idx == BURST_IDX_W'(e))) begin
        ent_walk_q[e]      <= alloc_walk_q;
        ent_pend_q[e]      <= '0;
        ent_pend_last_q[e] <= 1'b0;
      end else if (run_load && !sel_err && sel_hot[e]) begin
        if (ent_pend_q[e] == '0) begin
          ent_walk_q[e] <= ent_run[e].next;
        end
        ent_pend_q[e]      <= ent_avail[e] - (ent_two[e] ? 7'd2 : 7'd1);
        ent_pend_last_q[e] <= ent_avail_last[e];
      end
    end
  end

endmodule
