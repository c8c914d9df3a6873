// Home tag path definitions

package qd_tag_pkg;

  import qd_pkg::*;

  // Tag lines
  localparam int unsigned TLINE_BYTES = 64;
  localparam int unsigned TLINE_W = 512;
  localparam int unsigned TLINE_SPAN_LOG2 = 11;
  localparam int unsigned TLINE_NUM_W = ADDR_W - TLINE_SPAN_LOG2;
  localparam int unsigned TCHUNK_W = TLINE_SPAN_LOG2 - 6;
  localparam int unsigned TLINE_NIBBLES = TLINE_W / TAG_W;

  // Range registers hold byte address bits 47:16
  localparam int unsigned RANGE_LSB = 16;
  localparam int unsigned RANGE_W = ADDR_W - RANGE_LSB;

  // Hazard tracker
  localparam int unsigned TRK_ENTRIES = 64;
  localparam int unsigned TRK_ENTRY_W = $clog2(TRK_ENTRIES);

  // Lookup tickets, a pool of their own
  localparam int unsigned TAG_TICKETS = 128;
  localparam int unsigned TICKET_W = $clog2(TAG_TICKETS);

  // Tag cache geometry
  localparam int unsigned TC_SETS = 128;
  localparam int unsigned TC_WAYS = 8;
  localparam int unsigned TC_BANKS = 4;
  localparam int unsigned TC_MSHRS = 16;

  // Damaged-word table, entries for each bank, and words of a tag line
  localparam int unsigned TC_DMG_ENTRIES = 4;
  localparam int unsigned TC_DMG_COUNT_W = $clog2(TC_DMG_ENTRIES * TC_BANKS + 1);
  localparam int unsigned TC_WORDS = 8;

  // Fault ring
  localparam int unsigned FLT_ENTRIES = 64;

  // Tag configuration from the registers
  typedef struct packed {
    logic               enable;
    logic               sync;
    logic [RANGE_W-1:0] prot_base;
    logic [RANGE_W-1:0] prot_limit;
    logic [RANGE_W-1:0] carve_base;
  } qd_tag_cfg_t;

  // Range operation codes of TAG_RANGE_CMD
  typedef enum logic [1:0] {
    ROP_NONE           = 2'd0,
    ROP_FLUSH          = 2'd1,
    ROP_INVALIDATE     = 2'd2,
    ROP_FLUSH_INVALIDATE = 2'd3
  } qd_rop_e;

  // Range operation request, a one-cycle pulse while the cache is not busy
  typedef struct packed {
    qd_rop_e            op;
    logic [RANGE_W-1:0] base;
    logic [RANGE_W-1:0] limit;
  } qd_tag_rop_t;

  // Tag lookup from the checker to the cache
  typedef struct packed {
    logic                   store;
    logic [TLINE_NUM_W-1:0] tline;
    logic [TCHUNK_W-1:0]    chunk;
    logic [GRANULES-1:0]    gmask;
    logic [ATAG_W-1:0]      stag;
    logic [TICKET_W-1:0]    ticket;
  } qd_tlook_t;

  // Lookup result from the cache to the checker
  typedef struct packed {
    logic [TICKET_W-1:0] ticket;
    logic [ATAG_W-1:0]   atag;
    logic [GRANULES-1:0] uncorr;
  } qd_tdone_t;

  // Fault record
  typedef struct packed {
    logic [LADDR_W-1:0]  laddr;
    logic [GRANULES-1:0] gfail;
    logic [CID_W-1:0]    id;
    logic [TAG_W-1:0]    ptag;
    logic [ATAG_W-1:0]   atag;
    logic [3:0]          opcode;
    qd_tagop_e           tagop;
    logic                sync;
    logic                uncorr;
  } qd_fault_t;

  // Fault record of the tag cache: the damaged words of one tag line, or a directory entry known by its set
  typedef struct packed {
    logic [TLINE_NUM_W-1:0] tline;
    logic [TC_WORDS-1:0]    words;
    logic                   set_only;
    logic                   not_held;
  } qd_tc_fault_t;

  // Fault ring record: a record of either unit, and the fields that only the tag cache fills
  typedef struct packed {
    qd_fault_t           fault;
    logic                cache;
    logic                set_only;
    logic                not_held;
    logic [TC_WORDS-1:0] words;
  } qd_flt_rec_t;

  // Tag cache events, one-cycle pulses except the count of damaged words held
  typedef struct packed {
    logic [TC_BANKS-1:0]       corrected;
    logic                      uncorrectable;
    logic                      table_full;
    logic                      fault_valid;
    qd_tc_fault_t              fault;
    logic [TC_DMG_COUNT_W-1:0] damaged_words;
    logic                      tl_read;
    logic                      tl_write;
    logic                      range_done;
  } qd_tc_evt_t;

  // Tag checker events for the counters, one-cycle pulses, up to two a cycle
  typedef struct packed {
    logic [1:0] mismatch;
    logic [1:0] badop;
  } qd_tx_evt_t;

  // Tag line number of a line address inside the protected range
  function automatic logic [TLINE_NUM_W-1:0] tline_of(logic [LADDR_W-1:0] laddr,
                                                      logic [RANGE_W-1:0] prot_base);
    logic [LADDR_W-1:0] offset;
    offset = laddr - {prot_base, {(RANGE_LSB - 6) {1'b0}}};
    tline_of = TLINE_NUM_W'(offset >> TCHUNK_W);
  endfunction

  // Lowest and highest set bits of a ticket vector as {found, index}, by trees of pairs, because a search chain
  // over every ticket does not fit the cycle
  function automatic logic [TICKET_W:0] ticket_lowest(logic [TAG_TICKETS-1:0] vector);
    logic [TAG_TICKETS-1:0]               found;
    logic [TAG_TICKETS-1:0][TICKET_W-1:0] index;
    found = vector;
    index = '0;
    for (int unsigned level = 0; (TAG_TICKETS >> level) > 1; level++) begin
      for (int unsigned k = 0; k < (TAG_TICKETS >> (level + 1)); k++) begin
        index[k] = found[2*k] ? index[2*k] : (index[2*k+1] | (TICKET_W'(1) << level));
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  function automatic logic [TICKET_W:0] ticket_highest(logic [TAG_TICKETS-1:0] vector);
    logic [TAG_TICKETS-1:0]               found;
    logic [TAG_TICKETS-1:0][TICKET_W-1:0] index;
    found = vector;
    index = '0;
    for (int unsigned level = 0; (TAG_TICKETS >> level) > 1; level++) begin
      for (int unsigned k = 0; k < (TAG_TICKETS >> (level + 1)); k++) begin
        index[k] = found[2*k+1] ? (index[2*k+1] | (TICKET_W'(1) << level)) : index[2*k];
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

endpackage
