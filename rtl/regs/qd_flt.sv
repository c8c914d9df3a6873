// Link registers, error counters and interrupt

module qd_flt
  import qd_pkg::*;
  import qd_tag_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  role,

  // APB4
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,
  output logic                  irq,

  // Configuration and status
  output qd_cfg_t               flt_cfg,
  input  qd_ls_sts_t            lsm_flt_sts,
  input  qd_ls_evt_t            lsm_flt_evt,
  input  qd_rp_evt_t            rp_flt_evt,

  // Tag path
  output qd_tag_cfg_t           flt_tag_cfg,
  output logic                  flt_tc_rop_valid,
  output qd_tag_rop_t           flt_tc_rop,
  input  logic                  tc_flt_rop_busy,
  input  logic [1:0]            tx_flt_fault_valid,
  input  qd_fault_t [1:0]       tx_flt_fault,
  input  qd_tx_evt_t            tx_flt_evt,
  input  qd_tc_evt_t            tc_flt_evt
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_TIMEOUT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_RETRAIN_LIMIT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ARB_WEIGHT_PROTO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ARB_WEIGHT_COH = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LP_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LP_IDLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LP_DRAIN = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LP_STATUS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h084;

  localparam int unsigned COUNTERS = 10;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned IRQS = 14;

  localparam logic [15:0] ID_CODE = 16'h0D2D;
  localparam logic [7:0] ID_VERSION = 8'd1;

  // Counter indices
  localparam int unsigned CNT_CRC_ERR_H0 = 0;
  localparam int unsigned CNT_CRC_ERR_H1 = 1;
  localparam int unsigned CNT_NAK_SENT = 2;
  localparam int unsigned CNT_NAK_RCVD = 3;
  localparam int unsigned CNT_REPLAY = 4;
  localparam int unsigned CNT_TIMER = 5;
  localparam int unsigned CNT_RETRAIN = 6;
  localparam int unsigned CNT_LINK_RESET = 7;
  localparam int unsigned CNT_PROTO_ERR = 8;
  localparam int unsigned CNT_RB_CORR = 9;

  // Interrupt bits
  localparam int unsigned IRQ_FATAL = 0;
  localparam int unsigned IRQ_LINK_RESET = 1;
  localparam int unsigned IRQ_RETRAIN = 2;
  localparam int unsigned IRQ_RB_CORR = 3;
  localparam int unsigned IRQ_LINK_UP = 4;
  localparam int unsigned IRQ_TAG_LSB = 8;
  localparam int unsigned IRQ_TAG_BITS = 6;
  localparam int unsigned IRQ_LP = 5;

  logic                              apb_open_q;
  logic                              apb_access;
  logic                              apb_wr;
  logic                              apb_rd;
  logic                              addr_hit;
  logic [31:0]                       wmask;
  logic [31:0]                       rdata;

  logic [15:0]                       rp_timeout_q;
  logic [3:0]                        retrain_limit_q;
  logic [PROTOS-1:0][WEIGHT_W-1:0]   weight_proto_q;
  logic [C_SRCS-1:0][WEIGHT_W-1:0]   weight_coh_q;
  logic                              sw_retrain_q;
  logic                              sw_link_reset_q;
  logic                              lp_req_q;
  logic                              lp_wake_q;
  logic [15:0]                       lp_idle_q;
  logic [15:0]                       lp_drain_q;
  logic [COUNTERS-1:0][CNT_W-1:0]    cnt_q;
  logic [COUNTERS-1:0]               cnt_inc;
  logic [COUNTERS-1:0]               cnt_clr;
  logic [IRQS-1:0]                   irq_status_q;
  logic [IRQS-1:0]                   irq_enable_q;
  logic [IRQS-1:0]                   irq_set;
  logic                              irq_q;
  logic                              tag_hit;
  logic [31:0]                       tag_rdata;
  logic [IRQ_TAG_BITS-1:0]           tag_irq_set;

  // Open the port at the first edge out of reset, like the registered readies of the other ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_open_q <= 1'b0;
    end else if (!apb_open_q) begin
      apb_open_q <= 1'b1;
    end
  end

  // Decode the access phase that completes in this cycle
  assign apb_access = apb_psel && apb_penable && apb_open_q;
  assign apb_wr     = apb_access && apb_pwrite;
  assign apb_rd     = apb_access && !apb_pwrite;

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      wmask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  always_comb begin
    addr_hit = 1'b1;
    rdata    = '0;
    case (apb_paddr)
      REG_ID:               rdata = {ID_CODE, ID_VERSION, 7'd0, role};
      REG_LINK_CTRL:        rdata = '0;
      REG_LINK_STATUS: begin
        rdata[3:0]   = lsm_flt_sts.state;
        rdata[4]     = lsm_flt_sts.link_up;
        rdata[5]     = lsm_flt_sts.width_x8;
        rdata[11:8]  = lsm_flt_sts.epoch;
        rdata[15:12] = lsm_flt_sts.last_fatal;
      end
      REG_REPLAY_TIMEOUT:   rdata = {16'd0, rp_timeout_q};
      REG_RETRAIN_LIMIT:    rdata = {28'd0, retrain_limit_q};
      REG_ARB_WEIGHT_PROTO: rdata = {20'd0, weight_proto_q};
      REG_ARB_WEIGHT_COH:   rdata = {16'd0, weight_coh_q};
      REG_LP_CTRL:          rdata = '0;
      REG_LP_IDLE:          rdata = {16'd0, lp_idle_q};
      REG_LP_DRAIN:         rdata = {16'd0, lp_drain_q};
      REG_LP_STATUS: begin
        rdata[2:0] = lsm_flt_sts.lp_result;
        rdata[8]   = lsm_flt_sts.state == LS_LP_DRAIN;
        rdata[9]   = lsm_flt_sts.state == LS_LP;
      end
      REG_IRQ_STATUS:       rdata = {{(32 - IRQS) {1'b0}}, irq_status_q};
      REG_IRQ_ENABLE:       rdata = {{(32 - IRQS) {1'b0}}, irq_enable_q};
      default: begin
        if (apb_paddr[APB_ADDR_W-1:6] == REG_CNT_BASE[APB_ADDR_W-1:6] && apb_paddr[1:0] == 2'd0 &&
            apb_paddr[5:2] < 4'(COUNTERS)) begin
          for (int unsigned c = 0; c < COUNTERS; c++) begin
            if (apb_paddr[5:2] == 4'(c)) begin
              rdata = cnt_q[c];
            end
          end
        end else if (tag_hit) begin
          rdata = tag_rdata;
        end else begin
          addr_hit = 1'b0;
        end
      end
    endcase
  end

  // Respond in the access phase without wait states once open, and hold pready low in reset
  assign apb_pready  = apb_psel && apb_open_q;
  assign apb_pslverr = apb_access && !addr_hit;
  assign apb_prdata  = apb_rd ? rdata : '0;

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_timeout_q    <= 16'd256;
      retrain_limit_q <= 4'd4;
      weight_proto_q  <= {4'd2, 4'd2, 4'd4};
      weight_coh_q    <= {4'd4, 4'd2, 4'd1, 4'd2};
      lp_idle_q       <= 16'd0;
      lp_drain_q      <= 16'd4096;
    end else if (apb_wr) begin
      case (apb_paddr)
        REG_REPLAY_TIMEOUT: begin
          rp_timeout_q <= (rp_timeout_q & ~wmask[15:0]) | (apb_pwdata[15:0] & wmask[15:0]);
        end
        REG_RETRAIN_LIMIT: begin
          retrain_limit_q <= (retrain_limit_q & ~wmask[3:0]) | (apb_pwdata[3:0] & wmask[3:0]);
        end
        REG_ARB_WEIGHT_PROTO: begin
          weight_proto_q <= (weight_proto_q & ~wmask[11:0]) | (apb_pwdata[11:0] & wmask[11:0]);
        end
        REG_ARB_WEIGHT_COH: begin
          weight_coh_q <= (weight_coh_q & ~wmask[15:0]) | (apb_pwdata[15:0] & wmask[15:0]);
        end
        REG_LP_IDLE: begin
          lp_idle_q <= (lp_idle_q & ~wmask[15:0]) | (apb_pwdata[15:0] & wmask[15:0]);
        end
        REG_LP_DRAIN: begin
          lp_drain_q <= (lp_drain_q & ~wmask[15:0]) | (apb_pwdata[15:0] & wmask[15:0]);
        end
        default: ;
      endcase
    end
  end

  // Self-clearing control pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_retrain_q    <= 1'b0;
      sw_link_reset_q <= 1'b0;
      lp_req_q        <= 1'b0;
      lp_wake_q       <= 1'b0;
    end else begin
      sw_retrain_q    <= apb_wr && apb_paddr == REG_LINK_CTRL && apb_pstrb[0] && apb_pwdata[0];
      sw_link_reset_q <= apb_wr && apb_paddr == REG_LINK_CTRL && apb_pstrb[0] && apb_pwdata[1];
      lp_req_q        <= apb_wr && apb_paddr == REG_LP_CTRL && apb_pstrb[0] && apb_pwdata[0];
      lp_wake_q       <= apb_wr && apb_paddr == REG_LP_CTRL && apb_pstrb[0] && apb_pwdata[1];
    end
  end

  always_comb begin
    flt_cfg               = '0;
    flt_cfg.rp_timeout    = rp_timeout_q;
    flt_cfg.retrain_limit = retrain_limit_q;
    flt_cfg.sw_retrain    = sw_retrain_q;
    flt_cfg.sw_link_reset = sw_link_reset_q;
    flt_cfg.lp_req        = lp_req_q;
    flt_cfg.lp_wake       = lp_wake_q;
    flt_cfg.lp_idle       = lp_idle_q;
    flt_cfg.lp_drain      = lp_drain_q;
    flt_cfg.weight_proto  = weight_proto_q;
    flt_cfg.weight_coh    = weight_coh_q;
  end

  // Map events to counters
  always_comb begin
    cnt_inc                 = '0;
    cnt_inc[CNT_CRC_ERR_H0] = rp_flt_evt.crc_err_h0;
    cnt_inc[CNT_CRC_ERR_H1] = rp_flt_evt.crc_err_h1;
    cnt_inc[CNT_NAK_SENT]   = lsm_flt_evt.nak_sent;
    cnt_inc[CNT_NAK_RCVD]   = rp_flt_evt.nak_rcvd;
    cnt_inc[CNT_REPLAY]     = rp_flt_evt.replay;
    cnt_inc[CNT_TIMER]      = rp_flt_evt.timer_expiry;
    cnt_inc[CNT_RETRAIN]    = lsm_flt_evt.retrain;
    cnt_inc[CNT_LINK_RESET] = lsm_flt_evt.link_reset;
    cnt_inc[CNT_PROTO_ERR]  = lsm_flt_evt.proto_err || lsm_flt_evt.crd_overflow;
    cnt_inc[CNT_RB_CORR]    = rp_flt_evt.rb_corrected;
  end

  always_comb begin
    for (int unsigned idx = 0; idx < COUNTERS; idx++) begin
      cnt_clr[idx] = apb_wr && apb_paddr == REG_CNT_BASE + APB_ADDR_W'(idx * 4);
    end
  end

  // Saturating counters; a write clears and wins over an event in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < COUNTERS; idx++) begin
        if (cnt_clr[idx]) begin
          cnt_q[idx] <= '0;
        end else if (cnt_inc[idx] && cnt_q[idx] != {CNT_W{1'b1}}) begin
          cnt_q[idx] <= cnt_q[idx] + CNT_W'(1);
        end
      end
    end
  end

  // Interrupt sources
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_FATAL]      = lsm_flt_evt.link_reset && lsm_flt_sts.last_fatal != FATAL_NONE;
    irq_set[IRQ_LINK_RESET] = lsm_flt_evt.link_reset;
    irq_set[IRQ_RETRAIN]    = lsm_flt_evt.retrain;
    irq_set[IRQ_RB_CORR]    = rp_flt_evt.rb_corrected;
    irq_set[IRQ_LINK_UP]    = lsm_flt_evt.link_up;
    irq_set[IRQ_TAG_LSB+:IRQ_TAG_BITS] = tag_irq_set;
    irq_set[IRQ_LP]         = lsm_flt_evt.lp;
  end

  // Status is write-one-to-clear; a new event in the same cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (apb_wr && apb_paddr == REG_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~(apb_pwdata[IRQS-1:0] & wmask[IRQS-1:0])) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (apb_wr && apb_paddr == REG_IRQ_ENABLE) begin
        irq_enable_q <= (irq_enable_q & ~wmask[IRQS-1:0]) | (apb_pwdata[IRQS-1:0] & wmask[IRQS-1:0]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Tag registers, counters and fault ring
  qd_flt_tag u_tag (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_wr            (apb_wr),
    .reg_addr          (apb_paddr),
    .reg_wdata         (apb_pwdata),
    .reg_wmask         (wmask),
    .reg_hit           (tag_hit),
    .reg_rdata         (tag_rdata),
    .flt_tag_cfg       (flt_tag_cfg),
    .flt_tc_rop_valid  (flt_tc_rop_valid),
    .flt_tc_rop        (flt_tc_rop),
    .tc_flt_rop_busy   (tc_flt_rop_busy),
    .tx_flt_fault_valid(tx_flt_fault_valid),
    .tx_flt_fault      (tx_flt_fault),
    .tx_flt_evt        (tx_flt_evt),
    .tc_flt_evt        (tc_flt_evt),
    .tag_irq_set       (tag_irq_set)
  );

  // Protection attributes are accepted and not checked; the other events reach software through the status
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, lsm_flt_evt.retrain_fail,
                           lsm_flt_evt.peer_reset, rp_flt_evt.retrain_req, rp_flt_evt.rb_uncorrectable};

endmodule
