// AXI bridge looped back through a model link

module qd_axib_tb
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Model link
    input logic       link_reset,
    input logic [7:0] link_send_chance,
    input logic [7:0] link_wd_late_chance,

    // AXI4 subordinate
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [     LEN_W-1:0] s_axi_awlen,
    input  logic [    SIZE_W-1:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [           3:0] s_axi_awregion,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [    RESP_W-1:0] s_axi_bresp,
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

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [     LEN_W-1:0] m_axi_awlen,
    output logic [    SIZE_W-1:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic [           3:0] m_axi_awregion,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [    RESP_W-1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [     LEN_W-1:0] m_axi_arlen,
    output logic [    SIZE_W-1:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic [           3:0] m_axi_arregion,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [    RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Link observation
    output logic overflow,
    output logic credit_error
);

  localparam int unsigned DELAY = 12;
  localparam int unsigned LINK_POOLS = 4;
  localparam int unsigned CREDITS = 128;
  localparam int unsigned CRD_CNT_W = 9;

  logic      [    A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_valid;
  qd_txfit_t [    A_SRCS-1:0][FIT_VIEWS-1:0] ax_pk_fit;
  qd_txmsg_t [    A_SRCS-1:0][          1:0] ax_pk_msg;
  logic      [    A_SRCS-1:0][          1:0] pk_ax_pop;
  logic      [     POOLS-1:0][          1:0] up_rx_valid;
  qd_rxent_t [     POOLS-1:0][          1:0] up_rx_ent;
  logic      [     POOLS-1:0][          1:0] up_rx_commit;
  logic      [     POOLS-1:0][          1:0] ax_crd_free;
  logic      [     POOLS-1:0][    CRD_W-1:0] ax_crd_avail;

  // Credits of A_REQ, A_WD, A_RSP and A_DAT
  logic      [LINK_POOLS-1:0][CRD_CNT_W-1:0] credit_q;
  logic                                [1:0] reinit_q;

  // Delay line of the three sources
  logic      [    A_SRCS-1:0][    DELAY-1:0] line_valid_q;
  qd_txmsg_t [    A_SRCS-1:0][    DELAY-1:0] line_msg_q;
  logic                                      wd_hold_q;
  qd_txmsg_t                                 wd_msg_q;
  logic      [          31:0]                lfsr_q;
  logic      [    A_SRCS-1:0]                send;
  qd_txfit_t [    A_SRCS-1:0]                head_fit;
  logic      [LINK_POOLS-1:0]                debit;
  logic                                      wd_late;
  logic                                      new_line;

  qd_axib u_axib (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awlock     (s_axi_awlock),
      .s_axi_awcache    (s_axi_awcache),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_awqos      (s_axi_awqos),
      .s_axi_awregion   (s_axi_awregion),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arlock     (s_axi_arlock),
      .s_axi_arcache    (s_axi_arcache),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arqos      (s_axi_arqos),
      .s_axi_arregion   (s_axi_arregion),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awregion   (m_axi_awregion),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arregion   (m_axi_arregion),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .ax_pk_valid      (ax_pk_valid),
      .ax_pk_fit        (ax_pk_fit),
      .ax_pk_msg        (ax_pk_msg),
      .pk_ax_pop        (pk_ax_pop),
      .up_rx_valid      (up_rx_valid),
      .up_rx_ent        (up_rx_ent),
      .up_rx_commit     (up_rx_commit),
      .ax_crd_free      (ax_crd_free),
      .ax_crd_avail     (ax_crd_avail),
      .ax_lsm_overflow  (overflow),
      .lsm_ax_link_reset(link_reset),
      .lsm_ax_closed    (1'b0)
  );

  // Send each source's head with a chance, when its pools have credit. The head behind the last take, which the
  // pop register holds, is the second entry shown after a take and the first otherwise.
  always_comb begin
    logic [7:0] roll;
    debit = '0;
    for (int unsigned src = 0; src < A_SRCS; src++) begin
      roll = lfsr_q[8*src+:8];
      head_fit[src] = pk_ax_pop[src][0] ? ax_pk_fit[src][1] : ax_pk_fit[src][0];
      send[src] = (pk_ax_pop[src][0] ? ax_pk_valid[src][1] : ax_pk_valid[src][0]) &&
          (roll < link_send_chance) && !link_reset && (reinit_q == '0);
      if (src == 0) begin
        send[src] = send[src] && (credit_q[0] != '0) && (!head_fit[src].line || (credit_q[1] != '0));
      end else begin
        send[src] = send[src] && (credit_q[src+1] != '0);
      end
    end
    debit[0] = send[0];
    debit[1] = send[0] && head_fit[0].line;
    debit[2] = send[1];
    debit[3] = send[2];
  end

  // Pop in the next cycle what was sent, as the packer does from its register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_ax_pop <= '0;
    end else begin
      for (int unsigned src = 0; src < A_SRCS; src++) begin
        pk_ax_pop[src] <= {1'b0, send[src]};
      end
    end
  end

  // Commit every written pair in the next cycle, as the unpacker does for an accepted flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_rx_commit <= '0;
    end else begin
      up_rx_commit <= up_rx_valid;
    end
  end

  // Deliver after the delay; a write line may come one cycle after its request
  assign wd_late  = (lfsr_q[31:24] < link_wd_late_chance);
  assign new_line = line_valid_q[0][DELAY-1] && line_msg_q[0][DELAY-1].line;

  always_comb begin
    qd_txmsg_t req_msg;
    up_rx_valid = '0;
    up_rx_ent   = '0;
    req_msg     = line_msg_q[0][DELAY-1];
    if (line_valid_q[0][DELAY-1]) begin
      up_rx_valid[POOL_A_REQ][0] = 1'b1;
      up_rx_ent[POOL_A_REQ][0].head = req_msg.head;
      up_rx_ent[POOL_A_REQ][0].mask = '1;
    end
    if (wd_hold_q) begin
      up_rx_valid[POOL_A_WD][0] = 1'b1;
      up_rx_ent[POOL_A_WD][0].data = wd_msg_q.data;
      up_rx_ent[POOL_A_WD][0].atag = wd_msg_q.atag;
    end else if (new_line && !wd_late) begin
      up_rx_valid[POOL_A_WD][0] = 1'b1;
      up_rx_ent[POOL_A_WD][0].data = req_msg.data;
      up_rx_ent[POOL_A_WD][0].atag = req_msg.atag;
    end
    if (line_valid_q[1][DELAY-1]) begin
      up_rx_valid[POOL_A_RSP][0] = 1'b1;
      up_rx_ent[POOL_A_RSP][0].head = {64'd0, line_msg_q[1][DELAY-1].head[HSLOT_W-1:0]};
    end
    if (line_valid_q[2][DELAY-1]) begin
      up_rx_valid[POOL_A_DAT][0] = 1'b1;
      up_rx_ent[POOL_A_DAT][0].head = {64'd0, line_msg_q[2][DELAY-1].head[HSLOT_W-1:0]};
      up_rx_ent[POOL_A_DAT][0].data = line_msg_q[2][DELAY-1].data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      wd_hold_q    <= 1'b0;
      lfsr_q       <= 32'h1234_5679;
      reinit_q     <= '0;
      for (int unsigned pool = 0; pool < LINK_POOLS; pool++) begin
        credit_q[pool] <= CRD_CNT_W'(CREDITS);
      end
    end else begin
      lfsr_q <= {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};
      for (int unsigned src = 0; src < A_SRCS; src++) begin
        line_valid_q[src] <= link_reset ? '0 : {line_valid_q[src][DELAY-2:0], pk_ax_pop[src][0]};
      end
      wd_hold_q <= !link_reset && new_line && (wd_hold_q || wd_late);
      // Load the credits two cycles after the link reset, when the registered free entries show the flush
      reinit_q  <= {reinit_q[0], link_reset};
      for (int unsigned pool = 0; pool < LINK_POOLS; pool++) begin
        if (reinit_q[1]) begin
          credit_q[pool] <= ax_crd_avail[POOL_A_REQ+pool];
        end else begin
          credit_q[pool] <= credit_q[pool] - CRD_CNT_W'(debit[pool]) + CRD_CNT_W'(ax_crd_free[POOL_A_REQ+pool]);
        end
      end
    end
  end

  // Read the payload of a take in the next cycle, as the oldest entry before its pop
  always_ff @(posedge clk) begin
    for (int unsigned src = 0; src < A_SRCS; src++) begin
      line_msg_q[src] <= {line_msg_q[src][DELAY-2:0], ax_pk_msg[src][0]};
    end
    if (new_line) begin
      wd_msg_q <= line_msg_q[0][DELAY-1];
    end
  end

  // A pool above its size means a lost or doubled credit
  always_comb begin
    credit_error = 1'b0;
    for (int unsigned pool = 0; pool < LINK_POOLS; pool++) begin
      if (credit_q[pool] > CRD_CNT_W'(CREDITS)) begin
        credit_error = 1'b1;
      end
    end
  end

endmodule
