// Tag checker hazard tracker

module qd_tagx_trk
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        active,
    input qd_tag_cfg_t cfg,

    // Requests from the coherent port
    input  logic     [1:0] cp_tx_req_valid,
    output logic           tx_cp_req_ready,
    input  qd_creq_t [1:0] cp_tx_req,

    // Memory controller requests
    output logic     [1:0] mc_req_valid,
    input  logic           mc_req_ready,
    output qd_creq_t [1:0] mc_req,

    // Tag cache
    output logic      [1:0]               tx_tc_look_valid,
    input  logic                          tc_tx_look_ready,
    output qd_tlook_t [1:0]               tx_tc_look,
    input  logic      [1:0]               tc_tx_done_valid,
    input  qd_tdone_t [1:0]               tc_tx_done,
    input  logic      [1:0]               tc_tx_acc_valid,
    input  logic      [1:0][TICKET_W-1:0] tc_tx_acc,

    // Read data buffer reservations
    output logic [1:0] trk_rd_reserve,
    input  logic       rd_trk_room,

    // Completions made here
    output logic     [1:0] trk_cmp_valid,
    input  logic           trk_cmp_ready,
    output qd_crsp_t [1:0] trk_cmp,

    // Read results by identifier
    output logic [1:0]             trk_rd_alloc_valid,
    output logic [1:0][ CID_W-1:0] trk_rd_alloc_id,
    output logic [1:0]             trk_rd_alloc_known,
    output logic [1:0]             trk_rd_done_valid,
    output logic [1:0][ CID_W-1:0] trk_rd_done_id,
    output logic [1:0][ RES_W-1:0] trk_rd_done_res,
    output logic [1:0][ATAG_W-1:0] trk_rd_done_atag,

    // Faults and events
    output logic       [1:0] tx_flt_fault_valid,
    output qd_fault_t  [1:0] tx_flt_fault,
    output qd_tx_evt_t       tx_flt_evt
);

  localparam int unsigned ENTRIES = TRK_ENTRIES;
  localparam int unsigned ROWS = ENTRIES / 2;
  localparam int unsigned ROW_W = TRK_ENTRY_W - 1;
  localparam int unsigned REGION_LSB = RANGE_LSB - 6;

  // Fields that the memory controller sees
  typedef struct packed {
    logic [3:0]         opcode;
    logic [CID_W-1:0]   id;
    logic [LADDR_W-1:0] laddr;
    logic [MASK_W-1:0]  mask;
    logic [LINE_W-1:0]  data;
  } payload_t;

  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  // Picked head on its way to the lookup register
  typedef struct packed {
    logic [CID_W-1:0]       id;
    logic [TRK_ENTRY_W-1:0] entry;
    logic                   read;
    logic                   store;
    logic [LADDR_W-1:0]     laddr;
    logic [GRANULES-1:0]    gmask;
    logic [ATAG_W-1:0]      stag;
    logic [TICKET_W-1:0]    ticket;
  } pick_t;

  // Fields of an entry that its lookup and completion need
  typedef struct packed {
    logic [CID_W-1:0]    id;
    logic [GRANULES-1:0] gmask;
    logic [ATAG_W-1:0]   stag;
    logic                store;
    logic                read;
  } meta_t;

  // Request decode
  logic          [        1:0]                  take;
  logic          [        1:0]                  lane_read;
  logic          [        1:0]                  lane_wline;
  logic          [        1:0]                  lane_wtags;
  logic          [        1:0]                  lane_range;
  logic          [        1:0]                  lane_fit;
  logic          [        1:0]                  lane_tagged;
  logic          [        1:0]                  lane_badop;
  meta_t         [        1:0]                  lane_meta;
  logic          [        1:0][      CID_W-1:0] lane_id;
  qd_trk_field_t [        1:0]                  lane_field;
  payload_t      [        1:0]                  lane_payload;

  // Allocation
  logic          [        1:0]                  lane_bank;
  logic          [        1:0][      ROW_W-1:0] free_row;
  logic          [        1:0][      ROW_W-1:0] free_row_d;
  logic          [        1:0]                  free_any_d;
  logic          [        1:0][TRK_ENTRY_W-1:0] lane_entry;
  logic          [        1:0][    ENTRIES-1:0] lane_match;
  logic          [        1:0][TRK_ENTRY_W-1:0] lane_pred;
  logic          [        1:0][TRK_ENTRY_W-1:0] slot_entry;
  logic          [        1:0]                  pred_held;
  logic          [        1:0]                  lane_wait;
  logic          [        1:0]                  bank_taken;
  logic          [        1:0]                  bank_wait;
  logic                                         same_line;
  logic          [ENTRIES-1:0]                  alloc;
  logic          [ENTRIES-1:0]                  tail_clear;

  // Entry events
  logic          [ENTRIES-1:0]                  taken_now;
  logic          [ENTRIES-1:0]                  pushed_now;
  logic          [ENTRIES-1:0]                  free_now;
  logic          [ENTRIES-1:0]                  look_req;
  logic          [ENTRIES-1:0]                  issue_req;
  logic          [ENTRIES-1:0]                  cmp_req;
  logic          [ENTRIES-1:0]                  look_load_set;
  logic          [ENTRIES-1:0]                  issue_load_set;
  logic          [ENTRIES-1:0]                  done_set;
  logic          [ENTRIES-1:0]                  answer_set;
  logic          [ENTRIES-1:0]                  suppress_set;
  logic          [ENTRIES-1:0]                  valid_d;

  // Picks
  logic          [        1:0]                  look_pick_valid;
  logic          [        1:0][      ROW_W-1:0] look_pick_row;
  logic          [        1:0]                  issue_next_valid;
  logic          [        1:0][      ROW_W-1:0] issue_next_row;
  logic          [        1:0]                  issue_pick_valid;
  logic          [        1:0][      ROW_W-1:0] issue_pick_row;
  logic          [        1:0]                  issue_read;
  logic          [        1:0]                  issue_fresh;
  logic          [        1:0]                  cmp_pick_valid;
  logic          [        1:0][      ROW_W-1:0] cmp_pick_row;
  logic                                         look_load;
  logic                                         out_load;
  logic          [        1:0]                  issue_load;
  logic                                         mc_taken;
  logic          [        1:0][  PAYLOAD_W-1:0] bank_rdata;
  pick_t         [        1:0]                  look_pick;
  qd_tlook_t     [        1:0]                  look_next;
  qd_crsp_t      [        1:0]                  cmp_pick;
  logic          [        1:0]                  cmp_push;

  // Tickets and lookup results
  logic          [        1:0]                  tick_take;
  logic          [        1:0][   TICKET_W-1:0] tick_cand_q;
  logic                                         tick_ok_q;
  logic          [        1:0][    ENTRIES-1:0] result_write_q;
  logic          [        1:0][      RES_W-1:0] done_res;
  logic          [        1:0]                  mismatch_event;

  // Entry state
  logic          [ENTRIES-1:0]                  valid_q;
  logic          [ENTRIES-1:0]                  freed_q;
  logic          [ENTRIES-1:0]                  tail_q;
  logic          [ENTRIES-1:0]                  wait_q;
  logic          [ENTRIES-1:0][TRK_ENTRY_W-1:0] pred_q;
  logic          [ENTRIES-1:0]                  need_look_q;
  logic          [ENTRIES-1:0]                  look_sent_q;
  logic          [ENTRIES-1:0]                  look_done_q;
  logic          [ENTRIES-1:0]                  need_mem_q;
  logic          [ENTRIES-1:0]                  issue_q;
  logic          [ENTRIES-1:0]                  need_cmp_q;
  logic          [ENTRIES-1:0][      RES_W-1:0] res_q;
  logic          [ENTRIES-1:0][    LADDR_W-1:0] laddr_q;
  meta_t         [ENTRIES-1:0]                  meta_q;
  logic                                         ready_q;
  logic          [        1:0][      ROW_W-1:0] free_row_q;
  logic                                         bank_turn_q;
  logic          [        1:0]                  slot_valid_q;
  logic          [        1:0]                  slot_new_q;
  logic                                         first_bank_q;
  logic          [        1:0][      ROW_W-1:0] slot_row_q;
  logic          [        1:0]                  pick_valid_q;
  pick_t         [        1:0]                  pick_q;
  logic          [RANGE_W-1:0]                  prot_base_q;
  logic          [        1:0]                  look_valid_q;
  qd_tlook_t     [        1:0]                  look_out_q;
  qd_tx_evt_t                                   evt_q;

  function automatic logic [TRK_ENTRY_W-1:0] entry_of(logic [ROW_W-1:0] row, logic bank);
    entry_of = {row, bank};
  endfunction

  // Line address minus the protected base. The carries come from a log-deep tree of (generate,
  // propagate) pairs, because synthesis folds a carry select back into a ripple through the whole
  // region, and that ripple leaves too little of the cycle.
  function automatic logic [LADDR_W-1:0] region_offset(logic [LADDR_W-1:0] laddr,
                                                       logic [RANGE_W-1:0] base);
    logic [RANGE_W-1:0] region;
    logic [RANGE_W-1:0] half_sum;
    logic [RANGE_W-1:0] gen;
    logic [RANGE_W-1:0] prop;
    logic [RANGE_W-1:0] carry;
    region = laddr[LADDR_W-1:REGION_LSB];

    // Add the complement of the base with a carry in of one
    half_sum = region ^ ~base;
    gen = region & ~base;
    prop = half_sum;
    for (int unsigned level = 0; (1 << level) < RANGE_W; level++) begin
      for (int unsigned bit_index = 0; bit_index < RANGE_W; bit_index++) begin
        // Join each bit to the group just below its own block of this level
        if (((bit_index >> level) & 1) == 1) begin
          gen[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[((bit_index>>level)<<level)-1]);
          prop[bit_index] = prop[bit_index] & prop[((bit_index>>level)<<level)-1];
        end
      end
    end

    // Carry into each bit, the carry in being one
    carry = {gen[RANGE_W-2:0] | prop[RANGE_W-2:0], 1'b1};
    return {half_sum ^ carry, laddr[REGION_LSB-1:0]};
  endfunction

  function automatic logic [ENTRIES-1:0] read_vec(meta_t [ENTRIES-1:0] meta);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      read_vec[e] = meta[e].read;
    end
  endfunction

  function automatic logic [ROWS-1:0] bank_of(logic [ENTRIES-1:0] vector, int unsigned bank);
    for (int unsigned row = 0; row < ROWS; row++) begin
      bank_of[row] = vector[2*row+bank];
    end
  endfunction

  // Decode each request; a tag op is performed only inside the protected range with checking on
  assign tx_cp_req_ready = ready_q;
  assign take = cp_tx_req_valid & {2{ready_q}};

  for (genvar lane = 0; lane < 2; lane++) begin : g_decode
    qd_creq_t               req;
    logic     [RANGE_W-1:0] region;

    assign req = cp_tx_req[lane];
    assign region = req.laddr[LADDR_W-1:REGION_LSB];

    assign lane_read[lane] = (req.opcode == REQ_RD_SHARED) || (req.opcode == REQ_RD_UNIQUE) ||
        (req.opcode == REQ_RD_CUR);
    assign lane_wline[lane] = (req.opcode == REQ_WR_LINE);
    assign lane_wtags[lane] = (req.opcode == REQ_WR_TAGS);
    assign lane_range[lane] = cfg.enable && !less_than(
        region, cfg.prot_base
    ) && less_than(
        region, cfg.prot_limit
    );
    assign lane_fit[lane] =
        (lane_read[lane] && (req.tagop == TAGOP_CHECK || req.tagop == TAGOP_FETCH)) ||
        (lane_wline[lane] && (req.tagop == TAGOP_CHECK || req.tagop == TAGOP_STORE)) ||
        (lane_wtags[lane] && req.tagop == TAGOP_STORE);
    assign lane_tagged[lane] = lane_range[lane] && lane_fit[lane];
    assign lane_badop[lane] = lane_range[lane] && !lane_fit[lane] &&
        (req.tagop != TAGOP_NONE || lane_wtags[lane]);

    assign lane_meta[lane].id = req.id;
    assign lane_meta[lane].gmask = req.gmask;
    assign lane_meta[lane].stag = req.atag;
    assign lane_meta[lane].store = lane_tagged[lane] && req.tagop == TAGOP_STORE;
    assign lane_meta[lane].read = lane_read[lane];

    assign lane_id[lane] = req.id;

    assign lane_field[lane].laddr = req.laddr;
    assign lane_field[lane].opcode = req.opcode;
    assign lane_field[lane].tagop = req.tagop;
    assign lane_field[lane].ptag = req.ptag;
    assign lane_field[lane].gmask = req.gmask;
    assign lane_field[lane].check = lane_tagged[lane] && req.tagop == TAGOP_CHECK;
    assign lane_field[lane].fetch = lane_tagged[lane] && req.tagop == TAGOP_FETCH;
    assign lane_field[lane].sync = cfg.sync;

    assign lane_payload[lane].opcode = req.opcode;
    assign lane_payload[lane].id = req.id;
    assign lane_payload[lane].laddr = req.laddr;
    assign lane_payload[lane].mask = req.mask;
    assign lane_payload[lane].data = req.data;
  end

  // Give lane 0 one bank and lane 1 the other. The free row of each bank is chosen a cycle
  // ahead from the entries neither held nor allocated then, so an entry freed in that cycle
  // is offered one cycle later and the search stays off the allocation path.
  assign lane_bank[0] = bank_turn_q;
  assign lane_bank[1] = !bank_turn_q;
  assign free_row = free_row_q;

  // Search each bank with and without the row offered now, and let the take choose late. The take
  // follows the port's valid, which arrives late, so it must not feed the search.
  for (genvar bank = 0; bank < 2; bank++) begin : g_free
    localparam logic BANK = 1'(bank);

    logic [ ROWS-1:0] open_rows;
    logic [ROW_W-1:0] keep_row;
    logic [ROW_W-1:0] skip_row;
    logic             keep_any;
    logic             skip_any;

    assign open_rows = bank_of(~valid_q, bank);
    assign {keep_any, keep_row} = first_set(open_rows);
    assign {skip_any, skip_row} = first_set(open_rows & ~(ROWS'(1) << free_row_q[bank]));
    assign bank_taken[bank] = (take[0] && lane_bank[0] == BANK) || (take[1] && lane_bank[1] == BANK);
    assign bank_wait[bank] = (lane_bank[0] == BANK) ? lane_wait[0] : lane_wait[1];
    assign free_any_d[bank] = bank_taken[bank] ? skip_any : keep_any;
    assign free_row_d[bank] = bank_taken[bank] ? skip_row : keep_row;
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_entry_of
    assign lane_entry[lane] = entry_of(free_row[lane_bank[lane]], lane_bank[lane]);
  end

  // Compare with the tail of every line; at most one tail matches a line
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_pred[lane] = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        lane_match[lane][e] = valid_q[e] && tail_q[e] && (laddr_q[e] == cp_tx_req[lane].laddr);
        if (lane_match[lane][e]) begin
          lane_pred[lane] = lane_pred[lane] | TRK_ENTRY_W'(e);
        end
      end
    end
  end

  assign same_line = (cp_tx_req[1].laddr == cp_tx_req[0].laddr);

  // Entries that the slots name
  for (genvar bank = 0; bank < 2; bank++) begin : g_slot_entry
    assign slot_entry[bank] = entry_of(slot_row_q[bank], 1'(bank));
  end

  // A predecessor freed in this cycle no longer holds the new entry. Its duties and its slot
  // are read through the one-hot match, and its completion pick is found by comparing entry
  // numbers, because the wide free vector comes through the pick trees too late here.
  for (genvar lane = 0; lane < 2; lane++) begin : g_wait
    logic pred_any;
    logic pred_look;
    logic pred_mem;
    logic pred_cmp;
    logic pred_taken;
    logic pred_pushed;

    assign pred_any = lane_match[lane] != '0;
    assign pred_look = (lane_match[lane] & need_look_q & ~look_done_q) != '0;
    assign pred_mem = (lane_match[lane] & need_mem_q) != '0;
    assign pred_cmp = (lane_match[lane] & need_cmp_q) != '0;
    assign pred_taken = mc_taken &&
        ((slot_valid_q[0] && lane_match[lane][slot_entry[0]]) ||
         (slot_valid_q[1] && lane_match[lane][slot_entry[1]]));
    assign pred_pushed = cmp_push[lane_pred[lane][0]] &&
        cmp_pick_row[lane_pred[lane][0]] == lane_pred[lane][TRK_ENTRY_W-1:1];
    assign pred_held[lane] = pred_any &&
        (pred_look || (pred_mem && !pred_taken) || (pred_cmp && !pred_pushed));
  end

  assign lane_wait[0] = pred_held[0];
  assign lane_wait[1] = same_line || pred_held[1];

  always_comb begin
    alloc = '0;
    tail_clear = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (take[lane]) begin
        alloc[lane_entry[lane]] = 1'b1;
        tail_clear = tail_clear | lane_match[lane];
      end
    end
  end

  // Entry events of this cycle
  assign mc_taken = mc_req_valid[0] && mc_req_ready;

  always_comb begin
    taken_now = '0;
    pushed_now = '0;
    look_load_set = '0;
    issue_load_set = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (mc_taken && slot_valid_q[bank]) begin
        taken_now[entry_of(slot_row_q[bank], bank[0])] = 1'b1;
      end
      if (cmp_push[bank]) begin
        pushed_now[entry_of(cmp_pick_row[bank], bank[0])] = 1'b1;
      end
      if (tick_take[bank]) begin
        look_load_set[entry_of(look_pick_row[bank], bank[0])] = 1'b1;
      end
      if (issue_load[bank]) begin
        issue_load_set[entry_of(issue_pick_row[bank], bank[0])] = 1'b1;
      end
    end
  end

  // An entry is freed in the cycle in which its last duty ends
  assign free_now = valid_q & (~need_mem_q | taken_now) & (~need_look_q | look_done_q) & (~need_cmp_q | pushed_now);
  assign valid_d = (valid_q & ~free_now) | alloc;

  // Requests that a head may make
  assign look_req = valid_q & ~wait_q & need_look_q & ~look_sent_q;
  assign issue_req = valid_q & ~wait_q & need_mem_q & ~issue_q &
      (~need_look_q | look_done_q | (look_sent_q & read_vec(
      meta_q
  ))) & (~read_vec(
      meta_q
  ) | {ENTRIES{rd_trk_room}});
  assign cmp_req = valid_q & ~wait_q & need_cmp_q & (~need_look_q | look_done_q);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic BANK = 1'(bank);

    qd_tagx_pick u_look_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (bank_of(look_req, bank)),
        .take      (look_load && tick_ok_q),
        .pick_valid(look_pick_valid[bank]),
        .pick_idx  (look_pick_row[bank])
    );

    // An untagged request allocated without a wait may issue in the next cycle, as issue_req will show it
    logic fresh_lane;

    assign fresh_lane = (lane_bank[0] == BANK) ? 1'b0 : 1'b1;
    assign issue_fresh[bank] = bank_taken[bank] && !bank_wait[bank] && !lane_tagged[fresh_lane] &&
        !lane_wtags[fresh_lane] && (!lane_read[fresh_lane] || rd_trk_room);

    // Pick the next request a cycle ahead, so the payload read is known a cycle before it is made
    qd_tagx_issue u_issue_pick (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (bank_of(issue_req, bank)),
        .load        (issue_load[bank]),
        .fresh_valid (issue_fresh[bank]),
        .fresh_idx   (free_row_q[bank]),
        .next_valid  (issue_next_valid[bank]),
        .next_idx    (issue_next_row[bank]),
        .pick_valid_q(issue_pick_valid[bank]),
        .pick_idx_q  (issue_pick_row[bank])
    );

    qd_tagx_pick u_cmp_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (bank_of(cmp_req, bank)),
        .take      (cmp_push[bank]),
        .pick_valid(cmp_pick_valid[bank]),
        .pick_idx  (cmp_pick_row[bank])
    );

    // Reload a slot only when it is empty or taken, so the RAM output holds the waiting request. A
    // registered read pick is held back when the read-data buffer has lost its room since the pick.
    assign issue_read[bank] = meta_q[entry_of(issue_pick_row[bank], BANK)].read;
    assign issue_load[bank] = issue_pick_valid[bank] && (!issue_read[bank] || rd_trk_room) &&
        (!slot_valid_q[bank] || mc_taken);

    qd_ram_1r1w_copy #(
        .DEPTH(ROWS),
        .WIDTH(PAYLOAD_W)
    ) u_payload (
        .clk       (clk),
        .rst_n     (rst_n),
        .wen       ((take[0] && lane_bank[0] == BANK) || (take[1] && lane_bank[1] == BANK)),
        .waddr     (free_row[bank]),
        .wdata     ((lane_bank[0] == BANK) ? lane_payload[0] : lane_payload[1]),
        .ren       (issue_load[bank]),
        .raddr     (issue_pick_row[bank]),
        .ren_next  (issue_next_valid[bank]),
        .raddr_next(issue_next_row[bank]),
        .rdata     (bank_rdata[bank])
    );

    // Build the lookup of the picked head
    logic [TRK_ENTRY_W-1:0] look_entry;
    logic [TRK_ENTRY_W-1:0] cmp_entry;
    logic [LADDR_W-1:0] look_offset;

    assign look_entry = entry_of(look_pick_row[bank], BANK);
    assign cmp_entry = entry_of(cmp_pick_row[bank], BANK);
    assign tick_take[bank] = look_load && tick_ok_q && look_pick_valid[bank];

    assign look_pick[bank].id = meta_q[look_entry].id;
    assign look_pick[bank].entry = look_entry;
    assign look_pick[bank].read = meta_q[look_entry].read;
    assign look_pick[bank].store = meta_q[look_entry].store;
    assign look_pick[bank].laddr = laddr_q[look_entry];
    assign look_pick[bank].gmask = meta_q[look_entry].gmask;
    assign look_pick[bank].stag = meta_q[look_entry].store ? meta_q[look_entry].stag : '0;
    assign look_pick[bank].ticket = tick_cand_q[bank];

    // The protected base is 64 KB aligned, so the low offset bits are the chunk
    assign look_offset = region_offset(pick_q[bank].laddr, prot_base_q);

    assign look_next[bank].store = pick_q[bank].store;
    assign look_next[bank].tline = look_offset[LADDR_W-1:TCHUNK_W];
    assign look_next[bank].chunk = look_offset[TCHUNK_W-1:0];
    assign look_next[bank].gmask = pick_q[bank].gmask;
    assign look_next[bank].stag = pick_q[bank].stag;
    assign look_next[bank].ticket = pick_q[bank].ticket;

    // Completion of the picked head
    assign cmp_pick[bank].opcode = RSP_CMP;
    assign cmp_pick[bank].id = meta_q[cmp_entry].id;
    assign cmp_pick[bank].status = res_status(res_q[cmp_entry]);
  end

  // Present the slots at the memory-controller port with tag fields zero. A waiting lane 0
  // keeps its lane when the other slot is loaded behind it.
  for (genvar lane = 0; lane < 2; lane++) begin : g_mc_lane
    payload_t pay;

    assign pay = payload_t'(bank_rdata[(lane==0)?first_bank_q : !first_bank_q]);

    always_comb begin
      mc_req[lane] = '0;
      mc_req[lane].opcode = pay.opcode;
      mc_req[lane].id = pay.id;
      mc_req[lane].laddr = pay.laddr;
      mc_req[lane].mask = pay.mask;
      mc_req[lane].data = pay.data;
    end
  end

  assign mc_req_valid = {&slot_valid_q, |slot_valid_q};

  // Load the lookup register when it is empty or taken, and the pick registers when they are
  // empty or move on. The picked head is registered to keep the tracker search and the offset
  // subtraction in separate cycles.
  assign out_load = !look_valid_q[0] || tc_tx_look_ready;
  assign look_load = out_load || pick_valid_q == '0;
  assign tx_tc_look_valid = look_valid_q;
  assign tx_tc_look = look_out_q;

  // Push completions while the queue has room for two
  assign cmp_push = cmp_pick_valid & {2{trk_cmp_ready}};
  assign trk_cmp_valid = {&cmp_push, |cmp_push};
  assign trk_cmp[0] = cmp_push[0] ? cmp_pick[0] : cmp_pick[1];
  assign trk_cmp[1] = cmp_pick[1];

  // Tickets, results and faults
  qd_tagx_trk_res u_res (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .take              (take),
      .lane_bank         (lane_bank),
      .lane_tagged       (lane_tagged),
      .lane_id           (lane_id),
      .lane_field        (lane_field),
      .tick_take         (tick_take),
      .pick_id           ({pick_q[1].id, pick_q[0].id}),
      .pick_entry        ({pick_q[1].entry, pick_q[0].entry}),
      .pick_read         ({pick_q[1].read, pick_q[0].read}),
      .tick_cand_q       (tick_cand_q),
      .tick_ok_q         (tick_ok_q),
      .tc_tx_done_valid  (tc_tx_done_valid),
      .tc_tx_done        (tc_tx_done),
      .tc_tx_acc_valid   (tc_tx_acc_valid),
      .tc_tx_acc         (tc_tx_acc),
      .answer_set        (answer_set),
      .result_write_q    (result_write_q),
      .done_res          (done_res),
      .mismatch_event    (mismatch_event),
      .trk_rd_done_valid (trk_rd_done_valid),
      .trk_rd_done_id    (trk_rd_done_id),
      .trk_rd_done_res   (trk_rd_done_res),
      .trk_rd_done_atag  (trk_rd_done_atag),
      .tx_flt_fault_valid(tx_flt_fault_valid),
      .tx_flt_fault      (tx_flt_fault)
  );

  // Read allocations and reservations
  for (genvar lane = 0; lane < 2; lane++) begin : g_read
    assign trk_rd_alloc_valid[lane] = take[lane] && lane_read[lane];
    assign trk_rd_alloc_id[lane] = cp_tx_req[lane].id;
    assign trk_rd_alloc_known[lane] = !lane_tagged[lane];

    assign trk_rd_reserve[lane] = slot_new_q[lane] && meta_q[entry_of(
        slot_row_q[lane], 1'(lane)
    )].read;
  end

  // A write keeps its entry until its result is compared. A damaged granule or a sync-mode
  // mismatch replaces the write by a completion.
  always_comb begin
    done_set = answer_set;
    suppress_set = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      done_set = done_set | result_write_q[lane];
      if (done_res[lane] != RES_OK) begin
        suppress_set = suppress_set | result_write_q[lane];
      end
    end
  end

  // Entry control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      freed_q     <= '0;
      tail_q      <= '0;
      wait_q      <= '0;
      pred_q      <= '0;
      need_look_q <= '0;
      look_sent_q <= '0;
      look_done_q <= '0;
      need_mem_q  <= '0;
      issue_q     <= '0;
      need_cmp_q  <= '0;
      res_q       <= '0;
    end else begin
      valid_q <= valid_d;
      freed_q <= free_now;
      tail_q  <= tail_q & ~tail_clear;

      // Release a successor a cycle after its predecessor is freed, which keeps the wide
      // predecessor select off the paths that free an entry. The freed entry cannot be taken
      // again before then.
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (wait_q[e] && freed_q[pred_q[e]]) begin
          wait_q[e] <= 1'b0;
        end
        if (look_load_set[e]) begin
          look_sent_q[e] <= 1'b1;
        end
        if (issue_load_set[e]) begin
          issue_q[e] <= 1'b1;
        end
        if (taken_now[e]) begin
          need_mem_q[e] <= 1'b0;
        end
        if (done_set[e]) begin
          look_done_q[e] <= 1'b1;
        end
        if (suppress_set[e]) begin
          need_mem_q[e] <= 1'b0;
          need_cmp_q[e] <= 1'b1;
        end
      end
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (result_write_q[lane][e]) begin
            res_q[e] <= done_res[lane];
          end
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (take[lane]) begin
          tail_q[lane_entry[lane]] <= (lane == 1) || !(take[1] && same_line);
          pred_q[lane_entry[lane]] <= (lane == 1 && same_line) ? lane_entry[0] : lane_pred[lane];
          need_look_q[lane_entry[lane]] <= lane_tagged[lane];
          look_sent_q[lane_entry[lane]] <= 1'b0;
          look_done_q[lane_entry[lane]] <= 1'b0;
          need_mem_q[lane_entry[lane]] <= !lane_wtags[lane];
          issue_q[lane_entry[lane]] <= 1'b0;
          need_cmp_q[lane_entry[lane]] <= lane_wtags[lane];
          res_q[lane_entry[lane]] <= RES_OK;
        end
      end

      // Write the wait flag by bank, so each lane's late wait result drives one bank of flags
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (bank_taken[bank]) begin
          wait_q[entry_of(free_row_q[bank], bank[0])] <= bank_wait[bank];
        end
      end
    end
  end

  // Entry fields
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (take[lane]) begin
        laddr_q[lane_entry[lane]] <= cp_tx_req[lane].laddr;
        meta_q[lane_entry[lane]]  <= lane_meta[lane];
      end
    end
  end

  // Port state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      free_row_q   <= '0;
      bank_turn_q  <= 1'b0;
      slot_valid_q <= '0;
      slot_new_q   <= '0;
      slot_row_q   <= '0;
      first_bank_q <= 1'b0;
      pick_valid_q <= '0;
      prot_base_q  <= '0;
      look_valid_q <= '0;
      evt_q        <= '0;
    end else begin
      ready_q <= active && free_any_d[0] && free_any_d[1];
      free_row_q <= free_row_d;
      if (take[0] && !take[1]) begin
        bank_turn_q <= !bank_turn_q;
      end
      if (mc_taken || slot_valid_q == '0) begin
        first_bank_q <= !issue_load[0];
      end
      slot_new_q <= issue_load;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (issue_load[bank]) begin
          slot_valid_q[bank] <= 1'b1;
          slot_row_q[bank]   <= issue_pick_row[bank];
        end else if (mc_taken) begin
          slot_valid_q[bank] <= 1'b0;
        end
      end
      if (look_load) begin
        pick_valid_q <= tick_take;
      end
      prot_base_q <= cfg.prot_base;
      if (out_load) begin
        look_valid_q <= {&pick_valid_q, |pick_valid_q};
      end
      evt_q.mismatch <= mismatch_event;
      evt_q.badop <= take & lane_badop;
    end
  end

  // Payload registers
  always_ff @(posedge clk) begin
    if (look_load) begin
      pick_q <= look_pick;
    end
    if (out_load) begin
      look_out_q[0] <= pick_valid_q[0] ? look_next[0] : look_next[1];
      look_out_q[1] <= look_next[1];
    end
  end

  assign tx_flt_evt = evt_q;

  // The carve-out base is for the tag cache alone
  logic unused_cfg;
  assign unused_cfg = ^cfg.carve_base;

endmodule
