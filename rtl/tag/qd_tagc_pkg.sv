// Tag cache definitions

package qd_tagc_pkg;

  import qd_pkg::*;
  import qd_tag_pkg::*;

  // Geometry
  localparam int unsigned SET_W = $clog2(TC_SETS);
  localparam int unsigned WAY_W = $clog2(TC_WAYS);
  localparam int unsigned BANK_W = $clog2(TC_BANKS);
  localparam int unsigned BSET_W = SET_W - BANK_W;
  localparam int unsigned BSETS = TC_SETS / TC_BANKS;
  localparam int unsigned BROWS = BSETS * TC_WAYS;
  localparam int unsigned BROW_W = BSET_W + WAY_W;
  localparam int unsigned DTAG_W = TLINE_NUM_W - SET_W;
  localparam int unsigned DIR_W = DTAG_W * TC_WAYS;
  localparam int unsigned PLRU_W = TC_WAYS - 1;
  localparam int unsigned MSHR_W = $clog2(TC_MSHRS);

  // Rows: eight SECDED words, data bits first and all check bits above them
  localparam int unsigned WORDS = 8;
  localparam int unsigned WORD_W = TLINE_W / WORDS;
  localparam int unsigned WORD_NIBBLES = WORD_W / TAG_W;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned ROW_W = TLINE_W + WORDS * CHECK_W;
  localparam int unsigned CHUNKS = 1 << TCHUNK_W;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS);

  // Directory entries and mask words carry their own check bits, data first in each
  localparam int unsigned DIR_CHECK_W = qd_secded_pkg::check_width(DTAG_W);
  localparam int unsigned DIR_ENTRY_W = DTAG_W + DIR_CHECK_W;
  localparam int unsigned DIR_ROW_W = DIR_ENTRY_W * TC_WAYS;
  localparam int unsigned MASK_CHECK_W = qd_secded_pkg::check_width(WORD_NIBBLES);
  localparam int unsigned MASK_ROW_W = TLINE_NIBBLES + WORDS * MASK_CHECK_W;
  localparam int unsigned DMG_BANK_COUNT_W = $clog2(TC_DMG_ENTRIES + 1);

  // Data rows are kept in parts of up to four macro columns, so every address bit meets at most 16
  // macros when the rows stand four macros deep
  localparam int unsigned DATA_PART_W = 256;
  localparam int unsigned DATA_PARTS = (ROW_W + DATA_PART_W - 1) / DATA_PART_W;

  // Write-back buffer
  localparam int unsigned WB_ENTRIES = 4;
  localparam int unsigned WB_W = $clog2(WB_ENTRIES);

  // Report queue. New lookups and walker steps are held while it holds more than TC_RPT_OPEN reports,
  // which leaves room for one report from every lookup or walker step in t1 to t5 and in t0, and from
  // the fill of every miss buffer. Fills are never held, because the tag-line port is always ready.
  localparam int unsigned TC_RPT_DEPTH = 64;
  localparam int unsigned TC_RPT_RESERVE = TC_BANKS * 6 + TC_MSHRS;
  localparam int unsigned TC_RPT_OPEN = TC_RPT_DEPTH - TC_RPT_RESERVE;

  // Operation kinds
  typedef enum logic [1:0] {
    TOP_LOOK = 2'd0,
    TOP_FILL = 2'd1,
    TOP_WALK = 2'd2
  } qd_tc_kind_e;

  // Outcome of a lookup in t5
  typedef enum logic [1:0] {
    OUT_DONE      = 2'd0,
    OUT_WAIT_FILL = 2'd1,
    OUT_WAIT_FREE = 2'd2,
    OUT_AGAIN     = 2'd3
  } qd_tc_out_e;

  // One lookup inside an operation
  typedef struct packed {
    logic                valid;
    logic                store;
    logic [TCHUNK_W-1:0] chunk;
    logic [GRANULES-1:0] gmask;
    logic [ATAG_W-1:0]   stag;
    logic [TICKET_W-1:0] ticket;
  } qd_tc_look_t;

  // Operation dispatched into a bank
  typedef struct packed {
    logic                   valid;
    qd_tc_kind_e            kind;
    logic [TLINE_NUM_W-1:0] tline;
    qd_tc_look_t [1:0]      look;
    logic [WAY_W-1:0]       way;
    logic [MSHR_W-1:0]      mshr;
  } qd_tc_op_t;

  // Lookup waiting to run again, kept by ticket
  typedef struct packed {
    logic                   store;
    logic [TLINE_NUM_W-1:0] tline;
    logic [TCHUNK_W-1:0]    chunk;
    logic [GRANULES-1:0]    gmask;
    logic [ATAG_W-1:0]      stag;
  } qd_tc_park_t;

  // Lookup leaving t5. A lookup that waits for a fill carries the chunk's tags in atag with their
  // valid nibbles in known.
  typedef struct packed {
    logic                valid;
    qd_tc_out_e          outcome;
    logic [MSHR_W-1:0]   mshr;
    logic [TICKET_W-1:0] ticket;
    logic [ATAG_W-1:0]   atag;
    logic [GRANULES-1:0] known;
    logic [GRANULES-1:0] uncorr;
    logic                corrected;
    logic                damaged;
    qd_tc_park_t         park;
  } qd_tc_end_t;

  // Miss buffer query of t5
  typedef struct packed {
    logic                   need;
    logic                   found;
    logic [MSHR_W-1:0]      mshr;
    logic [TLINE_NUM_W-1:0] tline;
    logic [WAY_W-1:0]       way;
  } qd_tc_mq_t;

  // Miss buffer answer of t5
  typedef struct packed {
    logic              found;
    logic              granted;
    logic              none_free;
    logic [MSHR_W-1:0] mshr;
  } qd_tc_ma_t;

  // Line copied into the write-back buffer
  typedef struct packed {
    logic                     valid;
    logic                     walk;
    logic [TLINE_NUM_W-1:0]   tline;
    logic [TLINE_NIBBLES-1:0] vmask;
    logic [TLINE_W-1:0]       data;
  } qd_tc_copy_t;

  // Double errors found by one operation, for the counters and the fault ring
  typedef struct packed {
    qd_tc_fault_t fault;
    logic         dirty;
  } qd_tc_report_t;

  // Range walked, as tag line numbers
  typedef struct packed {
    qd_rop_e                op;
    logic [TLINE_NUM_W-1:0] low;
    logic [TLINE_NUM_W-1:0] high;
  } qd_tc_range_t;

  // Tree pseudo-LRU victim and update
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] tree);
    logic top;
    logic mid;
    logic low;
    logic [3:0] leaves;
    top = tree[0];
    mid = tree[1+top];
    leaves = tree[6:3];
    low = leaves[{top, mid}];
    return {top, mid, low};
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] tree, logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = tree;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+2*way[2]+way[1]] = !way[0];
    return next;
  endfunction

  // Lowest set bit
  function automatic logic [WAY_W-1:0] first_way(logic [TC_WAYS-1:0] ways);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int w = TC_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) way = WAY_W'(w);
    end
    return way;
  endfunction

  // Lowest set bit, one-hot
  function automatic logic [TC_WAYS-1:0] first_hot(logic [TC_WAYS-1:0] ways);
    logic [TC_WAYS-1:0] hot;
    logic               below;
    below = 1'b0;
    for (int w = 0; w < TC_WAYS; w++) begin
      hot[w] = ways[w] && !below;
      below  = below || ways[w];
    end
    return hot;
  endfunction

  function automatic logic [TC_WAYS-1:0] way_hot(logic [WAY_W-1:0] way);
    return TC_WAYS'(1) << way;
  endfunction

endpackage
