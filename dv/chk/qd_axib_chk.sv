// Checker for qd_axib

`define QD_AXIB_HOLD(NAME, VALID, READY, PAYLOAD) \
  NAME``_hold_a : assert property (@(posedge clk) disable iff (!rst_n) \
    VALID && !READY |=> VALID && $stable(PAYLOAD));

module qd_axib_chk
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Subordinate port
    input logic                  s_axi_awready,
    input logic                  s_axi_wready,
    input logic                  s_axi_arready,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [    RESP_W-1:0] s_axi_bresp,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [    RESP_W-1:0] s_axi_rresp,
    input logic                  s_axi_rlast,

    // Manager port
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [     LEN_W-1:0] m_axi_awlen,
    input logic [    SIZE_W-1:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awlock,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic [           3:0] m_axi_awqos,
    input logic [           3:0] m_axi_awregion,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [     LEN_W-1:0] m_axi_arlen,
    input logic [    SIZE_W-1:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arlock,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic [           3:0] m_axi_arqos,
    input logic [           3:0] m_axi_arregion,
    input logic                  m_axi_rready,

    // Queues and link reset
    input logic [1:0] txq_req_in_valid,
    input logic       txq_req_ready,
    input logic       mgr_txq_rsp_valid,
    input logic       txq_rsp_ready,
    input logic [1:0] mgr_txq_dat_valid,
    input logic       txq_dat_ready,
    input logic       rd_closed_q,
    input logic       wr_closed_q,
    input logic       lsm_ax_link_reset,

    // Packer
    input logic      [A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_valid,
    input qd_txfit_t [A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_fit,
    input qd_txmsg_t [A_SRCS-1:0][          1:0] ax_pk_msg,
    input logic      [A_SRCS-1:0][          1:0] pk_ax_pop
);

  logic                   armed;
  logic                   link_reset_late;
  logic [A_SRCS-1:0][1:0] pop_live;
  logic [A_SRCS-1:0][1:0] head_valid;

  // Wait for the first edge, which applies a reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Closed while in reset
  a_reset_closed :
  assert property (@(posedge clk) armed && !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready);

  // Outputs held until taken
  `QD_AXIB_HOLD(a_s_b, s_axi_bvalid, s_axi_bready, {s_axi_bid, s_axi_bresp})
  `QD_AXIB_HOLD(a_s_r, s_axi_rvalid, s_axi_rready, {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  `QD_AXIB_HOLD(a_m_aw, m_axi_awvalid, m_axi_awready, {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                                       m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot,
                                                       m_axi_awqos, m_axi_awregion})
  `QD_AXIB_HOLD(a_m_w, m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  `QD_AXIB_HOLD(a_m_ar, m_axi_arvalid, m_axi_arready, {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                                       m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot,
                                                       m_axi_arqos, m_axi_arregion})

  // Both forms of the AXI line request fit their slot and tag
  initial begin
    a_areq_fits : assert (AREQ_FITS);
  end

  // Every manager transaction stays inside one line and is a legal burst
  function automatic logic in_line(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len, logic [SIZE_W-1:0] size,
                                   logic [1:0] burst);
    logic [15:0] bytes;
    logic [15:0] first;
    logic [PAGE_W-1:0] align;

    align = size_mask(size);
    bytes = (16'(len) + 16'd1) << size;
    first = 16'(addr[5:0] & ~align[5:0]);
    case (burst)
      BURST_FIXED: in_line = (bytes <= 16'd64);
      BURST_WRAP:
      in_line = (bytes <= 16'd64) && (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15) &&
          (first == 16'(addr[5:0]));
      BURST_INCR: in_line = (first + bytes <= 16'd64);
      default: in_line = 1'b0;
    endcase
    in_line = in_line && (size <= SIZE_MAX);
  endfunction

  a_m_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> in_line(
      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
  ));

  a_m_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> in_line(
      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
  ));

  // No push is lost at a full transmit queue
  a_txq_req_push :
  assert property (@(posedge clk) disable iff (!rst_n) txq_req_in_valid[0] |-> txq_req_ready);

  a_txq_rsp_push :
  assert property (@(posedge clk) disable iff (!rst_n) mgr_txq_rsp_valid |-> txq_rsp_ready);

  a_txq_dat_push :
  assert property (@(posedge clk) disable iff (!rst_n) mgr_txq_dat_valid[0] |-> txq_dat_ready);

  a_txq_dat_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) mgr_txq_dat_valid[1] |-> mgr_txq_dat_valid[0]);

  // Follow the packer's heads: behind a pop of n lanes they are entries n and n + 1. A pop after a link reset
  // takes nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_late <= 1'b0;
    end else begin
      link_reset_late <= lsm_ax_link_reset;
    end
  end

  for (genvar src = 0; src < A_SRCS; src++) begin : g_src
    assign pop_live[src] = link_reset_late ? 2'b00 : pk_ax_pop[src];
    assign head_valid[src] = pop_live[src][1] ? ax_pk_valid[src][3:2] :
        pop_live[src][0] ? ax_pk_valid[src][2:1] : ax_pk_valid[src][1:0];

    // The AXI queues refuse nothing, so the shown entries are the oldest ones
    for (genvar view = 1; view < FIT_VIEWS; view++) begin : g_view
      a_pk_views :
      assert property (@(posedge clk) disable iff (!rst_n) ax_pk_valid[src][view] |-> ax_pk_valid[src][view-1]);
    end

    // The fit fields agree with the payload of the same entry
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      a_pk_fit :
      assert property (@(posedge clk) disable iff (!rst_n)
          ax_pk_valid[src][lane] |->
          ax_pk_fit[src][lane].line == ax_pk_msg[src][lane].line &&
          ax_pk_fit[src][lane].ext == ax_pk_msg[src][lane].ext);
    end

    a_pop_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) pk_ax_pop[src][1] |-> pk_ax_pop[src][0]);

    // A pop takes heads shown in the cycle before, and a head not taken stays
    a_pop_shown :
    assert property (@(posedge clk) disable iff (!rst_n) !lsm_ax_link_reset ##1 1'b1 |-> (pk_ax_pop[src] & ~$past(
        head_valid[src]
    )) == '0);

    a_head_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ax_pk_valid[src][0] && pop_live[src] == '0 && !lsm_ax_link_reset |=>
        ax_pk_valid[src][0] && ax_pk_fit[src][0] == $past(
        ax_pk_fit[src][0]
    ) && ax_pk_msg[src][0] == $past(
        ax_pk_msg[src][0]
    ));
  end

  // No new burst while older ones of the same side are answered after a link reset
  a_rd_closed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_closed_q |-> !s_axi_arready);

  a_wr_closed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_closed_q |-> !s_axi_awready);

  a_closed_set :
  assert property (@(posedge clk) disable iff (!rst_n) lsm_ax_link_reset |=> rd_closed_q && wr_closed_q);

endmodule

bind qd_axib qd_axib_chk u_qd_axib_chk (.*);
