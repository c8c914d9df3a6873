// Tag register and fault ring testbench

module qd_flt_tb;
  import qd_pkg::*;
  import qd_tag_pkg::*;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h084;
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
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_MISM = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_CORR = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_UNCORR = 12'h148;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_BADOP = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TL_READ = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TL_WRITE = 12'h154;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_DAMAGED = 12'h158;
  localparam logic [31:0] PROT_BASE = 32'h1234_5678;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                         rst_n;
  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic        [APB_ADDR_W-1:0] apb_paddr;
  logic        [          31:0] apb_pwdata;
  logic        [           3:0] apb_pstrb;
  logic        [          31:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;
  qd_cfg_t                      flt_cfg;
  qd_tag_cfg_t                  flt_tag_cfg;
  logic                         flt_tc_rop_valid;
  qd_tag_rop_t                  flt_tc_rop;
  logic                         tc_flt_rop_busy;
  logic        [           1:0] tx_flt_fault_valid;
  qd_fault_t   [           1:0] tx_flt_fault;
  qd_tx_evt_t                   tx_flt_evt;
  qd_tc_evt_t                   tc_flt_evt;

  int unsigned                  errors = 0;
  qd_flt_rec_t                  ring_model           [$];
  int unsigned                  lost_model = 0;
  int unsigned                  rop_pulses = 0;
  int unsigned                  pop_meets_record = 0;
  qd_tag_rop_t                  rop_seen;

  qd_flt u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .role              (ROLE_HOME),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (3'd0),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .flt_cfg           (flt_cfg),
      .lsm_flt_sts       ('0),
      .lsm_flt_evt       ('0),
      .rp_flt_evt        ('0),
      .flt_tag_cfg       (flt_tag_cfg),
      .flt_tc_rop_valid  (flt_tc_rop_valid),
      .flt_tc_rop        (flt_tc_rop),
      .tc_flt_rop_busy   (tc_flt_rop_busy),
      .tx_flt_fault_valid(tx_flt_fault_valid),
      .tx_flt_fault      (tx_flt_fault),
      .tx_flt_evt        (tx_flt_evt),
      .tc_flt_evt        (tc_flt_evt)
  );

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Count pops that meet a new record at the ports in one cycle
  always @(posedge clk) begin
    if (rst_n && apb_psel && apb_penable && apb_pwrite && apb_paddr == REG_FAULT_POP &&
        tx_flt_fault_valid[0]) begin
      pop_meets_record++;
    end
  end

  // Record range operation pulses
  always @(posedge clk) begin
    if (rst_n && flt_tc_rop_valid) begin
      rop_pulses++;
      rop_seen = flt_tc_rop;
    end
  end

  // APB4 access: setup, then access with no wait state
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    #0.5;
    if (!apb_pready) fail($sformatf("access to %h waits", addr));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    if (slverr) fail($sformatf("write to %h completes with an error", addr));
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] want,
                            input string name);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b0, addr, '0, 4'h0, rdata, slverr);
    if (slverr) fail($sformatf("%s: read completes with an error", name));
    if (rdata !== want) fail($sformatf("%s reads %h, expected %h", name, rdata, want));
  endtask

  // Offer fault records in one cycle, lane 0 first
  task automatic send_faults(input qd_fault_t first, input qd_fault_t second,
                             input int unsigned count);
    @(negedge clk);
    tx_flt_fault[0] = first;
    tx_flt_fault[1] = second;
    tx_flt_fault_valid = (count == 2) ? 2'b11 : 2'b01;
    for (int unsigned n = 0; n < count; n++) begin
      expect_record(checker_record(n == 0 ? first : second));
    end
    @(negedge clk);
    tx_flt_fault_valid = '0;
  endtask

  function automatic qd_flt_rec_t checker_record(input qd_fault_t fault);
    qd_flt_rec_t record;
    record = '0;
    record.fault = fault;
    return record;
  endfunction

  function automatic void expect_record(input qd_flt_rec_t record);
    if (ring_model.size() < FLT_ENTRIES) ring_model.push_back(record);
    else lost_model++;
  endfunction

  // The record that a fault of the tag cache becomes: the first line of its tag line, and its words
  function automatic qd_flt_rec_t cache_record(input qd_tc_fault_t fault);
    qd_flt_rec_t record;
    record = '0;
    record.fault.laddr = {PROT_BASE, 10'd0} + {fault.tline, 5'd0};
    record.fault.uncorr = 1'b1;
    record.cache = 1'b1;
    record.set_only = fault.set_only;
    record.not_held = fault.not_held;
    record.words = fault.words;
    return record;
  endfunction

  function automatic qd_tc_fault_t random_cache_fault();
    qd_tc_fault_t fault;
    fault.tline = 37'({$urandom, $urandom});
    fault.words = 8'($urandom);
    fault.set_only = 1'($urandom);
    fault.not_held = 1'($urandom);
    return fault;
  endfunction

  // Offer one fault of the tag cache, which reaches the ring a cycle later
  task automatic send_cache_fault(input qd_tc_fault_t fault);
    @(negedge clk);
    tc_flt_evt.fault_valid = 1'b1;
    tc_flt_evt.fault = fault;
    @(negedge clk);
    tc_flt_evt.fault_valid = 1'b0;
    expect_record(cache_record(fault));
  endtask

  function automatic qd_fault_t random_fault();
    qd_fault_t record;
    record.laddr = {$urandom, $urandom};
    record.gfail = 4'($urandom);
    record.id = 8'($urandom);
    record.ptag = 4'($urandom);
    record.atag = 16'($urandom);
    record.opcode = 4'($urandom);
    record.tagop = qd_tagop_e'($urandom % 4);
    record.sync = 1'($urandom);
    record.uncorr = 1'($urandom);
    return record;
  endfunction

  // Check the oldest record against the model, as software reads it
  task automatic check_head(input string name);
    qd_flt_rec_t head;
    head = (ring_model.size() != 0) ? ring_model[0] : '0;
    expect_reg(REG_FAULT_COUNT, 32'(ring_model.size()), {name, " FAULT_COUNT"});
    expect_reg(REG_FAULT_ADDR_LO, {head.fault.laddr[25:0], 2'd0, head.fault.gfail}, {name, " FAULT_ADDR_LO"});
    expect_reg(REG_FAULT_ADDR_HI, {16'd0, head.fault.laddr[41:26]}, {name, " FAULT_ADDR_HI"});
    expect_reg(REG_FAULT_INFO, {head.fault.opcode, head.fault.atag, head.fault.ptag, head.fault.id}, {
               name, " FAULT_INFO"});
    expect_reg(REG_FAULT_INFO2, {16'd0, head.words, 1'b0, head.not_held, head.set_only, head.cache,
                                 head.fault.uncorr, head.fault.sync, head.fault.tagop}, {name, " FAULT_INFO2"});
  endtask

  task automatic pulse_events(input qd_tx_evt_t tx_evt, input qd_tc_evt_t tc_evt);
    @(negedge clk);
    tx_flt_evt = tx_evt;
    tc_flt_evt = tc_evt;
    @(negedge clk);
    tx_flt_evt = '0;
    tc_flt_evt = '0;
  endtask

  initial begin
    logic        [31:0] rdata;
    logic               slverr;
    qd_tx_evt_t         tx_evt;
    qd_tc_evt_t         tc_evt;
    int unsigned        seed;
    int unsigned        base_lost;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tag register and fault ring testbench, seed %0d", seed);
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    tc_flt_rop_busy = 1'b0;
    tx_flt_fault_valid = '0;
    tx_flt_fault = '0;
    tx_flt_evt = '0;
    tc_flt_evt = '0;
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("phase: reset values and register writes");
    expect_reg(REG_ID, 32'h0D2D_0101, "ID");
    expect_reg(REG_TAG_CTRL, '0, "TAG_CTRL after reset");
    expect_reg(REG_TAG_PROT_BASE, '0, "TAG_PROT_BASE after reset");
    expect_reg(REG_TAG_RANGE_STATUS, '0, "TAG_RANGE_STATUS after reset");
    write_reg(REG_TAG_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_TAG_CTRL, 32'h3, "TAG_CTRL");
    write_reg(REG_TAG_PROT_BASE, PROT_BASE);
    write_reg(REG_TAG_PROT_LIMIT, 32'hAAAA_BBBB);
    write_reg(REG_TAG_PROT_LIMIT, 32'h0000_CC00, 4'b0010);
    write_reg(REG_TAG_CARVE_BASE, 32'h0BAD_F00D);
    expect_reg(REG_TAG_PROT_BASE, 32'h1234_5678, "TAG_PROT_BASE");
    expect_reg(REG_TAG_PROT_LIMIT, 32'hAAAA_CCBB, "TAG_PROT_LIMIT with one byte strobe");
    expect_reg(REG_TAG_CARVE_BASE, 32'h0BAD_F00D, "TAG_CARVE_BASE");
    if (!flt_tag_cfg.enable || !flt_tag_cfg.sync || flt_tag_cfg.prot_base != 32'h1234_5678 ||
        flt_tag_cfg.prot_limit != 32'hAAAA_CCBB || flt_tag_cfg.carve_base != 32'h0BAD_F00D) begin
      fail("the tag configuration does not follow the registers");
    end
    apb(1'b0, 12'h15C, '0, '0, rdata, slverr);
    if (!slverr) fail("an unmapped offset after the tag registers completes without an error");

    $display("phase: range operations");
    write_reg(REG_TAG_RANGE_BASE, 32'h0000_0100);
    write_reg(REG_TAG_RANGE_LIMIT, 32'h0000_0180);
    rop_pulses = 0;
    write_reg(REG_TAG_RANGE_CMD, 32'h3);
    repeat (2) @(negedge clk);
    if (rop_pulses != 1 || rop_seen.op != ROP_FLUSH_INVALIDATE || rop_seen.base != 32'h100 ||
        rop_seen.limit != 32'h180) begin
      fail($sformatf("range command gave %0d pulses, op %0d", rop_pulses, rop_seen.op));
    end
    tc_flt_rop_busy = 1'b1;
    expect_reg(REG_TAG_RANGE_STATUS, 32'h1, "TAG_RANGE_STATUS while busy");
    write_reg(REG_TAG_RANGE_CMD, 32'h1);
    repeat (2) @(negedge clk);
    if (rop_pulses != 1) fail("a range command while busy is not ignored");
    expect_reg(REG_TAG_RANGE_CMD, '0, "TAG_RANGE_CMD");
    @(negedge clk);
    tc_flt_rop_busy = 1'b0;
    tc_evt = '0;
    tc_evt.range_done = 1'b1;
    pulse_events('0, tc_evt);
    expect_reg(REG_TAG_RANGE_STATUS, 32'h2, "TAG_RANGE_STATUS when done");
    write_reg(REG_TAG_RANGE_CMD, 32'h2);
    repeat (2) @(negedge clk);
    expect_reg(REG_TAG_RANGE_STATUS, 32'h0, "TAG_RANGE_STATUS after the next command");
    if (rop_pulses != 2 || rop_seen.op != ROP_INVALIDATE)
      fail("the second range command is not sent");
    write_reg(REG_TAG_RANGE_CMD, 32'h0);
    repeat (2) @(negedge clk);
    if (rop_pulses != 2) fail("a range command of zero starts an operation");

    $display("phase: counters");
    tx_evt = '0;
    tx_evt.mismatch = 2'b11;
    tx_evt.badop = 2'b01;
    tc_evt = '0;
    tc_evt.corrected = 4'b1011;
    tc_evt.uncorrectable = 1'b1;
    tc_evt.tl_read = 1'b1;
    tc_evt.tl_write = 1'b1;
    pulse_events(tx_evt, tc_evt);
    pulse_events(tx_evt, '0);
    expect_reg(REG_CNT_TAG_MISM, 32'd4, "CNT_TAG_MISM");
    expect_reg(REG_CNT_TAG_CORR, 32'd3, "CNT_TAG_CORR");
    expect_reg(REG_CNT_TAG_UNCORR, 32'd1, "CNT_TAG_UNCORR");
    expect_reg(REG_CNT_TAG_BADOP, 32'd2, "CNT_TAG_BADOP");
    expect_reg(REG_CNT_TL_READ, 32'd1, "CNT_TL_READ");
    expect_reg(REG_CNT_TL_WRITE, 32'd1, "CNT_TL_WRITE");
    write_reg(REG_CNT_TAG_MISM, 32'd77);
    expect_reg(REG_CNT_TAG_MISM, 32'd0, "CNT_TAG_MISM after a write");
    expect_reg(REG_CNT_TAG_CORR, 32'd3, "CNT_TAG_CORR after another counter is cleared");

    $display("phase: interrupts");
    expect_reg(REG_IRQ_STATUS, 32'h0000_1C00, "IRQ_STATUS after tag events");
    if (irq) fail("irq is high with nothing enabled");
    write_reg(REG_IRQ_ENABLE, 32'h0000_0800);
    repeat (2) @(negedge clk);
    if (!irq) fail("irq is low with an enabled status bit set");
    write_reg(REG_IRQ_STATUS, 32'h0000_3C00);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
    repeat (2) @(negedge clk);
    if (irq) fail("irq stays high after the status is cleared");

    $display("phase: damaged-word table");
    expect_reg(REG_TAG_DAMAGED, '0, "TAG_DAMAGED");
    tc_flt_evt.damaged_words = 5'd7;
    expect_reg(REG_TAG_DAMAGED, 32'd7, "TAG_DAMAGED with seven words");
    tc_evt = '0;
    tc_evt.range_done = 1'b1;
    tc_evt.damaged_words = 5'd7;
    pulse_events('0, tc_evt);
    tc_flt_evt.damaged_words = 5'd16;
    expect_reg(REG_TAG_RANGE_STATUS, 32'h0000_0702, "TAG_RANGE_STATUS with the words held at done");
    expect_reg(REG_TAG_DAMAGED, 32'd16, "TAG_DAMAGED with sixteen words");
    tc_evt = '0;
    tc_evt.table_full = 1'b1;
    tc_evt.damaged_words = 5'd16;
    pulse_events('0, tc_evt);
    expect_reg(REG_IRQ_STATUS, 32'h0000_3000, "IRQ_STATUS after a full table");
    write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    tc_flt_evt.damaged_words = '0;

    $display("phase: fault ring");
    check_head("empty ring");
    write_reg(REG_FAULT_POP, '0);
    check_head("pop of an empty ring");
    for (int unsigned n = 0; n < 3; n++) begin
      send_cache_fault(random_cache_fault());
      check_head($sformatf("after tag cache record %0d", n));
    end
    while (ring_model.size() != 0) begin
      write_reg(REG_FAULT_POP, '0);
      void'(ring_model.pop_front());
      check_head("after a pop of a tag cache record");
    end
    for (int unsigned n = 0; n < 5; n++) begin
      send_faults(random_fault(), random_fault(), 1 + (n % 2));
      check_head($sformatf("after record batch %0d", n));
    end
    expect_reg(REG_IRQ_STATUS, 32'h0000_0100, "IRQ_STATUS after records");
    write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    while (ring_model.size() > 2) begin
      write_reg(REG_FAULT_POP, 32'h1);
      void'(ring_model.pop_front());
      check_head("after a pop");
    end

    // Fill past the top in pairs from an odd count, so that a pair is split at the top and
    // later pairs lose both lanes
    send_faults(random_fault(), random_fault(), 1);
    while (lost_model < 5) begin
      send_faults(random_fault(), random_fault(), 2);
    end
    send_faults(random_fault(), random_fault(), 1);
    check_head("full ring");
    expect_reg(REG_FAULT_OVERFLOW, 32'(lost_model), "FAULT_OVERFLOW");
    expect_reg(REG_IRQ_STATUS, 32'h0000_0300, "IRQ_STATUS after lost records");
    write_reg(REG_FAULT_OVERFLOW, '0);
    expect_reg(REG_FAULT_OVERFLOW, '0, "FAULT_OVERFLOW after a write");

    // Pop and write in the same stretch, then drain the ring
    for (int unsigned n = 0; n < 10; n++) begin
      write_reg(REG_FAULT_POP, '0);
      void'(ring_model.pop_front());
    end
    fork
      send_faults(random_fault(), random_fault(), 2);
      begin
        write_reg(REG_FAULT_POP, '0);
        void'(ring_model.pop_front());
      end
    join
    check_head("pop beside a write");
    while (ring_model.size() != 0) begin
      write_reg(REG_FAULT_POP, '0);
      void'(ring_model.pop_front());
      if (ring_model.size() % 16 == 0) check_head("draining");
    end
    check_head("drained ring");

    // Records that meet a pop find the ring as it was before the pop. With the ring full a record is
    // dropped and counted, and with one entry left only lane 0 is kept.
    $display("phase: a pop and new records in the same cycle with the ring full");
    write_reg(REG_FAULT_OVERFLOW, '0);
    base_lost = lost_model;
    pop_meets_record = 0;
    while (ring_model.size() < FLT_ENTRIES) send_faults(random_fault(), random_fault(), 1);
    for (int unsigned count = 1; count <= 2; count++) begin
      fork
        write_reg(REG_FAULT_POP, '0);
        begin
          @(negedge clk);
          send_faults(random_fault(), random_fault(), count);
        end
      join
      void'(ring_model.pop_front());
      check_head($sformatf("pop beside %0d records with the ring full", count));
      expect_reg(REG_FAULT_OVERFLOW, 32'(lost_model - base_lost), $sformatf(
                 "FAULT_OVERFLOW after a pop beside %0d records", count));
    end
    if (pop_meets_record != 2)
      fail($sformatf("%0d pops met a record in one cycle, expected 2", pop_meets_record));
    if (lost_model - base_lost != 2) fail("the model lost other than one record at each pop");
    while (ring_model.size() != 0) begin
      write_reg(REG_FAULT_POP, '0);
      void'(ring_model.pop_front());
    end
    check_head("ring drained after the full-ring pops");

    // A pop of an empty ring in the cycle in which records arrive is ignored and every record is kept:
    // the tag checker's two lanes, and a record of the tag cache offered a cycle earlier
    $display("phase: a pop of an empty ring in the cycle of new records");
    for (int unsigned count = 1; count <= 3; count++) begin
      qd_fault_t    first;
      qd_fault_t    second;
      qd_tc_fault_t cache;
      first = random_fault();
      second = random_fault();
      cache = random_cache_fault();
      pop_meets_record = 0;
      fork
        write_reg(REG_FAULT_POP, '0);
        begin
          @(negedge clk);
          tc_flt_evt.fault_valid = count == 3;
          tc_flt_evt.fault = cache;
          @(negedge clk);
          tc_flt_evt.fault_valid = 1'b0;
          tx_flt_fault[0] = first;
          tx_flt_fault[1] = second;
          tx_flt_fault_valid = (count == 1) ? 2'b01 : 2'b11;
          expect_record(checker_record(first));
          if (count > 1) expect_record(checker_record(second));
          if (count == 3) expect_record(cache_record(cache));
          @(negedge clk);
          tx_flt_fault_valid = '0;
        end
      join
      if (pop_meets_record != 1) fail($sformatf("the pop did not meet %0d records in one cycle", count));
      check_head($sformatf("pop of an empty ring beside %0d records", count));
      while (ring_model.size() != 0) begin
        write_reg(REG_FAULT_POP, '0);
        void'(ring_model.pop_front());
      end
      check_head("ring drained after a pop of an empty ring");
    end

    $display("phase: reset clears the tag registers and the ring");
    send_faults(random_fault(), random_fault(), 2);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    ring_model.delete();
    expect_reg(REG_TAG_CTRL, '0, "TAG_CTRL after a second reset");
    expect_reg(REG_TAG_CARVE_BASE, '0, "TAG_CARVE_BASE after a second reset");
    check_head("ring after a second reset");

    if (errors == 0) begin
      $display("PASS: tag register and fault ring testbench");
      $finish;
    end else begin
      $fatal(1, "FAIL: tag register and fault ring testbench, %0d errors", errors);
    end
  end

endmodule
