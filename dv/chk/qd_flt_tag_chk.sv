// Checker for the tag registers and fault ring of qd_flt

module qd_flt_tag_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
#(
    localparam int unsigned COUNT_W  = $clog2(FLT_ENTRIES + 1),
    localparam int unsigned COUNTERS = 6
) (
    input logic                        clk,
    input logic                        rst_n,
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

bind qd_flt_tag qd_flt_tag_chk u_qd_flt_tag_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_wr            (reg_wr),
    .reg_addr          (reg_addr),
    .flt_tc_rop_valid  (flt_tc_rop_valid),
    .tc_flt_rop_busy   (tc_flt_rop_busy),
    .tx_flt_fault_valid(tx_flt_fault_valid),
    .ring_count        (ring_count),
    .ring_head_valid   (head_valid),
    .ring_valid        (ring_valid),
    .ring_accept       (u_ring.accept),
    .ring_pop          (pop),
    .ring_dropped      (dropped),
    .cnt               (cnt_q),
    .overflow          (overflow_q)
);
