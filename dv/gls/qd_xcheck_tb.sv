// Control outputs known after reset

`timescale 1ns / 1ps

module qd_xcheck_tb;
  import qd_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 2000;
  localparam int unsigned DIES = 2;
  localparam int unsigned LINK_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic link_up;
  int unsigned link_wait;

  // Outputs of each die
  logic [HALF_W-1:0] phy_tx_data[DIES];
  logic [SB_W-1:0] sb_tx_msg[DIES];
  logic [DIES-1:0] phy_tx_valid;
  logic [DIES-1:0] phy_retrain_req;
  logic [DIES-1:0] phy_retrain_ack;
  logic [DIES-1:0] sb_tx_valid;
  logic [DIES-1:0] rq_req_ready;
  logic [DIES-1:0] rq_snp_valid;
  logic [1:0] rq_cmp_valid[DIES];
  logic [DIES-1:0] rq_srsp_ready;
  logic [1:0] rq_rdat_valid[DIES];
  logic [DIES-1:0] rq_sdat_ready;
  logic [1:0] mc_req_valid[DIES];
  logic [DIES-1:0] mc_snp_ready;
  logic [DIES-1:0] mc_cmp_ready;
  logic [1:0] mc_srsp_valid[DIES];
  logic [DIES-1:0] mc_rdat_ready;
  logic [1:0] mc_sdat_valid[DIES];
  logic [DIES-1:0] tl_req_valid;
  logic [DIES-1:0] tl_rdata_ready;
  logic [DIES-1:0] tl_wrsp_ready;
  logic [DIES-1:0] s_axi_awready;
  logic [DIES-1:0] s_axi_wready;
  logic [DIES-1:0] s_axi_bvalid;
  logic [DIES-1:0] s_axi_arready;
  logic [DIES-1:0] s_axi_rvalid;
  logic [DIES-1:0] m_axi_awvalid;
  logic [DIES-1:0] m_axi_wvalid;
  logic [DIES-1:0] m_axi_bready;
  logic [DIES-1:0] m_axi_arvalid;
  logic [DIES-1:0] m_axi_rready;
  logic [DIES-1:0] st_in_ready;
  logic [DIES-1:0] st_out_valid;
  logic [DIES-1:0] apb_pready;
  logic [DIES-1:0] apb_pslverr;
  logic [DIES-1:0] irq;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Two dies, host and home, with the PHY and the sideband of each joined to the other
  for (genvar die = 0; die < DIES; die++) begin : g_die
    qd_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .role_home      (die == 1),
      .phy_tx_data    (phy_tx_data[die]),
      .phy_tx_valid   (phy_tx_valid[die]),
      .phy_rx_data    (phy_tx_data[DIES-1-die]),
      .phy_rx_valid   (phy_tx_valid[DIES-1-die]),
      .phy_link_up    (link_up),
      .phy_width_x8   (1'b0),
      .phy_retrain_req(phy_retrain_req[die]),
      .phy_retrain_ack(phy_retrain_ack[die]),
      .sb_tx_msg      (sb_tx_msg[die]),
      .sb_tx_valid    (sb_tx_valid[die]),
      .sb_tx_ready    (1'b1),
      .sb_rx_msg      (sb_tx_msg[DIES-1-die]),
      .sb_rx_valid    (sb_tx_valid[DIES-1-die]),
      .rq_req_valid   ('0),
      .rq_req_ready   (rq_req_ready[die]),
      .rq_req         ('0),
      .rq_snp_valid   (rq_snp_valid[die]),
      .rq_snp_ready   (1'b1),
      .rq_snp         (),
      .rq_cmp_valid   (rq_cmp_valid[die]),
      .rq_cmp_ready   (1'b1),
      .rq_cmp         (),
      .rq_srsp_valid  ('0),
      .rq_srsp_ready  (rq_srsp_ready[die]),
      .rq_srsp        ('0),
      .rq_rdat_valid  (rq_rdat_valid[die]),
      .rq_rdat_ready  (1'b1),
      .rq_rdat        (),
      .rq_sdat_valid  ('0),
      .rq_sdat_ready  (rq_sdat_ready[die]),
      .rq_sdat        ('0),
      .mc_req_valid   (mc_req_valid[die]),
      .mc_req_ready   (1'b1),
      .mc_req         (),
      .mc_snp_valid   (1'b0),
      .mc_snp_ready   (mc_snp_ready[die]),
      .mc_snp         ('0),
      .mc_cmp_valid   ('0),
      .mc_cmp_ready   (mc_cmp_ready[die]),
      .mc_cmp         ('0),
      .mc_srsp_valid  (mc_srsp_valid[die]),
      .mc_srsp_ready  (1'b1),
      .mc_srsp        (),
      .mc_rdat_valid  ('0),
      .mc_rdat_ready  (mc_rdat_ready[die]),
      .mc_rdat        ('0),
      .mc_sdat_valid  (mc_sdat_valid[die]),
      .mc_sdat_ready  (1'b1),
      .mc_sdat        (),
      .tl_req_valid   (tl_req_valid[die]),
      .tl_req_ready   (1'b1),
      .tl_req_write   (),
      .tl_req_addr    (),
      .tl_req_data    (),
      .tl_rdata_valid (1'b0),
      .tl_rdata_ready (tl_rdata_ready[die]),
      .tl_rdata       ('0),
      .tl_wrsp_valid  (1'b0),
      .tl_wrsp_ready  (tl_wrsp_ready[die]),
      .s_axi_awvalid  (1'b0),
      .s_axi_awready  (s_axi_awready[die]),
      .s_axi_awid     ('0),
      .s_axi_awaddr   ('0),
      .s_axi_awlen    ('0),
      .s_axi_awsize   ('0),
      .s_axi_awburst  ('0),
      .s_axi_wvalid   (1'b0),
      .s_axi_wready   (s_axi_wready[die]),
      .s_axi_wdata    ('0),
      .s_axi_wstrb    ('0),
      .s_axi_wlast    (1'b0),
      .s_axi_bvalid   (s_axi_bvalid[die]),
      .s_axi_bready   (1'b1),
      .s_axi_bid      (),
      .s_axi_bresp    (),
      .s_axi_arvalid  (1'b0),
      .s_axi_arready  (s_axi_arready[die]),
      .s_axi_arid     ('0),
      .s_axi_araddr   ('0),
      .s_axi_arlen    ('0),
      .s_axi_arsize   ('0),
      .s_axi_arburst  ('0),
      .s_axi_rvalid   (s_axi_rvalid[die]),
      .s_axi_rready   (1'b1),
      .s_axi_rid      (),
      .s_axi_rdata    (),
      .s_axi_rresp    (),
      .s_axi_rlast    (),
      .m_axi_awvalid  (m_axi_awvalid[die]),
      .m_axi_awready  (1'b1),
      .m_axi_awid     (),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_wvalid   (m_axi_wvalid[die]),
      .m_axi_wready   (1'b1),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (m_axi_bready[die]),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_arvalid  (m_axi_arvalid[die]),
      .m_axi_arready  (1'b1),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (m_axi_rready[die]),
      .m_axi_rid      ('0),
      .m_axi_rdata    ('0),
      .m_axi_rresp    ('0),
      .m_axi_rlast    (1'b0),
      .st_in_valid    (1'b0),
      .st_in_ready    (st_in_ready[die]),
      .st_in_data     ('0),
      .st_in_last     (1'b0),
      .st_in_bytes    ('0),
      .st_out_valid   (st_out_valid[die]),
      .st_out_ready   (1'b1),
      .st_out_data    (),
      .st_out_last    (),
      .st_out_bytes   (),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      ('0),
      .apb_pwdata     ('0),
      .apb_pstrb      ('0),
      .apb_pprot      ('0),
      .apb_prdata     (),
      .apb_pready     (apb_pready[die]),
      .apb_pslverr    (apb_pslverr[die]),
      .irq            (irq[die])
    );

  end

  // Bring the link up a while after reset, and take it down for a while on every retrain request. A link that
  // is already up at the release would be held idle until it falls, so the dies would send no half.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up         <= 1'b0;
      link_wait       <= LINK_CYCLES;
      phy_retrain_ack <= '0;
    end else begin
      phy_retrain_ack <= '0;
      if (link_up && (phy_retrain_req != '0)) begin
        link_up         <= 1'b0;
        link_wait       <= LINK_CYCLES;
        phy_retrain_ack <= phy_retrain_req;
      end else if (link_wait != 0) begin
        link_wait <= link_wait - 1;
      end else begin
        link_up <= 1'b1;
      end
    end
  end

  // Gather the control outputs of one die by name
  function automatic bit control_known(int die, output string name);
    logic [63:0] value;
    string names[$];
    logic [1:0] values[$];
    names = '{"phy_tx_valid", "phy_retrain_req", "sb_tx_valid", "rq_req_ready", "rq_snp_valid", "rq_cmp_valid",
              "rq_srsp_ready", "rq_rdat_valid", "rq_sdat_ready", "mc_req_valid", "mc_snp_ready", "mc_cmp_ready",
              "mc_srsp_valid", "mc_rdat_ready", "mc_sdat_valid", "tl_req_valid", "tl_rdata_ready", "tl_wrsp_ready",
              "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid", "m_axi_awvalid",
              "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready", "st_in_ready", "st_out_valid",
              "apb_pready", "apb_pslverr", "irq"};
    values = '{{1'b0, phy_tx_valid[die]}, {1'b0, phy_retrain_req[die]}, {1'b0, sb_tx_valid[die]},
               {1'b0, rq_req_ready[die]}, {1'b0, rq_snp_valid[die]}, rq_cmp_valid[die], {1'b0, rq_srsp_ready[die]},
               rq_rdat_valid[die], {1'b0, rq_sdat_ready[die]}, mc_req_valid[die], {1'b0, mc_snp_ready[die]},
               {1'b0, mc_cmp_ready[die]}, mc_srsp_valid[die], {1'b0, mc_rdat_ready[die]}, mc_sdat_valid[die],
               {1'b0, tl_req_valid[die]}, {1'b0, tl_rdata_ready[die]}, {1'b0, tl_wrsp_ready[die]},
               {1'b0, s_axi_awready[die]}, {1'b0, s_axi_wready[die]}, {1'b0, s_axi_bvalid[die]},
               {1'b0, s_axi_arready[die]}, {1'b0, s_axi_rvalid[die]}, {1'b0, m_axi_awvalid[die]},
               {1'b0, m_axi_wvalid[die]}, {1'b0, m_axi_bready[die]}, {1'b0, m_axi_arvalid[die]},
               {1'b0, m_axi_rready[die]}, {1'b0, st_in_ready[die]}, {1'b0, st_out_valid[die]},
               {1'b0, apb_pready[die]}, {1'b0, apb_pslverr[die]}, {1'b0, irq[die]}};
    foreach (values[i]) begin
      if ($isunknown(values[i])) begin
        name = names[i];
        return 0;
      end
    end
    return 1;
  endfunction

  // Hold reset, release it, and check every control output of both dies in every cycle after the release
  initial begin
    int unsigned errors;
    int unsigned sideband[DIES];
    int unsigned halves[DIES];
    string name;
    errors = 0;
    sideband = '{default: 0};
    halves = '{default: 0};
    rst_n = 1'b0;
    $display("xcheck: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("xcheck: reset released, checking %0d cycles", RUN_CYCLES);
    for (int unsigned cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(negedge clk);
      for (int die = 0; die < DIES; die++) begin
        if (!control_known(die, name)) begin
          errors++;
          if (errors <= 10) $display("xcheck: cycle %0d after release, %s die: %s is unknown", cycle,
                                     die ? "home" : "host", name);
        end
        sideband[die] += (sb_tx_valid[die] === 1'b1);
        halves[die] += (phy_tx_valid[die] === 1'b1);
      end
      if (cycle % 500 == 0) $display("xcheck: %0d cycles checked", cycle);
    end
    for (int die = 0; die < DIES; die++) begin
      $display("xcheck: %s die sent %0d sideband messages and %0d halves", die ? "home" : "host", sideband[die],
               halves[die]);
    end
    if (errors != 0) begin
      $error("xcheck: FAILED, %0d die-cycles with an unknown control output", errors);
    end else begin
      $display("xcheck: passed, every control output of both dies known in %0d cycles after reset", RUN_CYCLES);
    end
    $finish;
  end

endmodule
