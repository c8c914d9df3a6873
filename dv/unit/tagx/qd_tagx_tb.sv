// Tag checker testbench

module qd_tagx_tb #(
    parameter bit REAL_CACHE = 1'b0
);
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagx_tb_pkg::*;

  localparam int unsigned LINES = 40;
  // Memory latency of the second throughput run, the longest that the read-data buffer covers at
  // the full read rate
  int unsigned mc_long_latency = 170;
  localparam logic [RANGE_W-1:0] PROT_BASE = 32'h0000_0123;
  localparam logic [RANGE_W-1:0] PROT_LIMIT = 32'h0000_0125;
  localparam logic [RANGE_W-1:0] CARVE_BASE = 32'h0000_4000;
  localparam logic [LADDR_W-1:0] LINE_BASE = {PROT_BASE, 10'd0} + 42'h3F0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic              rst_n;
  qd_tag_cfg_t       cfg;

  // Ports of the checker
  logic        [1:0] cp_tx_req_valid;
  logic              tx_cp_req_ready;
  qd_creq_t    [1:0] cp_tx_req;
  logic        [1:0] tx_cp_cmp_valid;
  logic              cp_tx_cmp_ready;
  qd_crsp_t    [1:0] tx_cp_cmp;
  logic        [1:0] tx_cp_rdat_valid;
  logic              cp_tx_rdat_ready;
  qd_cdat_t    [1:0] tx_cp_rdat;
  logic        [1:0] tx_cp_rdat_pass;
  logic        [1:0] tx_cp_rdat_zero;
  qd_status_e  [1:0] tx_cp_rdat_status;
  logic        [1:0][ATAG_W-1:0] tx_cp_rdat_atag;
  logic        [1:0] mc_req_valid;
  logic              mc_req_ready;
  qd_creq_t    [1:0] mc_req;
  logic        [1:0] mc_cmp_valid;
  logic              mc_cmp_ready;
  qd_crsp_t    [1:0] mc_cmp;
  logic        [1:0] mc_rdat_valid;
  logic              mc_rdat_ready;
  qd_cdat_t    [1:0] mc_rdat;
  logic        [1:0] tx_tc_look_valid;
  logic              tc_tx_look_ready;
  qd_tlook_t   [1:0] tx_tc_look;
  logic        [1:0] tc_tx_done_valid;
  qd_tdone_t   [1:0] tc_tx_done;
  logic        [1:0] tc_tx_acc_valid;
  logic        [1:0][TICKET_W-1:0] tc_tx_acc;
  logic        [1:0] tx_flt_fault_valid;
  qd_fault_t   [1:0] tx_flt_fault;
  qd_tx_evt_t        tx_flt_evt;

  // Outputs of a host-role instance that sees the same inputs
  logic        [1:0] host_req_ready;
  logic        [1:0] host_mc_req_valid;
  logic        [1:0] host_look_valid;
  logic        [1:0] host_cmp_valid;
  logic        [1:0] host_rdat_valid;
  logic        [1:0] host_ready;
  logic        [1:0] host_fault_valid;

  qd_tagx u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .role              (ROLE_HOME),
      .flt_tag_cfg       (cfg),
      .cp_tx_req_valid   (cp_tx_req_valid),
      .tx_cp_req_ready   (tx_cp_req_ready),
      .cp_tx_req         (cp_tx_req),
      .tx_cp_cmp_valid   (tx_cp_cmp_valid),
      .cp_tx_cmp_ready   (cp_tx_cmp_ready),
      .tx_cp_cmp         (tx_cp_cmp),
      .tx_cp_rdat_valid  (tx_cp_rdat_valid),
      .cp_tx_rdat_ready  (cp_tx_rdat_ready),
      .tx_cp_rdat        (tx_cp_rdat),
      .tx_cp_rdat_pass   (tx_cp_rdat_pass),
      .tx_cp_rdat_zero   (tx_cp_rdat_zero),
      .tx_cp_rdat_status (tx_cp_rdat_status),
      .tx_cp_rdat_atag   (tx_cp_rdat_atag),
      .mc_req_valid      (mc_req_valid),
      .mc_req_ready      (mc_req_ready),
      .mc_req            (mc_req),
      .mc_cmp_valid      (mc_cmp_valid),
      .mc_cmp_ready      (mc_cmp_ready),
      .mc_cmp            (mc_cmp),
      .mc_rdat_valid     (mc_rdat_valid),
      .mc_rdat_ready     (mc_rdat_ready),
      .mc_rdat           (mc_rdat),
      .tx_tc_look_valid  (tx_tc_look_valid),
      .tc_tx_look_ready  (tc_tx_look_ready),
      .tx_tc_look        (tx_tc_look),
      .tc_tx_done_valid  (tc_tx_done_valid),
      .tc_tx_done        (tc_tx_done),
      .tc_tx_acc_valid   (tc_tx_acc_valid),
      .tc_tx_acc         (tc_tx_acc),
      .tx_flt_fault_valid(tx_flt_fault_valid),
      .tx_flt_fault      (tx_flt_fault),
      .tx_flt_evt        (tx_flt_evt)
  );

  // The host role must take nothing and show nothing
  /* verilator lint_off PINCONNECTEMPTY */
  qd_tagx u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .role              (ROLE_HOST),
      .flt_tag_cfg       (cfg),
      .cp_tx_req_valid   (cp_tx_req_valid),
      .tx_cp_req_ready   (host_ready[0]),
      .cp_tx_req         (cp_tx_req),
      .tx_cp_cmp_valid   (host_cmp_valid),
      .cp_tx_cmp_ready   (cp_tx_cmp_ready),
      .tx_cp_cmp         (),
      .tx_cp_rdat_valid  (host_rdat_valid),
      .cp_tx_rdat_ready  (cp_tx_rdat_ready),
      .tx_cp_rdat        (),
      .tx_cp_rdat_pass   (),
      .tx_cp_rdat_zero   (),
      .tx_cp_rdat_status (),
      .tx_cp_rdat_atag   (),
      .mc_req_valid      (host_mc_req_valid),
      .mc_req_ready      (mc_req_ready),
      .mc_req            (),
      .mc_cmp_valid      (mc_cmp_valid),
      .mc_cmp_ready      (host_req_ready[0]),
      .mc_cmp            (mc_cmp),
      .mc_rdat_valid     (mc_rdat_valid),
      .mc_rdat_ready     (host_req_ready[1]),
      .mc_rdat           (mc_rdat),
      .tx_tc_look_valid  (host_look_valid),
      .tc_tx_look_ready  (tc_tx_look_ready),
      .tx_tc_look        (),
      .tc_tx_done_valid  (2'b00),
      .tc_tx_done        (tc_tx_done),
      .tc_tx_acc_valid   (2'b00),
      .tc_tx_acc         (tc_tx_acc),
      .tx_flt_fault_valid(host_fault_valid),
      .tx_flt_fault      (),
      .tx_flt_evt        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign host_ready[1] = 1'b0;

  // Knobs of the current phase
  int unsigned                show_pct = 70;
  int unsigned                pair_pct = 50;
  int unsigned                mc_ready_pct = 80;
  int unsigned                mc_lat_min = 2;
  int unsigned                mc_lat_max = 30;
  int unsigned                look_ready_pct = 80;
  int unsigned                look_lat_min = 1;
  int unsigned                look_lat_max = 20;
  int unsigned                miss_pct = 10;
  int unsigned                cp_ready_pct = 80;
  int unsigned                damage_rate = 0;
  bit                         mc_hold = 0;
  bit                         spread = 0;

  int unsigned                errors = 0;
  longint                     now = 0;

  // Reference model, run in the home's order at the request port
  expect_t                    exp_by_id           [      C_IDS];
  bit                         outstanding         [      C_IDS];
  bit                         mem_seen            [      C_IDS];
  logic         [ ATAG_W-1:0] ref_tags            [logic         [LADDR_W-1:0]];
  logic         [ LINE_W-1:0] ref_line            [logic         [LADDR_W-1:0]];
  look_expect_t               look_expect         [logic         [LADDR_W-1:0]] [$];
  qd_fault_t                  fault_expect        [          $];
  int unsigned                mism_expect = 0;
  int unsigned                badop_expect = 0;
  int unsigned                mism_seen = 0;
  int unsigned                badop_seen = 0;
  longint                     accept_seq = 0;
  int unsigned                completed = 0;
  int unsigned                faults_seen = 0;

  // Memory controller and tag cache models
  logic         [ LINE_W-1:0] mc_line             [logic         [LADDR_W-1:0]];
  longint                     mc_last_seq         [logic         [LADDR_W-1:0]];
  mc_item_t                   mc_pending          [          $];
  logic         [ ATAG_W-1:0] tc_tags             [logic         [LADDR_W-1:0]];
  logic         [ LINE_W-1:0] tl_mem              [logic         [ ADDR_W-1:0]];
  int unsigned                tc_busy_line        [logic         [LADDR_W-1:0]];
  bit                         tc_busy_tick        [TAG_TICKETS];
  bit                         tc_acc_tick         [TAG_TICKETS];
  bit                         tc_store_tick       [TAG_TICKETS];
  done_item_t                 tc_pending          [          $];
  done_item_t                 tc_acc_pending      [          $];
  logic         [LADDR_W-1:0] tc_tick_line        [TAG_TICKETS];
  bit                         tc_slow_line        [logic         [LADDR_W-1:0]];

  // Requests waiting to be offered, and free identifiers
  qd_creq_t                   drive_q             [          $];
  bit                         id_free             [      C_IDS];
  bit                         id_queued           [      C_IDS];

  // Counters for the throughput and latency figures
  longint                     mc_taken_count = 0;
  longint                     accept_cycle        [      C_IDS];
  longint                     finish_cycle        [      C_IDS];
  int unsigned                live_cycles = 0;
  int unsigned                accepted_early = 0;
  int                         first_mc_delay = -1;
  bit                         in_reset = 1'b0;
  bit                         started = 1'b0;

  // Read lines taken at the coherent port, which learns their outcome a cycle later
  qd_cdat_t                   rdat_taken          [          $];
  int unsigned                rdat_order          [          $];
  int unsigned                refused_lines = 0;
  int unsigned                mism_reads_expect = 0;
  int unsigned                mism_reads_zero = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", now, text);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Tag lines of the carve-out start with the same tags as every model
  function automatic logic [LINE_W-1:0] tl_line_of(logic [ADDR_W-1:0] addr);
    logic [LINE_W-1:0] line;
    logic [LADDR_W-1:0] first;
    if (tl_mem.exists(addr)) return tl_mem[addr];
    first = {cfg.prot_base, 10'd0} + LADDR_W'(((addr - {cfg.carve_base, 16'd0}) >> 6) << 5);
    for (int unsigned n = 0; n < TLINE_NIBBLES; n++) begin
      logic [ATAG_W-1:0] tags;
      tags = initial_tags(first + LADDR_W'(n / 4));
      line[4*n+:4] = tags[4*(n%4)+:4];
    end
    return line;
  endfunction

  function automatic logic [ATAG_W-1:0] carve_tags_of(logic [LADDR_W-1:0] laddr);
    logic [LADDR_W-1:0] offset;
    logic [ADDR_W-1:0] addr;
    logic [LINE_W-1:0] line;
    offset = laddr - {cfg.prot_base, 10'd0};
    addr = {cfg.carve_base, 16'd0} + (ADDR_W'(offset >> 5) << 6);
    line = tl_line_of(addr);
    return line[ATAG_W*offset[4:0]+:ATAG_W];
  endfunction

  function automatic logic [ATAG_W-1:0] ref_tags_of(logic [LADDR_W-1:0] laddr);
    if (!ref_tags.exists(laddr)) ref_tags[laddr] = REAL_CACHE ? carve_tags_of(laddr) : initial_tags(laddr);
    return ref_tags[laddr];
  endfunction

  function automatic logic [LINE_W-1:0] ref_line_of(logic [LADDR_W-1:0] laddr);
    if (!ref_line.exists(laddr)) ref_line[laddr] = initial_line(laddr);
    return ref_line[laddr];
  endfunction

  function automatic logic in_range(logic [LADDR_W-1:0] laddr);
    return cfg.enable && laddr[LADDR_W-1:10] >= cfg.prot_base && laddr[LADDR_W-1:10] < cfg.prot_limit;
  endfunction

  // Predict the outcome of a request as the specification gives it
  function automatic void ref_accept(qd_creq_t req);
    expect_t                  e;
    logic                     read;
    logic                     wline;
    logic                     wtags;
    logic                     fit;
    logic                     performed;
    logic      [  ATAG_W-1:0] tags;
    logic      [GRANULES-1:0] damage;
    logic      [GRANULES-1:0] touched;
    logic      [GRANULES-1:0] bad;
    logic      [GRANULES-1:0] diff;
    qd_fault_t                record;
    logic                     record_valid;

    read = is_read_op(req.opcode);
    wline = req.opcode == REQ_WR_LINE;
    wtags = req.opcode == REQ_WR_TAGS;
    fit = (read && (req.tagop == TAGOP_CHECK || req.tagop == TAGOP_FETCH)) ||
        (wline && (req.tagop == TAGOP_CHECK || req.tagop == TAGOP_STORE)) ||
        (wtags && req.tagop == TAGOP_STORE);
    performed = in_range(req.laddr) && fit;
    if (in_range(req.laddr) && !fit && (req.tagop != TAGOP_NONE || wtags)) badop_expect++;

    tags = ref_tags_of(req.laddr);
    damage = initial_damage(req.laddr, damage_rate);
    touched = (performed && req.tagop == TAGOP_FETCH) ? 4'hF : req.gmask;
    bad = performed ? (damage & touched) : '0;
    diff = '0;
    for (int unsigned g = 0; g < GRANULES; g++) begin
      diff[g] = req.gmask[g] && !damage[g] && tags[4*g+:4] != req.ptag;
    end
    if (!(performed && req.tagop == TAGOP_CHECK)) diff = '0;

    e.read = read;
    e.opcode = req.opcode;
    e.laddr = req.laddr;
    e.status = ST_OK;
    e.data = '0;
    e.atag = '0;
    e.mem = !wtags;
    e.line_write = wline;
    e.seq = accept_seq++;

    record = '0;
    record.laddr = req.laddr;
    record.id = req.id;
    record.ptag = req.ptag;
    record.atag = clean_tags(tags, damage);
    record.opcode = req.opcode;
    record.tagop = req.tagop;
    record.sync = cfg.sync;
    record_valid = 1'b0;

    if (bad != '0) begin
      e.status = ST_TAG_ERR;
      e.mem = read;
      record.gfail = bad;
      record.uncorr = 1'b1;
      record_valid = 1'b1;
    end else if (diff != '0) begin
      mism_expect++;
      record.gfail = diff;
      record_valid = 1'b1;
      if (cfg.sync) begin
        e.status = ST_TAG_MISM;
        e.mem = read;
      end
    end

    // Stores and writes change the state seen by later requests of the line
    if (performed && req.tagop == TAGOP_STORE && bad == '0) begin
      ref_tags[req.laddr] = store_tags(tags, req.atag, req.gmask);
    end
    if (wline && e.mem) begin
      ref_line[req.laddr] = byte_merge(ref_line_of(req.laddr), req.data, req.mask);
    end
    if (read) begin
      if (e.status == ST_OK) e.data = ref_line_of(req.laddr);
      if (performed && req.tagop == TAGOP_FETCH && e.status == ST_OK) e.atag = tags;
    end
    if (performed) begin
      look_expect_t look;
      look.store = req.tagop == TAGOP_STORE;
      look.gmask = req.gmask;
      look.stag  = look.store ? req.atag : '0;
      look_expect[req.laddr].push_back(look);
    end
    if (record_valid) fault_expect.push_back(record);

    if (read && e.status == ST_TAG_MISM) mism_reads_expect++;
    if (outstanding[req.id]) fail($sformatf("identifier %0d reused while outstanding", req.id));
    exp_by_id[req.id] = e;
    outstanding[req.id] = 1'b1;
    mem_seen[req.id] = 1'b0;
    accept_cycle[req.id] = now;
  endfunction

  // Make a random request to one of the test lines
  function automatic qd_creq_t make_request(int unsigned id, int unsigned opcode_mix);
    qd_creq_t                   req;
    int unsigned                kind;
    logic        [GRANULES-1:0] gmask;
    logic        [  ATAG_W-1:0] tags;

    req = '0;
    req.id = CID_W'(id);
    if (chance(8)) begin
      req.laddr = {PROT_LIMIT, 10'd0} + LADDR_W'(pick(0, 7));
    end else if (spread) begin
      req.laddr = {PROT_BASE, 10'd0} + LADDR_W'(pick(0, 2047));
    end else begin
      req.laddr = LINE_BASE + LADDR_W'(pick(0, LINES - 1));
    end
    kind = $urandom % 100;
    if (opcode_mix == 1) kind = 0;
    if (kind < 45) begin
      req.opcode = 4'(pick(0, 2));
      req.tagop  = chance(70) ? TAGOP_CHECK : chance(80) ? TAGOP_FETCH : qd_tagop_e'(pick(0, 3));
    end else if (kind < 80) begin
      req.opcode = REQ_WR_LINE;
      req.tagop  = chance(50) ? TAGOP_CHECK : chance(80) ? TAGOP_STORE : qd_tagop_e'(pick(0, 3));
    end else if (kind < 95) begin
      req.opcode = REQ_WR_TAGS;
      req.tagop  = chance(85) ? TAGOP_STORE : qd_tagop_e'(pick(0, 3));
    end else begin
      req.opcode = REQ_EVICT;
      req.tagop  = chance(80) ? TAGOP_NONE : qd_tagop_e'(pick(0, 3));
    end
    gmask = GRANULES'(pick(1, 15));
    req.gmask = gmask;
    tags = ref_tags_of(req.laddr);
    req.ptag = tags[4*(($urandom%4))+:4];
    for (int unsigned g = 0; g < GRANULES; g++) begin
      if (gmask[g] && chance(85)) begin
        req.ptag = tags[4*g+:4];
        break;
      end
    end
    req.mask = '1;
    if (req.opcode == REQ_WR_LINE) begin
      for (int unsigned w = 0; w < LINE_W / 32; w++) req.data[32*w+:32] = $urandom;
      if (chance(40)) req.mask = {$urandom, $urandom};
      req.atag = ATAG_W'($urandom);
    end
    if (req.opcode == REQ_WR_TAGS) req.atag = ATAG_W'($urandom);
    return req;
  endfunction

  function automatic int take_free_id();
    int start;
    start = int'($urandom % C_IDS);
    for (int i = 0; i < int'(C_IDS); i++) begin
      int id;
      id = (start + i) % int'(C_IDS);
      if (id_free[id]) begin
        id_free[id] = 1'b0;
        return id;
      end
    end
    return -1;
  endfunction

  // Stop a run that hangs. A whole run takes about 9,000 cycles, so the bound leaves wide room for slow models.
  localparam longint WATCHDOG_CYCLES = 200_000;

  always @(posedge clk) begin
    if (now == WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: cycle watchdog, the tag checker testbench ran %0d cycles", now);
    end
  end

  // Drive the request port, holding offered lanes until taken
  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      cp_tx_req_valid <= '0;
    end else begin
      int unsigned shown;
      shown = 0;
      if (cp_tx_req_valid[0] && tx_cp_req_ready) begin
        ref_accept(drive_q.pop_front());
        if (cp_tx_req_valid[1]) ref_accept(drive_q.pop_front());
      end else begin
        shown = cp_tx_req_valid[1] ? 2 : cp_tx_req_valid[0] ? 1 : 0;
      end
      if (shown == 0 && drive_q.size() > 0 && chance(show_pct)) shown = 1;
      if (shown == 1 && drive_q.size() > 1 && chance(pair_pct)) shown = 2;
      cp_tx_req_valid <= (shown == 2) ? 2'b11 : (shown == 1) ? 2'b01 : 2'b00;
      cp_tx_req[0] <= (drive_q.size() > 0) ? drive_q[0] : '0;
      cp_tx_req[1] <= (drive_q.size() > 1) ? drive_q[1] : '0;
    end
  end

  // Memory controller: data only, in order per line, completions in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      mc_req_ready  <= 1'b0;
      mc_cmp_valid  <= '0;
      mc_rdat_valid <= '0;
    end else begin
      if (mc_req_valid[0] && mc_req_ready) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (mc_req_valid[lane]) mc_accept(mc_req[lane]);
        end
      end
      if (mc_cmp_valid[0] && mc_cmp_ready) mc_cmp_valid <= '0;
      if (mc_rdat_valid[0] && mc_rdat_ready) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (mc_rdat_valid[lane]) rdat_order.push_back(mc_rdat[lane].id);
        end
        mc_rdat_valid <= '0;
      end
      if (!(mc_cmp_valid[0] && !mc_cmp_ready)) mc_show(1'b0);
      if (!(mc_rdat_valid[0] && !mc_rdat_ready)) mc_show(1'b1);
      mc_req_ready <= !mc_hold && chance(mc_ready_pct);
    end
  end

  function automatic void mc_accept(qd_creq_t req);
    mc_item_t item;
    if (req.ptag != '0 || req.tagop != TAGOP_NONE || req.gmask != '0 || req.atag != '0) begin
      fail($sformatf("request %0d reaches the memory controller with tag fields", req.id));
    end
    if (!outstanding[req.id] || mem_seen[req.id] || !exp_by_id[req.id].mem) begin
      fail($sformatf("request %0d reaches the memory controller unexpectedly", req.id));
      return;
    end
    if (exp_by_id[req.id].laddr != req.laddr || exp_by_id[req.id].opcode != req.opcode) begin
      fail($sformatf("request %0d reaches the memory controller changed", req.id));
    end
    if (mc_last_seq.exists(req.laddr) && mc_last_seq[req.laddr] > exp_by_id[req.id].seq) begin
      fail($sformatf("request %0d passes an earlier request to line %h", req.id, req.laddr));
    end
    mc_last_seq[req.laddr] = exp_by_id[req.id].seq;
    mem_seen[req.id] = 1'b1;
    mc_taken_count++;
    if (first_mc_delay < 0) first_mc_delay = int'(now - accept_cycle[req.id]);
    if (!mc_line.exists(req.laddr)) mc_line[req.laddr] = initial_line(req.laddr);

    item = '{default: '0};
    item.due = now + longint'(pick(mc_lat_min, mc_lat_max));
    item.read = is_read_op(req.opcode);
    if (item.read) begin
      item.dat.opcode = read_dat_op(req.opcode);
      item.dat.id = req.id;
      item.dat.status = ST_OK;
      item.dat.atag = ATAG_W'($urandom);
      item.dat.data = mc_line[req.laddr];
    end else begin
      if (req.opcode == REQ_WR_LINE)
        mc_line[req.laddr] = byte_merge(mc_line[req.laddr], req.data, req.mask);
      item.cmp.opcode = RSP_CMP;
      item.cmp.id = req.id;
      item.cmp.status = ST_OK;
    end
    mc_pending.push_back(item);
  endfunction

  // Offer up to two due messages of one channel, picked in any order
  function automatic void mc_show(logic read);
    int unsigned lanes;
    lanes = 0;
    for (int i = 0; i < mc_pending.size() && lanes < 2; i++) begin
      if (mc_pending[i].read == read && mc_pending[i].due <= now && chance(60)) begin
        if (read) begin
          mc_rdat[lanes] <= mc_pending[i].dat;
        end else begin
          mc_cmp[lanes] <= mc_pending[i].cmp;
        end
        mc_pending.delete(i);
        i--;
        lanes++;
      end
    end
    if (read) mc_rdat_valid <= (lanes == 2) ? 2'b11 : (lanes == 1) ? 2'b01 : 2'b00;
    else mc_cmp_valid <= (lanes == 2) ? 2'b11 : (lanes == 1) ? 2'b01 : 2'b00;
  endfunction

  // Check every lookup: one not yet accepted a line at a time, each ticket once, in the order the
  // lines expect
  function automatic void line_release(int unsigned ticket);
    logic [LADDR_W-1:0] laddr;
    laddr = tc_tick_line[ticket];
    if (tc_busy_line.exists(laddr) && tc_busy_line[laddr] == ticket) tc_busy_line.delete(laddr);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_acc_valid[lane]) begin
          if (!tc_busy_tick[tc_tx_acc[lane]] || tc_acc_tick[tc_tx_acc[lane]] || tc_store_tick[tc_tx_acc[lane]])
            fail($sformatf("acceptance of ticket %0d, which has no waiting check or fetch", tc_tx_acc[lane]));
          line_release(tc_tx_acc[lane]);
          tc_acc_tick[tc_tx_acc[lane]] = 1'b1;
          accepted_early++;
        end
      end
      if (tc_tx_acc_valid[1] && !tc_tx_acc_valid[0]) fail("acceptance on lane 1 without lane 0");
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tc_tx_done_valid[lane]) begin
          if (!tc_busy_tick[tc_tx_done[lane].ticket]) fail("lookup result for a ticket with no lookup");
          line_release(tc_tx_done[lane].ticket);
          tc_busy_tick[tc_tx_done[lane].ticket] = 1'b0;
          tc_acc_tick[tc_tx_done[lane].ticket] = 1'b0;
        end
      end
      if (tx_tc_look_valid[0] && tc_tx_look_ready) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (tx_tc_look_valid[lane]) look_check(tx_tc_look[lane]);
        end
      end
    end
  end

  function automatic void look_check(qd_tlook_t look);
    logic         [LADDR_W-1:0] laddr;
    look_expect_t               want;

    laddr = {cfg.prot_base, 10'd0} + {look.tline, look.chunk};
    if (tc_busy_line.exists(laddr))
      fail($sformatf("second lookup of line %h while one is neither accepted nor answered", laddr));
    if (tc_busy_tick[look.ticket])
      fail($sformatf("ticket %0d reused while outstanding", look.ticket));
    if (!look_expect.exists(laddr) || look_expect[laddr].size() == 0) begin
      fail($sformatf("unexpected lookup of line %h", laddr));
    end else begin
      want = look_expect[laddr].pop_front();
      if (want.store != look.store || want.gmask != look.gmask || want.stag != look.stag) begin
        fail($sformatf("lookup of line %h differs: store %0d gmask %h stag %h", laddr, look.store, look.gmask,
                       look.stag));
      end
    end
    tc_busy_line[laddr] = look.ticket;
    tc_busy_tick[look.ticket] = 1'b1;
    tc_acc_tick[look.ticket] = 1'b0;
    tc_store_tick[look.ticket] = look.store;
    tc_tick_line[look.ticket] = laddr;
  endfunction

  if (!REAL_CACHE) begin : g_model
    // Tag cache model: results in any order, always taken
    always @(posedge clk) begin
      if (!rst_n) begin
        tc_tx_look_ready <= 1'b0;
        tc_tx_done_valid <= '0;
        tc_tx_acc_valid  <= '0;
      end else begin
        int unsigned lanes;
        if (tx_tc_look_valid[0] && tc_tx_look_ready) begin
          for (int unsigned lane = 0; lane < 2; lane++) begin
            if (tx_tc_look_valid[lane]) tc_accept(tx_tc_look[lane]);
          end
        end
        lanes = 0;
        for (int i = 0; i < tc_pending.size() && lanes < 2; i++) begin
          if (tc_pending[i].due <= now && chance(70)) begin
            tc_tx_done[lanes] <= tc_pending[i].done;
            tc_pending.delete(i);
            i--;
            lanes++;
          end
        end
        tc_tx_done_valid <= (lanes == 2) ? 2'b11 : (lanes == 1) ? 2'b01 : 2'b00;
        lanes = 0;
        for (int i = 0; i < tc_acc_pending.size() && lanes < 2; i++) begin
          if (tc_acc_pending[i].due <= now) begin
            tc_tx_acc[lanes] <= tc_acc_pending[i].done.ticket;
            tc_acc_pending.delete(i);
            i--;
            lanes++;
          end
        end
        tc_tx_acc_valid <= (lanes == 2) ? 2'b11 : (lanes == 1) ? 2'b01 : 2'b00;
        tc_tx_look_ready <= chance(look_ready_pct);
      end
    end

    function automatic void tc_accept(qd_tlook_t look);
      logic       [ LADDR_W-1:0] laddr;
      done_item_t                item;
      logic       [  ATAG_W-1:0] tags;
      logic       [GRANULES-1:0] damage;

      laddr = {cfg.prot_base, 10'd0} + {look.tline, look.chunk};
      if (!tc_tags.exists(laddr)) tc_tags[laddr] = initial_tags(laddr);
      tags   = tc_tags[laddr];
      damage = initial_damage(laddr, damage_rate);
      if (look.store && (damage & look.gmask) == '0) begin
        tc_tags[laddr] = store_tags(tags, look.stag, look.gmask);
      end

      // A check or fetch that waits for its tag line is accepted a few cycles after it is taken
      item.done.ticket = look.ticket;
      item.done.atag = tags;
      item.done.uncorr = damage;
      if ((tc_slow_line.exists(laddr) && !look.store) || chance(miss_pct)) begin
        item.due = now + longint'(tc_slow_line.exists(laddr) && !look.store ? 300 : pick(40, 120));
        if (!look.store) begin
          done_item_t acc;
          acc = item;
          acc.due = now + longint'(pick(2, 6));
          tc_acc_pending.push_back(acc);
        end
      end else begin
        item.due = now + longint'(pick(look_lat_min, look_lat_max));
      end
      tc_pending.push_back(item);
    endfunction
  end else begin : g_cache
    // The tag cache itself, with a tag-line memory that answers in order
    logic              tl_req_valid;
    logic              tl_req_ready;
    logic              tl_req_write;
    logic [ADDR_W-1:0] tl_req_addr;
    logic [LINE_W-1:0] tl_req_data;
    logic              tl_rdata_valid;
    logic              tl_rdata_ready;
    logic [LINE_W-1:0] tl_rdata;
    logic              tl_wrsp_valid;
    logic              tl_wrsp_ready;
    logic              rop_busy;
    qd_tc_evt_t        tc_evt;
    tl_item_t          read_q  [$];
    tl_item_t          write_q [$];
    int unsigned       writes_open[logic [ADDR_W-1:0]];

    qd_tagc u_tagc (
        .clk             (clk),
        .rst_n           (rst_n),
        .role            (ROLE_HOME),
        .flt_tag_cfg     (cfg),
        .tx_tc_look_valid(tx_tc_look_valid),
        .tc_tx_look_ready(tc_tx_look_ready),
        .tx_tc_look      (tx_tc_look),
        .tc_tx_done_valid(tc_tx_done_valid),
        .tc_tx_done      (tc_tx_done),
        .tc_tx_acc_valid (tc_tx_acc_valid),
        .tc_tx_acc       (tc_tx_acc),
        .flt_tc_rop_valid(1'b0),
        .flt_tc_rop      ('0),
        .tc_flt_rop_busy (rop_busy),
        .tc_flt_evt      (tc_evt),
        .flt_tc_report_ready(1'b1),
        .tl_req_valid    (tl_req_valid),
        .tl_req_ready    (tl_req_ready),
        .tl_req_write    (tl_req_write),
        .tl_req_addr     (tl_req_addr),
        .tl_req_data     (tl_req_data),
        .tl_rdata_valid  (tl_rdata_valid),
        .tl_rdata_ready  (tl_rdata_ready),
        .tl_rdata        (tl_rdata),
        .tl_wrsp_valid   (tl_wrsp_valid),
        .tl_wrsp_ready   (tl_wrsp_ready)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        tl_req_ready   <= 1'b0;
        tl_rdata_valid <= 1'b0;
        tl_wrsp_valid  <= 1'b0;
        read_q.delete();
        write_q.delete();
        writes_open.delete();
      end else begin
        if (tl_req_valid && tl_req_ready) tl_accept(tl_req_write, tl_req_addr, tl_req_data);
        if (tl_rdata_valid && tl_rdata_ready) void'(read_q.pop_front());
        if (tl_wrsp_valid && tl_wrsp_ready) begin
          writes_open[write_q[0].addr]--;
          void'(write_q.pop_front());
        end
        if (!tl_rdata_ready || !tl_wrsp_ready) fail("a tag-line response ready is low out of reset");
        tl_rdata_valid <= read_q.size() > 0 && read_q[0].due <= now;
        tl_rdata <= (read_q.size() > 0) ? read_q[0].data : '0;
        tl_wrsp_valid <= write_q.size() > 0 && write_q[0].due <= now;
        tl_req_ready <= chance(look_ready_pct);
      end
    end

    function automatic void tl_accept(logic write, logic [ADDR_W-1:0] addr, logic [LINE_W-1:0] data);
      tl_item_t item;
      logic [ADDR_W-1:0] carve;
      logic [ADDR_W-1:0] size;
      carve = {cfg.carve_base, 16'd0};
      size = ADDR_W'({cfg.prot_limit - cfg.prot_base, 16'd0} >> 5);
      if (addr[5:0] != '0 || addr < carve || addr >= carve + size) begin
        fail($sformatf("tag-line access at %h outside the carve-out", addr));
      end
      item.due = now + longint'(pick(look_lat_min + 10, look_lat_max + 20));
      item.addr = addr;
      if (write) begin
        tl_mem[addr] = data;
        writes_open[addr]++;
        write_q.push_back(item);
      end else begin
        if (writes_open.exists(addr) && writes_open[addr] != 0) begin
          fail($sformatf("tag line %h read while its write waits for a response", addr));
        end
        item.data = tl_line_of(addr);
        read_q.push_back(item);
      end
    endfunction
  end

  // Check completions and read data at the coherent port
  always @(posedge clk) begin
    if (!rst_n) begin
      cp_tx_cmp_ready  <= 1'b0;
      cp_tx_rdat_ready <= 1'b0;
      rdat_taken.delete();
    end else begin
      if (tx_cp_cmp_valid[0] && cp_tx_cmp_ready) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (tx_cp_cmp_valid[lane]) check_cmp(tx_cp_cmp[lane]);
        end
      end
      rdat_outcome();
      if (tx_cp_rdat_valid[0] && cp_tx_rdat_ready) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (tx_cp_rdat_valid[lane]) rdat_taken.push_back(tx_cp_rdat[lane]);
        end
      end
      cp_tx_cmp_ready  <= chance(cp_ready_pct);
      cp_tx_rdat_ready <= chance(cp_ready_pct);
    end
  end

  function automatic void finish_id(int unsigned id);
    finish_cycle[id] = now;
    outstanding[id] = 1'b0;
    id_free[id] = 1'b1;
    completed++;
  endfunction

  function automatic void check_cmp(qd_crsp_t cmp);
    expect_t e;
    if (!outstanding[cmp.id] || exp_by_id[cmp.id].read) begin
      fail($sformatf("completion of %0d, which is not an outstanding write", cmp.id));
      return;
    end
    e = exp_by_id[cmp.id];
    if (cmp.opcode != RSP_CMP || cmp.status != e.status) begin
      fail($sformatf("completion of %0d: status %0d, expected %0d", cmp.id, cmp.status, e.status));
    end
    if (e.mem != mem_seen[cmp.id]) begin
      fail($sformatf(
           "completion of %0d: memory access %0d, expected %0d", cmp.id, mem_seen[cmp.id], e.mem));
    end
    finish_id(cmp.id);
  endfunction

  // Apply the pass flags and results of the lines taken in the previous cycle, as the coherent port
  // does. A refused line must come again later, and the lines that pass keep the arrival order.
  function automatic void rdat_outcome();
    for (int unsigned lane = 0; lane < rdat_taken.size(); lane++) begin
      qd_cdat_t dat;
      dat = rdat_taken[lane];
      if (!tx_cp_rdat_pass[lane]) begin
        refused_lines++;
        if (!outstanding[dat.id]) fail($sformatf("refused read data of %0d, which is not outstanding", dat.id));
        continue;
      end
      if (lane == 1 && !tx_cp_rdat_pass[0]) fail($sformatf("read data of %0d passes a refused line", dat.id));
      if (tx_cp_rdat_zero[lane] != (tx_cp_rdat_status[lane] != ST_OK))
        fail($sformatf("read data of %0d: zero flag %0d with status %0d", dat.id, tx_cp_rdat_zero[lane],
                       tx_cp_rdat_status[lane]));
      dat.status = tx_cp_rdat_status[lane];
      dat.atag = tx_cp_rdat_atag[lane];
      if (tx_cp_rdat_zero[lane]) dat.data = '0;
      if (rdat_order.size() == 0 || rdat_order[0] != dat.id) begin
        fail($sformatf("read data of %0d leaves out of arrival order", dat.id));
      end else begin
        void'(rdat_order.pop_front());
      end
      if (dat.status == ST_TAG_MISM && dat.data == '0) mism_reads_zero++;
      check_rdat(dat);
    end
    rdat_taken.delete();
  endfunction

  function automatic void check_rdat(qd_cdat_t dat);
    expect_t e;
    if (!outstanding[dat.id] || !exp_by_id[dat.id].read) begin
      fail($sformatf("read data of %0d, which is not an outstanding read", dat.id));
      return;
    end
    e = exp_by_id[dat.id];
    if (dat.opcode != 4'(read_dat_op(
            e.opcode
        )) || dat.status != e.status || dat.atag != e.atag || dat.data != e.data) begin
      fail($sformatf(
           "read data of %0d at line %h: status %0d atag %h, expected status %0d atag %h%s",
           dat.id,
           e.laddr,
           dat.status,
           dat.atag,
           e.status,
           e.atag,
           (dat.data != e.data) ? ", data differs" : ""
           ));
    end
    finish_id(dat.id);
  endfunction

  // Match fault records and count events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (tx_flt_fault_valid[lane]) check_fault(tx_flt_fault[lane]);
        if (tx_flt_evt.mismatch[lane]) mism_seen++;
        if (tx_flt_evt.badop[lane]) badop_seen++;
      end
      if (tx_flt_fault_valid[1] && !tx_flt_fault_valid[0]) fail("fault lane 1 without lane 0");
    end
  end

  function automatic void check_fault(qd_fault_t record);
    faults_seen++;
    for (int i = 0; i < fault_expect.size(); i++) begin
      if (fault_expect[i].id == record.id && fault_expect[i].laddr == record.laddr) begin
        if (fault_expect[i] != record) begin
          fail($sformatf(
               "fault record of %0d: got %h, expected %h", record.id, record, fault_expect[i]));
        end
        fault_expect.delete(i);
        return;
      end
    end
    fail($sformatf("unexpected fault record of %0d at line %h", record.id, record.laddr));
  endfunction

  // The host role and the reset keep every port idle
  always @(posedge clk) begin
    if (started && (host_ready != '0 || host_req_ready != '0 || host_mc_req_valid != '0 || host_look_valid != '0 ||
        host_cmp_valid != '0 || host_rdat_valid != '0 || host_fault_valid != '0)) begin
      fail("the host-role checker takes or shows a transfer");
    end
    if (in_reset && (tx_cp_req_ready || mc_req_valid != '0 || mc_rdat_ready || mc_cmp_ready ||
                     tx_tc_look_valid != '0 || tx_cp_cmp_valid != '0 || tx_cp_rdat_valid != '0)) begin
      fail("a port takes or shows a transfer in reset");
    end

    // Read data is taken in every cycle once the home is out of reset
    live_cycles = rst_n ? live_cycles + 1 : 0;
    if (started && live_cycles > 2 && !mc_rdat_ready) fail("mc_rdat_ready is low out of reset");
  end

  // Phase helpers
  task automatic queue_requests(int unsigned count, int unsigned opcode_mix);
    for (int unsigned n = 0; n < count; n++) begin
      int id;
      id = take_free_id();
      while (id < 0) begin
        @(negedge clk);
        id = take_free_id();
      end
      drive_q.push_back(make_request(id, opcode_mix));
      while (drive_q.size() > 8) @(negedge clk);
    end
  endtask

  task automatic drain(string name);
    int unsigned waited;
    waited = 0;
    while (drive_q.size() != 0 || outstanding_count() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 50000) begin
        fail($sformatf("%s: %0d requests never completed", name, outstanding_count()));
        return;
      end
    end
    repeat (150) @(negedge clk);
    if (fault_expect.size() != 0)
      fail($sformatf("%s: %0d fault records missing", name, fault_expect.size()));
    if (mism_seen != mism_expect)
      fail($sformatf("%s: %0d mismatch events, expected %0d", name, mism_seen, mism_expect));
    if (badop_seen != badop_expect)
      fail($sformatf("%s: %0d bad-op events, expected %0d", name, badop_seen, badop_expect));
    if (mism_reads_zero != mism_reads_expect)
      fail($sformatf("%s: %0d mismatching sync reads answered with TagMismatch and zero data, expected %0d", name,
                     mism_reads_zero, mism_reads_expect));
    if (rdat_order.size() != 0) fail($sformatf("%s: %0d read lines never passed", name, rdat_order.size()));
    $display(
        "%0d: %s done, %0d requests completed, %0d fault records, %0d mismatches, %0d bad ops, %0d refused lines, %0d errors",
        now, name, completed, faults_seen, mism_seen, badop_seen, refused_lines, errors);
  endtask

  function automatic int unsigned outstanding_count();
    int unsigned count;
    count = 0;
    for (int unsigned id = 0; id < C_IDS; id++) count += outstanding[id] ? 1 : 0;
    return count;
  endfunction

  task automatic set_mode(logic enable, logic sync);
    cfg.enable = enable;
    cfg.sync   = sync;
  endtask

  task automatic reset_models();
    drive_q.delete();
    mc_pending.delete();
    rdat_order.delete();
    tc_pending.delete();
    tc_acc_pending.delete();
    tc_busy_line.delete();
    tc_slow_line.delete();
    look_expect.delete();
    fault_expect.delete();
    for (int unsigned id = 0; id < C_IDS; id++) begin
      outstanding[id] = 1'b0;
      id_free[id] = 1'b1;
    end
    for (int unsigned t = 0; t < TAG_TICKETS; t++) begin
      tc_busy_tick[t] = 1'b0;
      tc_acc_tick[t]  = 1'b0;
    end
    mc_last_seq.delete();

    // Requests in flight are cancelled, so take the models' state as the new reference. The
    // tag cache loses its dirty lines in reset, which leaves the carve-out.
    if (REAL_CACHE) ref_tags.delete();
    else ref_tags = tc_tags;
    ref_line = mc_line;
    mism_expect = 0;
    mism_seen = 0;
    mism_reads_expect = 0;
    mism_reads_zero = 0;
    badop_expect = 0;
    badop_seen = 0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) @(negedge clk);
    reset_models();
    @(negedge clk);
    in_reset = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic set_knobs(int unsigned show, int unsigned mc_ready, int unsigned look_ready,
                           int unsigned cp_ready);
    show_pct = show;
    mc_ready_pct = mc_ready;
    look_ready_pct = look_ready;
    cp_ready_pct = cp_ready;
  endtask

  // Directed order cases on one line
  task automatic directed_cases();
    qd_creq_t req;
    logic [LADDR_W-1:0] line;
    logic [ATAG_W-1:0] tags;
    int id;

    // A sync-mode mismatching write with a same-line read queued behind it
    set_mode(1'b1, 1'b1);
    line = LINE_BASE + 42'd3;
    tags = ref_tags_of(line);
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_WR_LINE;
    req.laddr = line;
    req.tagop = TAGOP_CHECK;
    req.gmask = 4'b0001;
    req.ptag = tags[3:0] ^ 4'h5;
    req.mask = '1;
    req.data = {16{32'hA5A5_0001}};
    drive_q.push_back(req);
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_RD_SHARED;
    req.laddr = line;
    req.mask = '1;
    drive_q.push_back(req);

    // A store followed at once by a check and a fetch of the same granule
    line = LINE_BASE + 42'd4;
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_WR_TAGS;
    req.laddr = line;
    req.tagop = TAGOP_STORE;
    req.gmask = 4'b0100;
    req.atag = 16'h0900;
    drive_q.push_back(req);
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_RD_UNIQUE;
    req.laddr = line;
    req.tagop = TAGOP_CHECK;
    req.gmask = 4'b0100;
    req.ptag = 4'h9;
    req.mask = '1;
    drive_q.push_back(req);

    // A fetch followed at once by a store to the same granule sees the older tag
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_RD_CUR;
    req.laddr = line;
    req.tagop = TAGOP_FETCH;
    req.gmask = 4'b1111;
    req.mask = '1;
    drive_q.push_back(req);
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_WR_LINE;
    req.laddr = line;
    req.tagop = TAGOP_STORE;
    req.gmask = 4'b0100;
    req.atag = 16'h0300;
    req.mask = '1;
    req.data = {16{32'h5A5A_0002}};
    drive_q.push_back(req);
    drain("directed same-line cases");
  endtask

  // Measure the idle path with tag checking off
  task automatic idle_latency();
    qd_creq_t req;
    int id;
    int unsigned rdat_lag;
    set_mode(1'b0, 1'b0);
    set_knobs(100, 100, 100, 100);
    mc_lat_min = 1;
    mc_lat_max = 1;
    repeat (20) @(negedge clk);
    first_mc_delay = -1;
    id = take_free_id();
    req = '0;
    req.id = CID_W'(id);
    req.opcode = REQ_RD_SHARED;
    req.laddr = LINE_BASE;
    req.mask = '1;
    drive_q.push_back(req);
    rdat_lag = 0;
    while (!mc_rdat_valid[0]) @(negedge clk);
    if (!tx_cp_rdat_valid[0])
      fail("read data with a known result is not passed on in its own cycle");
    drain("idle latency");
    if (first_mc_delay != 2)
      fail($sformatf(
           "idle request reaches the memory controller after %0d cycles, not 2", first_mc_delay));
    $display("idle path: request to memory controller %0d cycles, read data 0 cycles",
             first_mc_delay);
  endtask

  // Checked reads two a cycle on distinct lines with every port ready
  task automatic read_throughput(int unsigned mc_latency);
    longint start_cycle;
    longint start_count;
    int unsigned start_accepted;
    real rate;
    $display("phase: checked read throughput at %0d cycles of memory latency", mc_latency);
    start_accepted = accepted_early;
    set_mode(1'b1, 1'b1);
    set_knobs(100, 100, 100, 100);
    mc_lat_min = mc_latency;
    mc_lat_max = mc_latency;
    look_lat_min = 4;
    look_lat_max = 6;
    miss_pct = 0;
    damage_rate = 0;
    pair_pct = 100;
    fork
      begin
        for (int unsigned n = 0; n < 2000; n++) begin
          qd_creq_t req;
          int id;
          id = take_free_id();
          while (id < 0) begin
            @(negedge clk);
            id = take_free_id();
          end
          req = '0;
          req.id = CID_W'(id);
          req.opcode = REQ_RD_SHARED;
          req.laddr = {PROT_BASE, 10'd0} + LADDR_W'(n);
          req.tagop = TAGOP_CHECK;
          req.gmask = 4'hF;
          req.ptag = 4'h0;
          req.mask = '1;
          drive_q.push_back(req);
          while (drive_q.size() > 8) @(negedge clk);
        end
      end
      begin
        repeat (200 + mc_latency) @(negedge clk);
        start_cycle = now;
        start_count = mc_taken_count;
        repeat (600) @(negedge clk);
        rate = real'(mc_taken_count - start_count) / real'(now - start_cycle);
        $display("checked reads reach the memory controller at %0.3f a cycle (target 1.43) at %0d cycles of memory latency",
                 rate, mc_latency);
        if (rate < 1.43) fail($sformatf("checked read rate %0.3f is under 1.43 a cycle", rate));
      end
    join
    pair_pct = 50;
    drain("checked read throughput");
    $display("%0d lookups of the run were accepted before their results", accepted_early - start_accepted);
  endtask

  // Stall the memory controller until the tracker fills, then let it go
  task automatic full_tracker();
    int unsigned stalled;
    set_mode(1'b1, 1'b0);
    set_knobs(100, 80, 80, 80);
    mc_hold = 1'b1;
    fork
      queue_requests(150, 0);
      begin
        stalled = 0;
        while (stalled < 20) begin
          @(negedge clk);
          stalled = (drive_q.size() > 0 && !tx_cp_req_ready) ? stalled + 1 : 0;
        end
        $display("%0d: tracker full, request port stopped", now);
        repeat (50) @(negedge clk);
        mc_hold = 1'b0;
      end
    join
    drain("full tracker");
  endtask

  // Reset in mid-traffic, then offer a request in the first cycle after it
  task automatic reset_mid_traffic();
    set_mode(1'b1, 1'b1);
    set_knobs(80, 70, 70, 70);
    fork
      queue_requests(60, 0);
    join_none
    repeat (40) @(negedge clk);
    disable fork;
    apply_reset(5);
    begin
      qd_creq_t req;
      int id;
      id = take_free_id();
      req = '0;
      req.id = CID_W'(id);
      req.opcode = REQ_RD_SHARED;
      req.laddr = LINE_BASE + 42'd7;
      req.tagop = TAGOP_CHECK;
      req.gmask = 4'h3;
      req.ptag = ref_tags_of(req.laddr) & 4'hF;
      req.mask = '1;
      drive_q.push_back(req);
    end
    queue_requests(200, 0);
    drain("reset in mid-traffic");
  endtask

  // A store to the granule of a checked read whose tag line is slow to come: the read is accepted
  // by the tag cache, frees its entry, and the store completes before the read data leaves
  task automatic early_release();
    qd_creq_t req;
    logic [LADDR_W-1:0] line;
    logic [ATAG_W-1:0] tags;
    int read_id;
    int store_id;
    set_mode(1'b1, 1'b1);
    set_knobs(100, 100, 100, 100);
    line = LINE_BASE + 42'd9;
    if (!REAL_CACHE) tc_slow_line[line] = 1'b1;
    tags = ref_tags_of(line);
    read_id = take_free_id();
    req = '0;
    req.id = CID_W'(read_id);
    req.opcode = REQ_RD_SHARED;
    req.laddr = line;
    req.tagop = TAGOP_CHECK;
    req.gmask = 4'b0010;
    req.ptag = tags[7:4];
    req.mask = '1;
    drive_q.push_back(req);
    store_id = take_free_id();
    req = '0;
    req.id = CID_W'(store_id);
    req.opcode = REQ_WR_TAGS;
    req.laddr = line;
    req.tagop = TAGOP_STORE;
    req.gmask = 4'b0010;
    req.atag = {8'h00, tags[7:4] ^ 4'h6, 4'h0};
    drive_q.push_back(req);
    drain("early release of a checked read");
    if (!REAL_CACHE) begin
      if (finish_cycle[store_id] >= finish_cycle[read_id]) begin
        fail($sformatf("the store completed at %0d, not before the read data of the slow read at %0d",
                       finish_cycle[store_id], finish_cycle[read_id]));
      end
      $display("store completed %0d cycles before the read data of the older checked read",
               finish_cycle[read_id] - finish_cycle[store_id]);
      tc_slow_line.delete();
    end
  endtask

  // Checked reads whose tag results come long after their read data, so the read data waits in the
  // checker while the memory controller keeps sending it
  task automatic slow_results();
    set_mode(1'b1, 1'b0);
    set_knobs(100, 100, 100, 100);
    mc_lat_min = 2;
    mc_lat_max = 4;
    miss_pct = 100;
    pair_pct = 100;
    queue_requests(600, 1);
    drain("slow tag results");
    miss_pct = 10;
    pair_pct = 50;
  endtask

  // Checked reads, sparse enough that the buffer drains between them, whose data comes before their
  // tag results. Each line goes straight on, is refused a cycle later and is sent again from the
  // buffer once its result is in, with mismatches among them. The reads spread over the whole
  // protected range, and the tag cache starts empty, so its lookups miss.
  task automatic data_before_result(logic sync);
    int unsigned refused_start;
    int unsigned mism_start;
    $display("phase: data before result, %0s mode", sync ? "sync" : "async");
    if (REAL_CACHE) apply_reset(5);
    spread = 1'b1;
    refused_start = refused_lines;
    mism_start = mism_expect;
    set_mode(1'b1, sync);
    set_knobs(4, 100, 100, sync ? 100 : 70);
    mc_lat_min = 1;
    mc_lat_max = 3;
    look_lat_min = 10;
    look_lat_max = 20;
    miss_pct = 20;
    queue_requests(200, 1);
    drain(sync ? "data before result, sync" : "data before result, async");
    spread = 1'b0;
    if (refused_lines == refused_start) fail("no read line was refused after it was taken");
    if (mism_expect == mism_start) fail("no checked read mismatched");
    $display("%0d lines refused a cycle after they were taken and sent again, %0d mismatches",
             refused_lines - refused_start, mism_expect - mism_start);
    mc_lat_min = 2;
    mc_lat_max = 30;
    look_lat_min = 1;
    look_lat_max = 20;
    miss_pct = 10;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("mc_long_latency=%d", mc_long_latency));
    void'($urandom(seed));
    $display("tag checker testbench, seed %0d", seed);

    cfg = '0;
    cfg.prot_base = PROT_BASE;
    cfg.prot_limit = PROT_LIMIT;
    cfg.carve_base = CARVE_BASE;
    cp_tx_req = '0;
    mc_cmp = '0;
    mc_rdat = '0;
    tc_tx_done = '0;
    rst_n = 1'b1;
    #0.5;
    in_reset = 1'b1;
    rst_n = 1'b0;
    reset_models();
    started = 1'b1;
    repeat (4) @(negedge clk);
    in_reset = 1'b0;
    rst_n = 1'b1;

    $display("phase: plain traffic with tag checking off");
    set_mode(1'b0, 1'b0);
    queue_requests(400, 0);
    drain("tag checking off");

    idle_latency();
    mc_lat_min = 2;
    mc_lat_max = 30;
    look_lat_min = 1;
    look_lat_max = 20;
    miss_pct = 10;

    $display("phase: sync mode");
    set_mode(1'b1, 1'b1);
    set_knobs(70, 80, 80, 80);
    queue_requests(1500, 0);
    drain("sync mode");

    $display("phase: async mode with damaged tags");
    damage_rate = REAL_CACHE ? 0 : 5;
    set_mode(1'b1, 1'b0);
    queue_requests(1500, 0);
    drain("async mode");

    $display("phase: sync mode with damaged tags and back-pressure");
    set_mode(1'b1, 1'b1);
    set_knobs(90, 40, 40, 40);
    queue_requests(1500, 0);
    drain("sync mode with back-pressure");
    damage_rate = 0;

    $display("phase: directed same-line cases");
    set_knobs(100, 100, 100, 100);
    directed_cases();

    $display("phase: full tracker");
    full_tracker();

    $display("phase: reset in mid-traffic");
    reset_mid_traffic();

    $display("phase: early release of a checked read");
    early_release();

    $display("phase: slow tag results");
    slow_results();

    data_before_result(1'b1);
    data_before_result(1'b0);

    read_throughput(20);
    read_throughput(mc_long_latency);

    if (errors == 0) begin
      $display("PASS: tag checker testbench, %0d requests", completed);
      $finish;
    end else begin
      $fatal(1, "FAIL: tag checker testbench, %0d errors", errors);
    end
  end

endmodule
