// Tag registers, counters and fault ring

module qd_flt_tag
  import qd_pkg::*;
  import qd_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access from the APB decode
    input  logic                  reg_wr,
    input  logic [APB_ADDR_W-1:0] reg_addr,
    input  logic [          31:0] reg_wdata,
    input  logic [          31:0] reg_wmask,
    output logic                  reg_hit,
    output logic [          31:0] reg_rdata,

    // Tag path
    output qd_tag_cfg_t       flt_tag_cfg,
    output logic              flt_tc_rop_valid,
    output qd_tag_rop_t       flt_tc_rop,
    input  logic              tc_flt_rop_busy,
    input  logic        [1:0] tx_flt_fault_valid,
    input  qd_fault_t   [1:0] tx_flt_fault,
    input  qd_tx_evt_t        tx_flt_evt,
    input  qd_tc_evt_t        tc_flt_evt,

    // Interrupt sources for bits 8 to 13
    output logic [5:0] tag_irq_set
);

  localparam logic [APB_ADDR_W-1:0] REG_TAG_CTRL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_PROT_BASE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_PROT_LIMIT = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_CARVE_BASE = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_RANGE_BASE = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_RANGE_LIMIT = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_RANGE_CMD = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_RANGE_STATUS = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_COUNT = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_OVERFLOW = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h12C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO2 = 12'h134;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_POP = 12'h138;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_BASE = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_DAMAGED = 12'h158;

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned RING_COUNT_W = $clog2(FLT_ENTRIES + 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Counter indices
  localparam int unsigned CNT_TAG_MISM = 0;
  localparam int unsigned CNT_TAG_CORR = 1;
  localparam int unsigned CNT_TAG_UNCORR = 2;
  localparam int unsigned CNT_TAG_BADOP = 3;
  localparam int unsigned CNT_TL_READ = 4;
  localparam int unsigned CNT_TL_WRITE = 5;

  // Interrupt bits, counted from bit 8
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_FAULT_LOST = 1;
  localparam int unsigned IRQ_TAG_CORR = 2;
  localparam int unsigned IRQ_TAG_UNCORR = 3;
  localparam int unsigned IRQ_RANGE_DONE = 4;
  localparam int unsigned IRQ_TABLE_FULL = 5;

  logic      [             1:0]            ctrl_q;
  logic      [     RANGE_W-1:0]            prot_base_q;
  logic      [     RANGE_W-1:0]            prot_limit_q;
  logic      [     RANGE_W-1:0]            carve_base_q;
  logic      [     RANGE_W-1:0]            range_base_q;
  logic      [     RANGE_W-1:0]            range_limit_q;
  logic                                    rop_valid_q;
  qd_rop_e                                 rop_op_q;
  logic                                    range_done_q;
  logic      [TC_DMG_COUNT_W-1:0]          range_damaged_q;
  logic      [    COUNTERS-1:0][CNT_W-1:0] cnt_q;
  logic      [    COUNTERS-1:0][      2:0] cnt_add_q;
  logic      [       CNT_W-1:0]            overflow_q;
  logic      [             1:0]            overflow_add_q;
  logic                                    overflow_clr;

  logic                                    busy;
  logic                                    cmd_write;
  logic                                    cmd_take;
  logic                                    pop;
  logic      [RING_COUNT_W-1:0]            ring_count;
  logic                                    head_valid;
  qd_flt_rec_t                             head;
  qd_flt_rec_t                             shown;
  logic                                    written;
  logic      [             2:0]            dropped;
  logic      [    COUNTERS-1:0][      2:0] cnt_add;
  logic      [    COUNTERS-1:0]            cnt_clr;

  function automatic logic [2:0] lane_count(logic [3:0] lanes);
    lane_count = 3'(lanes[0]) + 3'(lanes[1]) + 3'(lanes[2]) + 3'(lanes[3]);
  endfunction

  function automatic logic [CNT_W-1:0] saturate_add(logic [CNT_W-1:0] value, logic [2:0] add);
    logic [CNT_W:0] sum;
    sum = {1'b0, value} + (CNT_W + 1)'(add);
    saturate_add = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  function automatic logic [RANGE_W-1:0] merge(logic [RANGE_W-1:0] old, logic [31:0] data,
                                               logic [31:0] mask);
    merge = (old & ~mask) | (data & mask);
  endfunction

  // Read the tag registers and the oldest record, which reads as zero while the ring is empty
  assign shown = head_valid ? head : '0;

  always_comb begin
    reg_hit   = 1'b1;
    reg_rdata = '0;
    case (reg_addr)
      REG_TAG_CTRL:         reg_rdata = {30'd0, ctrl_q};
      REG_TAG_PROT_BASE:    reg_rdata = prot_base_q;
      REG_TAG_PROT_LIMIT:   reg_rdata = prot_limit_q;
      REG_TAG_CARVE_BASE:   reg_rdata = carve_base_q;
      REG_TAG_RANGE_BASE:   reg_rdata = range_base_q;
      REG_TAG_RANGE_LIMIT:  reg_rdata = range_limit_q;
      REG_TAG_RANGE_CMD:    reg_rdata = '0;
      REG_TAG_RANGE_STATUS: reg_rdata = {19'd0, range_damaged_q, 6'd0, range_done_q, busy};
      REG_FAULT_COUNT:      reg_rdata = 32'(ring_count);
      REG_FAULT_OVERFLOW:   reg_rdata = overflow_q;
      REG_FAULT_ADDR_LO:    reg_rdata = {shown.fault.laddr[25:0], 2'd0, shown.fault.gfail};
      REG_FAULT_ADDR_HI:    reg_rdata = {16'd0, shown.fault.laddr[LADDR_W-1:26]};
      REG_FAULT_INFO:
      reg_rdata = {shown.fault.opcode, shown.fault.atag, shown.fault.ptag, shown.fault.id};
      REG_FAULT_INFO2: begin
        reg_rdata = {16'd0, shown.words, 1'b0, shown.not_held, shown.set_only, shown.cache,
                     shown.fault.uncorr, shown.fault.sync, shown.fault.tagop};
      end
      REG_FAULT_POP:        reg_rdata = '0;
      REG_TAG_DAMAGED:      reg_rdata = 32'(tc_flt_evt.damaged_words);
      default: begin
        if (reg_addr[APB_ADDR_W-1:5] == REG_CNT_TAG_BASE[APB_ADDR_W-1:5] && reg_addr[1:0] == 2'd0 &&
            reg_addr[4:2] < 3'(COUNTERS)) begin
          for (int unsigned c = 0; c < COUNTERS; c++) begin
            if (reg_addr[4:2] == 3'(c)) begin
              reg_rdata = cnt_q[c];
            end
          end
        end else begin
          reg_hit = 1'b0;
        end
      end
    endcase
  end

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q        <= '0;
      prot_base_q   <= '0;
      prot_limit_q  <= '0;
      carve_base_q  <= '0;
      range_base_q  <= '0;
      range_limit_q <= '0;
    end else if (reg_wr) begin
      case (reg_addr)
        REG_TAG_CTRL: ctrl_q <= (ctrl_q & ~reg_wmask[1:0]) | (reg_wdata[1:0] & reg_wmask[1:0]);
        REG_TAG_PROT_BASE: prot_base_q <= merge(prot_base_q, reg_wdata, reg_wmask);
        REG_TAG_PROT_LIMIT: prot_limit_q <= merge(prot_limit_q, reg_wdata, reg_wmask);
        REG_TAG_CARVE_BASE: carve_base_q <= merge(carve_base_q, reg_wdata, reg_wmask);
        REG_TAG_RANGE_BASE: range_base_q <= merge(range_base_q, reg_wdata, reg_wmask);
        REG_TAG_RANGE_LIMIT: range_limit_q <= merge(range_limit_q, reg_wdata, reg_wmask);
        default: ;
      endcase
    end
  end

  assign flt_tag_cfg.enable = ctrl_q[0];
  assign flt_tag_cfg.sync = ctrl_q[1];
  assign flt_tag_cfg.prot_base = prot_base_q;
  assign flt_tag_cfg.prot_limit = prot_limit_q;
  assign flt_tag_cfg.carve_base = carve_base_q;

  // Start a range operation only while none runs; the start pulse counts as busy
  assign busy = tc_flt_rop_busy || rop_valid_q;
  assign cmd_write = reg_wr && reg_addr == REG_TAG_RANGE_CMD && reg_wmask[0];
  assign cmd_take = cmd_write && !busy && reg_wdata[1:0] != ROP_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rop_valid_q     <= 1'b0;
      rop_op_q        <= ROP_NONE;
      range_done_q    <= 1'b0;
      range_damaged_q <= '0;
    end else begin
      if (tc_flt_evt.range_done) begin
        range_damaged_q <= tc_flt_evt.damaged_words;
      end
      rop_valid_q <= cmd_take;
      if (cmd_take) begin
        rop_op_q <= qd_rop_e'(reg_wdata[1:0]);
      end
      if (cmd_take) begin
        range_done_q <= 1'b0;
      end else if (tc_flt_evt.range_done) begin
        range_done_q <= 1'b1;
      end
    end
  end

  assign flt_tc_rop_valid = rop_valid_q;
  assign flt_tc_rop.op = rop_op_q;
  assign flt_tc_rop.base = range_base_q;
  assign flt_tc_rop.limit = range_limit_q;

  // Turn a record of the tag cache into a line address, a cycle after it arrives. The add is split and
  // its upper half is chosen by the lower half's carry, because synthesis built it as one ripple chain of
  // 32 full adders that filled the cycle.
  localparam int unsigned ADD_SPLIT = 24;
  localparam int unsigned ADD_HIGH_W = LADDR_W - ADD_SPLIT;

  logic                  cache_valid_q;
  qd_flt_rec_t           cache_record_q;
  logic [   LADDR_W-1:0] cache_base;
  logic [   LADDR_W-1:0] cache_offset;
  logic [   ADD_SPLIT:0] cache_low;
  logic [ADD_HIGH_W-1:0] cache_high_plain;
  logic [ADD_HIGH_W-1:0] cache_high_carry;
  logic [   LADDR_W-1:0] cache_laddr;

  assign cache_base       = {prot_base_q, (RANGE_LSB - 6)'(0)};
  assign cache_offset     = {tc_flt_evt.fault.tline, TCHUNK_W'(0)};
  assign cache_low        = {1'b0, cache_base[ADD_SPLIT-1:0]} + {1'b0, cache_offset[ADD_SPLIT-1:0]};
  assign cache_high_plain = cache_base[LADDR_W-1:ADD_SPLIT] + cache_offset[LADDR_W-1:ADD_SPLIT];
  assign cache_high_carry = cache_base[LADDR_W-1:ADD_SPLIT] + cache_offset[LADDR_W-1:ADD_SPLIT] +
      ADD_HIGH_W'(1);
  assign cache_laddr      = {cache_low[ADD_SPLIT] ? cache_high_carry : cache_high_plain,
                             cache_low[ADD_SPLIT-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q <= 1'b0;
    end else begin
      cache_valid_q <= tc_flt_evt.fault_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_flt_evt.fault_valid) begin
      cache_record_q              <= '0;
      cache_record_q.fault.laddr  <= cache_laddr;
      cache_record_q.fault.uncorr <= 1'b1;
      cache_record_q.cache        <= 1'b1;
      cache_record_q.set_only     <= tc_flt_evt.fault.set_only;
      cache_record_q.not_held     <= tc_flt_evt.fault.not_held;
      cache_record_q.words        <= tc_flt_evt.fault.words;
    end
  end

  // Fault ring
  logic        [2:0] ring_valid;
  qd_flt_rec_t [2:0] ring_record;

  always_comb begin
    ring_valid  = {cache_valid_q, tx_flt_fault_valid};
    ring_record = '0;
    for (int l = 0; l < 2; l++) begin
      ring_record[l].fault = tx_flt_fault[l];
    end
    ring_record[2] = cache_record_q;
  end

  assign pop = reg_wr && reg_addr == REG_FAULT_POP;

  qd_flt_ring u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ring_valid),
      .in_record (ring_record),
      .pop       (pop),
      .count     (ring_count),
      .head_valid(head_valid),
      .head      (head),
      .written   (written),
      .dropped   (dropped)
  );

  // Saturating counters; a write clears and wins over events in the same cycle
  always_comb begin
    cnt_add                 = '0;
    cnt_add[CNT_TAG_MISM]   = lane_count({2'b00, tx_flt_evt.mismatch});
    cnt_add[CNT_TAG_CORR]   = lane_count(tc_flt_evt.corrected);
    cnt_add[CNT_TAG_UNCORR] = 3'(tc_flt_evt.uncorrectable);
    cnt_add[CNT_TAG_BADOP]  = lane_count({2'b00, tx_flt_evt.badop});
    cnt_add[CNT_TL_READ]    = 3'(tc_flt_evt.tl_read);
    cnt_add[CNT_TL_WRITE]   = 3'(tc_flt_evt.tl_write);
    for (int unsigned idx = 0; idx < COUNTERS; idx++) begin
      cnt_clr[idx] = reg_wr && reg_addr == REG_CNT_TAG_BASE + APB_ADDR_W'(idx * 4);
    end
  end

  assign overflow_clr = reg_wr && reg_addr == REG_FAULT_OVERFLOW;

  // Register the increments ahead of the adders, which are too slow behind the tag checker's events. A
  // clear drops the increments of its own cycle and of the one before, so that a counter still holds
  // exactly the events after the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_add_q      <= '0;
      overflow_add_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < COUNTERS; idx++) begin
        cnt_add_q[idx] <= cnt_clr[idx] ? 3'd0 : cnt_add[idx];
      end
      overflow_add_q <= overflow_clr ? 2'd0 : 2'(lane_count({1'b0, dropped}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q      <= '0;
      overflow_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < COUNTERS; idx++) begin
        if (cnt_clr[idx]) begin
          cnt_q[idx] <= '0;
        end else if (cnt_add_q[idx] != '0) begin
          cnt_q[idx] <= saturate_add(cnt_q[idx], cnt_add_q[idx]);
        end
      end
      if (overflow_clr) begin
        overflow_q <= '0;
      end else if (overflow_add_q != '0) begin
        overflow_q <= saturate_add(overflow_q, 3'(overflow_add_q));
      end
    end
  end

  // Interrupt sources
  assign tag_irq_set[IRQ_FAULT]      = written;
  assign tag_irq_set[IRQ_FAULT_LOST] = dropped != '0;
  assign tag_irq_set[IRQ_TAG_CORR]   = tc_flt_evt.corrected != '0;
  assign tag_irq_set[IRQ_TAG_UNCORR] = tc_flt_evt.uncorrectable;
  assign tag_irq_set[IRQ_RANGE_DONE] = tc_flt_evt.range_done;
  assign tag_irq_set[IRQ_TABLE_FULL] = tc_flt_evt.table_full;

endmodule
