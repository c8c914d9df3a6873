// Checker for the APB port, tag registers and fault ring of qd_flt

module qd_flt_tag_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
#(
    localparam int unsigned COUNT_W  = $clog2(FLT_ENTRIES + 1),
    localparam int unsigned COUNTERS = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic                        apb_pready,
    input logic                        apb_wr,
    input logic                        apb_rd,
    input logic                        reg_wr,
    input logic [APB_ADDR_W-1:0]       reg_addr,
    input logic                        flt_tc_rop_valid,
    input logic                        tc_flt_rop_busy,
    input logic [           1:0]       tx_flt_fault_valid,
    input logic [   COUNT_W-1:0]       ring_count,
    input logic                        ring_head_valid,
    input logic [           2:0]       ring_valid,
    input logic [           2:0]       ring_accept,
    input logic                        ring_pop,
    input logic [           2:0]       ring_dropped,
    input logic [  COUNTERS-1:0][31:0] cnt,
    input logic [          31:0]       overflow
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FLT_ENTRIES);
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_OVERFLOW = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_BASE = 12'h140;

  logic [COUNT_W-1:0] expect_count;
  logic               apb_done;

  // Start with no edge seen, because simulation applies the asynchronous reset only at an edge
  logic               reset_held_q = 1'b0;
  logic               out_of_reset_q = 1'b0;

  // Note a reset held over an edge, and an edge already taken out of reset
  always_ff @(posedge clk) begin
    reset_held_q   <= !rst_n;
    out_of_reset_q <= rst_n;
  end

  assign apb_done = apb_psel && apb_penable && apb_pready;

  // The port is closed in reset and at the first edge out of it, and has no wait states after that
  apb_reset_quiet_a :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !apb_pready);

  apb_first_edge_a :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |-> !apb_pready);

  apb_no_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && apb_psel && apb_penable |-> apb_pready);

  // Only a completed access reaches the registers, so no write, clear or pop comes from one that waits
  apb_write_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_wr == (apb_done && apb_pwrite) && reg_wr == apb_wr);

  apb_read_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rd == (apb_done && !apb_pwrite));

  // The ring holds at most 64 records and counts every write and pop
  assign expect_count = ring_count + COUNT_W'(ring_accept[0]) + COUNT_W'(ring_accept[1]) +
      COUNT_W'(ring_accept[2]) - COUNT_W'(ring_pop && ring_count != '0);

  ring_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= FULL);

  ring_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ring_count == $past(expect_count));

  ring_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flt_fault_valid[1] |-> tx_flt_fault_valid[0]);

  // A record is dropped only when the ring is full, and never before a record of an earlier lane
  ring_drop_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_dropped[0] |-> ring_count == FULL);

  ring_drop_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_accept[1] |-> ring_accept[0]);

  ring_drop_cache_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_accept[2] |-> (ring_accept[0] || !ring_valid[0]) && (ring_accept[1] || !ring_valid[1]));

  // A pop of an empty ring is ignored, even beside a new record
  ring_empty_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_pop && ring_count == '0 |=> ring_count == $past(
      COUNT_W'(ring_accept[0]) + COUNT_W'(ring_accept[1]) + COUNT_W'(ring_accept[2])
  ));

  ring_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_head_valid |-> ring_count != '0);

  // A range operation starts with a single pulse while the cache is not busy
  rop_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) flt_tc_rop_valid |-> !tc_flt_rop_busy);

  rop_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) flt_tc_rop_valid |=> !flt_tc_rop_valid);

  // Counters only grow until software clears them
  for (genvar idx = 0; idx < COUNTERS; idx++) begin : g_cnt
    cnt_grow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(reg_wr && reg_addr == REG_CNT_TAG_BASE + APB_ADDR_W'(idx * 4)) |=> cnt[idx] >= $past(
        cnt[idx]
    ));
  end

  overflow_grow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(reg_wr && reg_addr == REG_FAULT_OVERFLOW) |=> overflow >= $past(
      overflow
  ));

endmodule

bind qd_flt qd_flt_tag_chk u_qd_flt_tag_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_pready        (apb_pready),
    .apb_wr            (apb_wr),
    .apb_rd            (apb_rd),
    .reg_wr            (u_tag.reg_wr),
    .reg_addr          (u_tag.reg_addr),
    .flt_tc_rop_valid  (u_tag.flt_tc_rop_valid),
    .tc_flt_rop_busy   (u_tag.tc_flt_rop_busy),
    .tx_flt_fault_valid(u_tag.tx_flt_fault_valid),
    .ring_count        (u_tag.ring_count),
    .ring_head_valid   (u_tag.head_valid),
    .ring_valid        (u_tag.ring_valid),
    .ring_accept       (u_tag.u_ring.accept),
    .ring_pop          (u_tag.pop),
    .ring_dropped      (u_tag.dropped),
    .cnt               (u_tag.cnt_q),
    .overflow          (u_tag.overflow_q)
);
