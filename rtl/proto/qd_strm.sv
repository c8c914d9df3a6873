// Stream port and its queues

module qd_strm
  import qd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stream input
    input  logic              st_in_valid,
    output logic              st_in_ready,
    input  logic [LINE_W-1:0] st_in_data,
    input  logic              st_in_last,
    input  logic [       6:0] st_in_bytes,

    // Stream output
    output logic              st_out_valid,
    input  logic              st_out_ready,
    output logic [LINE_W-1:0] st_out_data,
    output logic              st_out_last,
    output logic [       6:0] st_out_bytes,

    // Packer
    output logic      [FIT_VIEWS-1:0] st_pk_valid,
    output qd_txfit_t [FIT_VIEWS-1:0] st_pk_fit,
    output qd_txmsg_t [          1:0] st_pk_msg,
    input  logic      [          1:0] pk_st_pop,

    // Unpacker, S_DAT pool only
    input logic      [1:0] up_st_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stream header half of the slot image is used
    input qd_rxent_t [1:0] up_st_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [1:0] up_st_commit,

    // Credits
    output logic [      1:0] st_crd_free,
    output logic [CRD_W-1:0] st_crd_avail,

    // Link state
    output logic st_lsm_overflow,
    output logic st_lsm_idle,
    input  logic lsm_st_link_reset,
    input  logic lsm_st_closed
);

  localparam int unsigned TX_DEPTH = 4;
  localparam int unsigned RX_DEPTH = 256;
  localparam int unsigned FREE_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(TX_DEPTH + 1);
  localparam logic [6:0] FULL_BEAT = 7'd64;

  typedef struct packed {
    logic              cut;
    logic              last;
    logic [6:0]        bytes;
    logic [LINE_W-1:0] data;
  } qd_st_beat_t;

  localparam int unsigned BEAT_W = $bits(qd_st_beat_t);
  localparam int unsigned FIT_W = $bits(qd_txfit_t);
  localparam qd_txfit_t BEAT_FIT = '{line: 1'b1, ext: 1'b0};

  // Input
  logic                                 open_valid;
  logic                                 open_ready;
  logic                                 in_take;
  logic                                 in_mid_q;
  logic                                 in_drop_q;
  qd_st_beat_t                          in_beat;
  logic        [       1:0][BEAT_W-1:0] txq_out_data;

  // Output
  qd_st_beat_t [       1:0]             rx_beat;
  logic        [       1:0][BEAT_W-1:0] rxq_in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The output takes one beat a cycle, so lane 1 of the queue head is not used
  logic        [       1:0]             rxq_out_valid;
  logic        [       1:0][BEAT_W-1:0] rxq_out_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 rxq_pop;
  logic        [FREE_W-1:0]             rxq_free;
  qd_st_beat_t                          out_beat;
  logic        [       1:0]             last_written_q;
  logic                                 link_reset_late_q;
  logic                                 tail_open_q;
  logic                                 tail_open_d;
  logic                                 cut_pending_q;
  logic                                 cut_done_q;
  logic                                 rxq_empty;
  logic                                 abort_now;
  logic                                 abort_take;

  // Credit sums and the idle flag, registered for the credit unit and the link state machine
  logic        [       1:0]             crd_free_q;
  logic        [ CRD_W-1:0]             crd_avail_q;
  logic                                 idle_q;

  // Close the input in low power by gating valid and ready
  assign open_valid = st_in_valid && !lsm_st_closed;
  assign st_in_ready = open_ready && !lsm_st_closed;

  // Take a beat, and give non-last beats and bad counts a full count
  assign in_take = open_valid && open_ready;
  assign in_beat.cut = 1'b0;
  assign in_beat.last = st_in_last;
  assign in_beat.bytes = (st_in_last && st_in_bytes != '0 && st_in_bytes <= FULL_BEAT) ? st_in_bytes : FULL_BEAT;
  assign in_beat.data = st_in_data;

  // Drop the rest of a packet that a link reset cut
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mid_q  <= 1'b0;
      in_drop_q <= 1'b0;
    end else begin
      if (in_take) begin
        in_mid_q <= !st_in_last;
      end
      if (lsm_st_link_reset) begin
        in_drop_q <= in_take ? !st_in_last : in_mid_q;
      end else if (in_take && st_in_last) begin
        in_drop_q <= 1'b0;
      end
    end
  end

  // The queue shows the packer its entries before the registered pop, from flops
  logic [COUNT_W-1:0] txq_count;

  qd_txq #(
      .WIDTH   (BEAT_W),
      .FIT_W   (FIT_W),
      .DEPTH   (TX_DEPTH),
      .IN_LANES(1)
  ) u_txq (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lsm_st_link_reset),
      .in_valid        ({1'b0, in_take && !in_drop_q}),
      .in_ready        (open_ready),
      .in_data         ({in_beat, in_beat}),
      .in_fit          ({BEAT_FIT, BEAT_FIT}),
      .in_refuse       (2'b00),
      .in_check        (2'b00),
      .late_refuse     (2'b00),
      .late_pass       (2'b11),
      .late_patch_valid(2'b00),
      .late_patch      ('0),
      .out_valid       (st_pk_valid),
      .out_fit         (st_pk_fit),
      .out_data        (txq_out_data),
      .out_pop         (pk_st_pop),
      .count           (txq_count)
  );

  // Turn the head payload into packer messages
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The cut flag is used on the receive side only
      qd_st_beat_t    beat;
      /* verilator lint_on UNUSEDSIGNAL */
      qd_hslot_sdat_t slot;

      beat = qd_st_beat_t'(txq_out_data[lane]);
      slot = '0;
      slot.kind = MK_S_DAT;
      slot.last = beat.last;
      slot.bytes = beat.bytes;
      st_pk_msg[lane] = '0;
      st_pk_msg[lane].line = 1'b1;
      st_pk_msg[lane].head = SLOT_W'(slot);
      st_pk_msg[lane].data = beat.data;
    end
  end

  // Receive queue
  for (genvar lane = 0; lane < 2; lane++) begin : g_push
    /* verilator lint_off UNUSEDSIGNAL */
    // The kind and the reserved bits are not kept
    qd_hslot_sdat_t slot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = qd_hslot_sdat_t'(up_st_ent[lane].head[HSLOT_W-1:0]);
    // Only an abort sent for an empty queue ends the pending cut. An abort taken for an older cut at the head
    // leaves it to mark the beat written now, and a commit in this cycle has already taken it.
    assign rx_beat[lane].cut = (lane == 0) && cut_pending_q && !(abort_take && !rxq_out_valid[0]) &&
        !up_st_commit[0];
    assign rx_beat[lane].last = slot.last;
    assign rx_beat[lane].bytes = slot.bytes;
    assign rx_beat[lane].data = up_st_ent[lane].data;
    assign rxq_in_data[lane] = rx_beat[lane];
  end

  qd_rqueue #(
      .WIDTH(BEAT_W),
      .DEPTH(RX_DEPTH)
  ) u_rxq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (up_st_valid),
      .in_data  (rxq_in_data),
      .in_commit(up_st_commit[0]),
      .out_valid(rxq_out_valid),
      .out_data (rxq_out_data),
      .out_pop  ({1'b0, rxq_pop}),
      .free     (rxq_free),
      .overflow (st_lsm_overflow)
  );

  // Track whether the committed tail of the queue leaves a packet open. The last commits of a flit accepted
  // before a link reset come a cycle after it, so the cut is judged a cycle late.
  always_ff @(posedge clk) begin
    last_written_q[0] <= rx_beat[0].last;
    last_written_q[1] <= rx_beat[1].last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_late_q <= 1'b0;
    end else begin
      link_reset_late_q <= lsm_st_link_reset;
    end
  end

  always_comb begin
    tail_open_d = tail_open_q;
    if (up_st_commit[1]) begin
      tail_open_d = !last_written_q[1];
    end else if (up_st_commit[0]) begin
      tail_open_d = !last_written_q[0];
    end
  end

  // A packet cut by a link reset is ended before the first beat pushed after it, or at once when the queue
  // runs empty first, so that every cut is ended however many come before the output drains.
  assign rxq_empty  = !rxq_out_valid[0] && (rxq_free == FREE_W'(RX_DEPTH));
  assign out_beat   = qd_st_beat_t'(rxq_out_data[0]);
  assign abort_now  = (rxq_out_valid[0] && out_beat.cut && !cut_done_q) || (cut_pending_q && rxq_empty);
  assign abort_take = abort_now && st_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_open_q   <= 1'b0;
      cut_pending_q <= 1'b0;
      cut_done_q    <= 1'b0;
    end else begin
      tail_open_q <= link_reset_late_q ? 1'b0 : tail_open_d;
      if (link_reset_late_q && tail_open_d) begin
        cut_pending_q <= 1'b1;
      end else if (up_st_commit[0] || (abort_take && !rxq_out_valid[0])) begin
        cut_pending_q <= 1'b0;
      end
      if (rxq_pop) begin
        cut_done_q <= 1'b0;
      end else if (abort_take && rxq_out_valid[0]) begin
        cut_done_q <= 1'b1;
      end
    end
  end

  // Deliver the queue head, or the abort beat in front of it
  assign rxq_pop = rxq_out_valid[0] && st_out_ready && !abort_now;

  assign st_out_valid = abort_now || rxq_out_valid[0];
  assign st_out_data = abort_now ? '0 : out_beat.data;
  assign st_out_last = abort_now || out_beat.last;
  assign st_out_bytes = abort_now ? '0 : out_beat.bytes;

  // Register the credit sums and the idle flag. The freed and the free entries take the same cycle of delay,
  // so the CRD_INIT snapshot still counts every entry once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q  <= '0;
      crd_avail_q <= '0;
      idle_q      <= 1'b0;
    end else begin
      crd_free_q  <= {1'b0, rxq_pop};
      crd_avail_q <= CRD_W'(rxq_free);
      idle_q      <= (txq_count == '0) && (rxq_free == FREE_W'(RX_DEPTH)) && !st_out_valid;
    end
  end

  assign st_crd_free  = crd_free_q;
  assign st_crd_avail = crd_avail_q;
  assign st_lsm_idle  = idle_q;

endmodule
