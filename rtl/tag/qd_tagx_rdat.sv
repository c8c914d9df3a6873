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

    // Read data to the coherent port
    output logic     [1:0] tx_cp_rdat_valid,
    input  logic           cp_tx_rdat_ready,
    output qd_cdat_t [1:0] tx_cp_rdat
);

  localparam int unsigned DAT_W = $bits(qd_cdat_t);
  localparam int unsigned COUNT_W = $clog2(RDAT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ROOM_LIMIT = COUNT_W'(RDAT_DEPTH - 2);

  logic     [        1:0]             take;
  logic     [        1:0]             pass_valid;
  logic     [        1:0]             head_valid;
  logic     [        1:0]             sent_pass;
  logic     [        1:0]             sent_skid;
  logic     [        1:0]             sent_queue;
  logic     [        1:0]             push;
  logic     [        1:0][ DAT_W-1:0] push_data;
  logic     [        1:0]             pop;
  logic                               empty;
  logic     [        1:0]             queue_valid;
  logic     [        1:0][ DAT_W-1:0] queue_raw;
  qd_cdat_t [        1:0]             queue_data;
  qd_cdat_t [        1:0]             source;
  logic     [        1:0]             sent;
  logic     [COUNT_W-1:0]             reserved_d;
  logic                               show_skid;
  logic     [        1:0]             skid_show;
  logic     [        1:0]             skid_d;
  qd_cdat_t [        1:0]             skid_data_d;
  logic     [        1:0]             skid_valid_q;
  logic     [        1:0]             skid_known_q;
  logic     [        1:0]             arrive_known;
  logic     [        1:0]             skid_known_d;
  qd_cdat_t [        1:0]             skid_q;
  logic     [COUNT_W-1:0]             count_d;

  logic     [  C_IDS-1:0]             known_q;
  logic     [  C_IDS-1:0][ RES_W-1:0] res_q;
  logic     [  C_IDS-1:0][ATAG_W-1:0] atag_q;
  logic     [COUNT_W-1:0]             count_q;
  logic     [COUNT_W-1:0]             reserved_q;
  logic                               room_q;
  logic                               ready_q;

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

  // Read data leaves in arrival order: first the queue, then the skid register, then new
  // arrivals, which pass straight on when nothing older waits and their result is known.
  // Arrivals that do not pass wait one cycle in the skid register and are queued from there,
  // so the late pass decision never reaches the queue's counters.
  assign empty = (count_q == '0);
  assign show_skid = empty && skid_valid_q[0];
  assign take = mc_rdat_valid & {2{ready_q}};
  assign pass_valid[0] = empty && !skid_valid_q[0] && take[0] && known_q[mc_rdat[0].id];
  assign pass_valid[1] = pass_valid[0] && take[1] && known_q[mc_rdat[1].id];

  assign skid_show[0] = skid_valid_q[0] && skid_known_q[0];
  assign skid_show[1] = skid_show[0] && skid_valid_q[1] && skid_known_q[1];

  assign head_valid[0] = queue_valid[0] && known_q[queue_data[0].id];
  assign head_valid[1] = head_valid[0] && queue_valid[1] && known_q[queue_data[1].id];

  always_comb begin
    if (!empty) begin
      tx_cp_rdat_valid = head_valid;
      source = queue_data;
    end else if (show_skid) begin
      tx_cp_rdat_valid = skid_show;
      source = skid_q;
    end else begin
      tx_cp_rdat_valid = pass_valid;
      source = mc_rdat;
    end
  end

  // Take each source's sends from its own valid, so the queue counters never see mc_rdat
  assign sent_pass  = pass_valid & {2{cp_tx_rdat_ready}};
  assign sent_skid  = skid_show & {2{cp_tx_rdat_ready}};
  assign sent_queue = head_valid & {2{cp_tx_rdat_ready}};

  // Apply the result; a failed check or damaged tags give zero data
  for (genvar lane = 0; lane < 2; lane++) begin : g_out
    logic [RES_W-1:0] res;

    assign res = res_q[source[lane].id];
    assign queue_data[lane] = qd_cdat_t'(queue_raw[lane]);

    always_comb begin
      tx_cp_rdat[lane] = source[lane];
      tx_cp_rdat[lane].atag = atag_q[source[lane].id];
      if (res != RES_OK) begin
        tx_cp_rdat[lane].status = res_status(res);
        tx_cp_rdat[lane].data   = '0;
      end
    end
  end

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

  // Keep arrivals that did not pass on, oldest first
  always_comb begin
    skid_d = take;
    skid_data_d = mc_rdat;
    skid_known_d = arrive_known;
    if (!empty || skid_valid_q[0]) begin
      skid_d = take;
    end else if (sent_pass[0]) begin
      skid_d = {1'b0, take[1] && !sent_pass[1]};
      skid_data_d[0] = mc_rdat[1];
      skid_known_d[0] = arrive_known[1];
    end
  end

  // Queue what the skid register held and did not send, and pop what the queue sent
  always_comb begin
    push = skid_valid_q;
    push_data[0] = skid_q[0];
    push_data[1] = skid_q[1];
    pop = '0;
    if (!empty) begin
      pop = sent_queue;
    end else if (sent_skid[0]) begin
      push = {1'b0, skid_valid_q[1] && !sent_skid[1]};
      push_data[0] = skid_q[1];
    end
  end

  assign count_d = count_q + COUNT_W'(lane_count(push)) - COUNT_W'(lane_count(pop));

  // Count the lines reserved from the slot load of a read to the departure of its data. The
  // slots are loaded only while the next cycle's two loads still fit, so the queue never fills
  // and mc_rdat never waits.
  assign sent = tx_cp_rdat_valid & {2{cp_tx_rdat_ready}};
  assign reserved_d = reserved_q + COUNT_W'(lane_count(trk_rd_reserve)) - COUNT_W'(lane_count(sent));

  qd_rqueue #(
      .WIDTH(DAT_W),
      .DEPTH(RDAT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_data  (push_data),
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
      count_q      <= '0;
      reserved_q   <= '0;
      room_q       <= 1'b0;
      ready_q      <= 1'b0;
      skid_valid_q <= '0;
    end else begin
      count_q      <= count_d;
      reserved_q   <= reserved_d;
      room_q       <= active && (reserved_d <= ROOM_LIMIT);
      ready_q      <= active;
      skid_valid_q <= skid_d;
    end
  end

  always_ff @(posedge clk) begin
    skid_q       <= skid_data_d;
    skid_known_q <= skid_known_d;
  end

  assign mc_rdat_ready = ready_q;
  assign rd_trk_room   = room_q;

endmodule
